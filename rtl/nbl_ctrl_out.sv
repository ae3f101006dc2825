// Output decisions of one APP row

module nbl_ctrl_out #(
    parameter nbl_pkg::cfg_t CFG = nbl_pkg::CFG_DEFAULT,
    // Latency from in_valid to out_valid, for the caller's reference
    /* verilator lint_off UNUSEDPARAM */
    localparam int unsigned OUT_LAT = 3
    /* verilator lint_on UNUSEDPARAM */
) (
    clk,
    rst_n,
    field_p,
    in_valid,
    in_vec,
    in_chdec,
    out_valid,
    out_poly,
    out_changed
);

  localparam int unsigned P = CFG.GF_PMAX;
  localparam int unsigned Q = 1 << P;
  localparam int unsigned NM = CFG.NM;
  localparam int unsigned LANES = CFG.LANES;
  /* verilator lint_off UNUSEDPARAM */
  `include "nbl_types.svh"
  /* verilator lint_on UNUSEDPARAM */

  localparam int unsigned CHUNK = 8;
  localparam int unsigned CHUNK_BIT_W = $clog2(CHUNK);
  localparam int unsigned CHUNKS = Q / CHUNK;
  localparam int unsigned CHUNK_W = nbl_pkg::clog2(CHUNKS);
  localparam int unsigned PREFIX_W = P + 1;

  input logic clk;
  input logic rst_n;
  input logic [nbl_pkg::FIELD_W-1:0] field_p;
  input logic in_valid;
  input vec_t [LANES-1:0] in_vec;
  input logic [LANES-1:0][P-1:0] in_chdec;
  output logic out_valid;
  output logic [LANES-1:0][nbl_pkg::P_MAX-1:0] out_poly;
  output logic [LANES-1:0] out_changed;

  // Stage 1: running count of stored symbols per chunk
  logic s1_valid;
  logic [LANES-1:0][Q-1:0] s1_mask;
  logic [LANES-1:0][DEC_W-1:0] s1_dec;
  logic [LANES-1:0][P-1:0] s1_chdec;
  logic [LANES-1:0][CHUNKS-1:0][PREFIX_W-1:0] s1_prefix;

  // Stage 2: chunk holding the decision and its rank inside
  logic s2_valid;
  logic [LANES-1:0][CHUNK_W-1:0] s2_chunk;
  logic [LANES-1:0][CHUNK_BIT_W-1:0] s2_rank;
  logic [LANES-1:0][CHUNK-1:0] s2_bits;
  logic [LANES-1:0][P-1:0] s2_chdec;

  logic [LANES-1:0][CHUNKS-1:0][PREFIX_W-1:0] prefix;
  logic [LANES-1:0][CHUNK_W-1:0] chunk;
  logic [LANES-1:0][PREFIX_W-1:0] below;
  logic [LANES-1:0][P-1:0] index;

  // Count set mask bits chunk by chunk
  always_comb begin
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      for (int unsigned part = 0; part < CHUNKS; part++) begin
        prefix[lane][part] = PREFIX_W'($countones(in_vec[lane].mask[part*CHUNK+:CHUNK]));
        if (part > 0) prefix[lane][part] = prefix[lane][part] + prefix[lane][part-1];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s1_valid  <= 1'b0;
      s2_valid  <= 1'b0;
      out_valid <= 1'b0;
    end else begin
      s1_valid  <= in_valid;
      s2_valid  <= s1_valid;
      out_valid <= s2_valid;
    end
  end

  always_ff @(posedge clk) begin
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      s1_mask[lane] <= in_vec[lane].mask;
      s1_dec[lane] <= in_vec[lane].dec;
      s1_chdec[lane] <= in_chdec[lane];
      s1_prefix[lane] <= prefix[lane];
    end
  end

  // Find the chunk that holds the decision
  always_comb begin
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      chunk[lane] = '0;
      below[lane] = '0;
      for (int unsigned part = 0; part + 1 < CHUNKS; part++) begin
        if (s1_prefix[lane][part] <= PREFIX_W'(s1_dec[lane])) begin
          chunk[lane] = CHUNK_W'(part + 1);
          below[lane] = s1_prefix[lane][part];
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      s2_chunk[lane] <= chunk[lane];
      s2_rank[lane]  <= CHUNK_BIT_W'(PREFIX_W'(s1_dec[lane]) - below[lane]);
      s2_bits[lane]  <= s1_mask[lane][chunk[lane]*CHUNK+:CHUNK];
      s2_chdec[lane] <= s1_chdec[lane];
    end
  end

  // Pick the set bit of that rank within the chunk
  always_comb begin
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      logic [CHUNK_BIT_W-1:0] seen;
      logic [CHUNK_BIT_W-1:0] position;
      seen = '0;
      position = '0;
      for (int bit_index = 0; bit_index < CHUNK; bit_index++) begin
        if (s2_bits[lane][bit_index]) begin
          if (seen == s2_rank[lane]) position = CHUNK_BIT_W'(bit_index);
          seen = seen + 1'b1;
        end
      end
      index[lane] = P'({s2_chunk[lane], position});
    end
  end

  always_ff @(posedge clk) begin
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      out_poly[lane] <= nbl_pkg::to_poly(field_p, nbl_pkg::P_MAX'(index[lane]));
      out_changed[lane] <= (index[lane] != s2_chdec[lane]);
    end
  end

`ifndef SYNTHESIS
  // Decisions index a stored symbol
  for (genvar lane = 0; lane < LANES; lane++) begin : gen_check
    assert property (@(posedge clk) disable iff (!rst_n) in_valid |-> $countones(
        in_vec[lane].mask
    ) > 32'(in_vec[lane].dec))
    else $error("nbl_ctrl_out: lane %0d decision position beyond the stored symbols", lane);
  end
`endif

endmodule

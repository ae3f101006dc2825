// Output decisions of one APP row

module nbl_ctrl_out #(
    parameter nbl_pkg::cfg_t CFG = nbl_pkg::CFG_DEFAULT,
    // Latency from in_valid to out_valid, for the caller's reference: one more
    // above GF(64), where the chunk counts of the 256-bit mask take a stage
    /* verilator lint_off UNUSEDPARAM */
    localparam int unsigned OUT_LAT = (CFG.GF_PMAX > 6) ? 4 : 3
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
  localparam int unsigned COUNT_W = CHUNK_BIT_W + 1;
  localparam int unsigned LEVELS = nbl_pkg::clog2(CHUNKS);
  // Above GF(64) the RAM output is registered with its chunk counts, and the
  // prefix over the 32 chunks is a tree of LEVELS adders instead of a chain
  localparam bit COUNT_STAGE = (P > 6);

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

  logic [LANES-1:0][CHUNKS-1:0][COUNT_W-1:0] count;
  logic [LANES-1:0][CHUNKS-1:0][PREFIX_W-1:0] prefix;
  logic [LANES-1:0][CHUNK_W-1:0] chunk;
  logic [LANES-1:0][PREFIX_W-1:0] below;
  logic [LANES-1:0][P-1:0] index;

  logic pre_valid;
  vec_t [LANES-1:0] pre_vec;
  logic [LANES-1:0][P-1:0] pre_chdec;
  logic [LANES-1:0][CHUNKS-1:0][COUNT_W-1:0] pre_count;

  // Count set mask bits chunk by chunk
  always_comb begin
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      for (int unsigned part = 0; part < CHUNKS; part++) begin
        count[lane][part] = COUNT_W'($countones(in_vec[lane].mask[part*CHUNK+:CHUNK]));
      end
    end
  end

  if (COUNT_STAGE) begin : gen_count_stage
    // Stage 0, above GF(64) only: RAM output and the set bits of each chunk
    logic s0_valid;
    vec_t [LANES-1:0] s0_vec;
    logic [LANES-1:0][P-1:0] s0_chdec;
    logic [LANES-1:0][CHUNKS-1:0][COUNT_W-1:0] s0_count;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) s0_valid <= 1'b0;
      else s0_valid <= in_valid;
    end

    always_ff @(posedge clk) begin
      s0_vec   <= in_vec;
      s0_chdec <= in_chdec;
      s0_count <= count;
    end

    assign pre_valid = s0_valid;
    assign pre_vec   = s0_vec;
    assign pre_chdec = s0_chdec;
    assign pre_count = s0_count;

    // Prefix sums by a tree: at level l every chunk with bit l set adds the
    // running count that ends its lower half-block
    always_comb begin
      for (int unsigned lane = 0; lane < LANES; lane++) begin
        for (int unsigned part = 0; part < CHUNKS; part++) begin
          prefix[lane][part] = PREFIX_W'(pre_count[lane][part]);
        end
        for (int unsigned level = 0; level < LEVELS; level++) begin
          for (int unsigned part = 0; part < CHUNKS; part++) begin
            if (((part >> level) & 1) != 0) begin
              prefix[lane][part] = prefix[lane][part]
                  + prefix[lane][((part >> (level + 1)) << (level + 1)) + (1 << level) - 1];
            end
          end
        end
      end
    end
  end else begin : gen_no_count_stage
    assign pre_valid = in_valid;
    assign pre_vec   = in_vec;
    assign pre_chdec = in_chdec;
    assign pre_count = count;

    // Prefix sums by a chain, short at 8 chunks
    always_comb begin
      for (int unsigned lane = 0; lane < LANES; lane++) begin
        for (int unsigned part = 0; part < CHUNKS; part++) begin
          prefix[lane][part] = PREFIX_W'(pre_count[lane][part]);
          if (part > 0) prefix[lane][part] = prefix[lane][part] + prefix[lane][part-1];
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s1_valid  <= 1'b0;
      s2_valid  <= 1'b0;
      out_valid <= 1'b0;
    end else begin
      s1_valid  <= pre_valid;
      s2_valid  <= s1_valid;
      out_valid <= s2_valid;
    end
  end

  always_ff @(posedge clk) begin
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      s1_mask[lane] <= pre_vec[lane].mask;
      s1_dec[lane] <= pre_vec[lane].dec;
      s1_chdec[lane] <= pre_chdec[lane];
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
  // Answer every read after OUT_LAT cycles
  assert property (@(posedge clk) disable iff (!rst_n) in_valid |-> ##OUT_LAT out_valid)
  else $error("nbl_ctrl_out: no answer %0d cycles after a read", OUT_LAT);

  // Decisions index a stored symbol
  for (genvar lane = 0; lane < LANES; lane++) begin : gen_check
    assert property (@(posedge clk) disable iff (!rst_n) in_valid |-> $countones(
        in_vec[lane].mask
    ) > 32'(in_vec[lane].dec))
    else $error("nbl_ctrl_out: lane %0d decision position beyond the stored symbols", lane);
  end
`endif

endmodule

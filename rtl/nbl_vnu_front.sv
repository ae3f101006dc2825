// Variable-node front end: u from the APP vector and the old check state

module nbl_vnu_front #(
    parameter nbl_pkg::cfg_t CFG = nbl_pkg::CFG_DEFAULT,
    parameter int unsigned SIDE_W = 1,
    localparam int unsigned CHUNK = 16,
    localparam int unsigned FRONT_LAT = (1 << CFG.GF_PMAX) / CHUNK + 1
) (
    clk,
    rst_n,
    field_p,
    in_valid,
    in_app,
    in_exponent,
    in_edge,
    in_y_old,
    in_first,
    in_state,
    in_side,
    out_valid,
    out_u,
    out_y,
    out_app_dec,
    out_exponent,
    out_side
);

  localparam int unsigned P = CFG.GF_PMAX;
  localparam int unsigned Q = 1 << P;
  localparam int unsigned NM = CFG.NM;
  localparam int unsigned LANES = CFG.LANES;
  /* verilator lint_off UNUSEDPARAM */
  `include "nbl_types.svh"
  /* verilator lint_on UNUSEDPARAM */

  localparam int unsigned LLR_W = nbl_pkg::LLR_W;
  localparam int unsigned EDGE_W = nbl_pkg::EDGE_W;
  localparam int unsigned RAW_W = LLR_W + 1;
  localparam int unsigned CHUNKS = Q / CHUNK;
  localparam int unsigned CHUNK_W = (CHUNKS > 1) ? $clog2(CHUNKS) : 1;
  localparam int unsigned BASE_W = $clog2(NM + 1);
  localparam logic [LLR_W-1:0] SAT = LLR_W'(nbl_pkg::SAT);
  localparam logic [RAW_W-1:0] OFFSET = RAW_W'(1 << LLR_W);

  input logic clk;
  input logic rst_n;
  input logic [2:0] field_p;
  input logic in_valid;
  input vec_t in_app;
  input logic [5:0] in_exponent;
  input logic [EDGE_W-1:0] in_edge;
  input logic [5:0] in_y_old;
  input logic in_first;
  input state_t in_state;
  input logic [SIDE_W-1:0] in_side;
  output logic out_valid;
  output full_t out_u;
  output logic [5:0] out_y;
  output logic [5:0] out_app_dec;
  output logic [5:0] out_exponent;
  output logic [SIDE_W-1:0] out_side;

  // Held inputs
  vec_t hold_app;
  state_t hold_state;
  logic [5:0] hold_exponent;
  logic [EDGE_W-1:0] hold_edge;
  logic [5:0] hold_y_old;
  logic hold_first;
  logic [SIDE_W-1:0] hold_side;

  // Chunk sequencing
  logic busy;
  logic [CHUNK_W-1:0] next_chunk;
  logic active;
  logic [CHUNK_W-1:0] chunk;
  logic [5:0] sym_base;
  logic [BASE_W-1:0] next_base;

  // Chunk datapath
  vec_t source_app;
  state_t source_state;
  logic [EDGE_W-1:0] source_edge;
  logic [5:0] source_y_old;
  logic source_first;
  logic [BASE_W-1:0] base;
  logic [BASE_W-1:0] chunk_next_base;
  logic [CHUNK-1:0][LLR_W-1:0] app_value;
  logic [CHUNK-1:0] unstored;
  logic [CHUNK-1:0] is_decision;
  logic [CHUNK-1:0][LLR_W-1:0] c2v;
  logic [CHUNK-1:0][RAW_W-1:0] raw;
  logic [5:0] chunk_decision;
  logic [CHUNKS-1:0][CHUNK-1:0][RAW_W-1:0] collect;
  logic [5:0] app_dec;

  // Minimum and renormalization
  logic reduce_valid;
  logic [CHUNK_W-1:0] reduce_chunk;
  logic [RAW_W-1:0] running;
  logic [CHUNK:0][RAW_W-1:0] reduce_value;
  logic [CHUNK:0] reduce_enable;
  logic [RAW_W-1:0] minimum;
  logic reduce_last;
  logic [Q-1:0] in_field;
  logic [Q-1:0][RAW_W-1:0] difference;
  full_t renormalized;
  logic [Q-1:0] at_minimum;
  logic decision_found;
  logic [5:0] decision;

  always_comb begin
    for (int unsigned x = 0; x < Q; x++) in_field[x] = (7'(x) < (7'd1 << field_p));
  end

  // Hold the inputs for the later chunks
  always_ff @(posedge clk) begin
    if (in_valid) begin
      hold_app <= in_app;
      hold_state <= in_state;
      hold_exponent <= in_exponent;
      hold_edge <= in_edge;
      hold_y_old <= in_y_old;
      hold_first <= in_first;
      hold_side <= in_side;
    end
  end

  // Step through the chunks, the first one straight from the inputs
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy <= 1'b0;
      next_chunk <= '0;
    end else if (in_valid) begin
      busy <= (CHUNKS > 1);
      next_chunk <= CHUNK_W'(1);
    end else if (busy) begin
      busy <= (32'(next_chunk) != CHUNKS - 1);
      next_chunk <= next_chunk + 1'b1;
    end
  end

  assign active = in_valid || busy;
  assign chunk = in_valid ? '0 : next_chunk;
  assign sym_base = 6'(32'(chunk) * CHUNK);

  always_comb begin
    if (in_valid) begin
      source_app = in_app;
      source_state = in_state;
      source_edge = in_edge;
      source_y_old = in_y_old;
      source_first = in_first;
      base = '0;
    end else begin
      source_app = hold_app;
      source_state = hold_state;
      source_edge = hold_edge;
      source_y_old = hold_y_old;
      source_first = hold_first;
      base = next_base;
    end
  end

  // Read the APP chunk and recover the old message chunk
  nbl_vec_unpack #(
      .CFG  (CFG),
      .WIDTH(CHUNK)
  ) u_unpack (
      .in_vec       (source_app),
      .sym_base     (sym_base),
      .in_base      (base),
      .out_value    (app_value),
      .out_unstored (unstored),
      .out_decision (is_decision),
      .out_next_base(chunk_next_base)
  );

  nbl_recover #(
      .CFG  (CFG),
      .WIDTH(CHUNK)
  ) u_recover (
      .field_p (field_p),
      .state   (source_state),
      .y_index (source_y_old),
      .edge_pos(source_edge),
      .sym_base(sym_base),
      .c2v     (c2v)
  );

  // Subtract the old message unless the entry is unstored or saturated
  always_comb begin
    for (int unsigned i = 0; i < CHUNK; i++) begin
      if (unstored[i] || app_value[i] == SAT || source_first) begin
        raw[i] = OFFSET + RAW_W'(app_value[i]);
      end else begin
        raw[i] = OFFSET + RAW_W'(app_value[i]) - RAW_W'(c2v[i]);
      end
    end
  end

  // Locate the decision of the APP vector
  always_comb begin
    chunk_decision = '0;
    for (int unsigned i = 0; i < CHUNK; i++) begin
      if (is_decision[i]) chunk_decision = chunk_decision | (sym_base + 6'(i));
    end
  end

  always_ff @(posedge clk) begin
    if (active) begin
      collect[chunk] <= raw;
      next_base <= chunk_next_base;
      app_dec <= (in_valid ? '0 : app_dec) | chunk_decision;
    end
  end

  // Reduce each chunk one cycle later
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) reduce_valid <= 1'b0;
    else reduce_valid <= active;
  end

  always_ff @(posedge clk) begin
    if (active) reduce_chunk <= chunk;
  end

  always_comb begin
    for (int unsigned i = 0; i < CHUNK; i++) begin
      reduce_value[i]  = collect[reduce_chunk][i];
      reduce_enable[i] = in_field[32'(reduce_chunk)*CHUNK+i];
    end
    reduce_value[CHUNK]  = running;
    reduce_enable[CHUNK] = (reduce_chunk != '0);
  end

  // Compare all pairs at once, so the minimum leaves time for renormalization
  nbl_vnu_min #(
      .COUNT(CHUNK + 1),
      .WIDTH(RAW_W),
      .GROUP(CHUNK + 1)
  ) u_minimum (
      .values (reduce_value),
      .enable (reduce_enable),
      .minimum(minimum)
  );

  assign reduce_last = reduce_valid && (32'(reduce_chunk) == CHUNKS - 1);

  always_ff @(posedge clk) begin
    if (reduce_valid) running <= minimum;
  end

  // Renormalize and saturate after the last chunk
  always_comb begin
    for (int unsigned x = 0; x < Q; x++) begin
      difference[x]   = collect[x/CHUNK][x%CHUNK] - minimum;
      renormalized[x] = (difference[x] > RAW_W'(SAT)) ? SAT : LLR_W'(difference[x]);
      at_minimum[x]   = in_field[x] && (collect[x/CHUNK][x%CHUNK] == minimum);
    end
  end

  // Find the decision of u
  nbl_vnu_first #(
      .CFG(CFG)
  ) u_decision (
      .candidates(at_minimum),
      .rotate    (hold_exponent),
      .found     (decision_found),
      .index     (decision)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) out_valid <= 1'b0;
    else out_valid <= reduce_last;
  end

  always_ff @(posedge clk) begin
    if (reduce_last) begin
      out_u <= renormalized;
      out_y <= decision;
      out_app_dec <= app_dec;
      out_exponent <= hold_exponent;
      out_side <= hold_side;
    end
  end

`ifndef SYNTHESIS
  // Fixed latency
  assert property (@(posedge clk) disable iff (!rst_n) in_valid |-> ##FRONT_LAT out_valid)
  else $error("nbl_vnu_front: output not FRONT_LAT cycles after the input");

  // One vector per slot
  assume property (@(posedge clk) disable iff (!rst_n) in_valid |=> !in_valid ##1 !in_valid ##1 !in_valid)
  else $error("nbl_vnu_front: in_valid more often than once per 4 cycles");

  // Stored-vector invariants of the APP vector read
  assert property (@(posedge clk) disable iff (!rst_n) active |-> (source_app.mask & ~in_field) == '0)
  else $error("nbl_vnu_front: APP mask bit above the field");
  assert property (@(posedge clk) disable iff (!rst_n) active |-> $countones(
      source_app.mask
  ) == NM || source_app.mask == in_field)
  else $error("nbl_vnu_front: APP mask does not hold NM entries");

  // Renormalized u has a zero and a decision
  assert property (@(posedge clk) disable iff (!rst_n) reduce_last |-> decision_found)
  else $error("nbl_vnu_front: no symbol at the minimum");
`endif

endmodule

// Variable-node front end: u from the APP vector and the old check state

module nbl_vnu_front #(
    parameter nbl_pkg::cfg_t CFG = nbl_pkg::CFG_DEFAULT,
    parameter int unsigned SIDE_W = 1,
    localparam int unsigned FRONT_LAT = 3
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
  localparam int unsigned HALF = Q / 2;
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

  // Held inputs for the upper half
  vec_t hold_app;
  state_t hold_state;
  logic [5:0] hold_exponent;
  logic [EDGE_W-1:0] hold_edge;
  logic [5:0] hold_y_old;
  logic hold_first;
  logic [SIDE_W-1:0] hold_side;
  logic [BASE_W-1:0] hold_base;
  logic [5:0] hold_dec;

  // Half datapath
  logic upper;
  vec_t source_app;
  state_t source_state;
  logic [EDGE_W-1:0] source_edge;
  logic [5:0] source_y_old;
  logic source_first;
  logic [5:0] sym_base;
  logic [BASE_W-1:0] base;
  logic [BASE_W-1:0] next_base;
  logic [HALF-1:0][LLR_W-1:0] app_value;
  logic [HALF-1:0] unstored;
  logic [HALF-1:0] is_decision;
  logic [HALF-1:0][LLR_W-1:0] c2v;
  logic [HALF-1:0][RAW_W-1:0] raw;
  logic [5:0] half_decision;

  // Stage registers
  logic [Q-1:0] in_field;
  logic valid1;
  logic valid2;
  logic [HALF-1:0][RAW_W-1:0] raw_low;
  logic [HALF-1:0][RAW_W-1:0] raw_low_late;
  logic [HALF-1:0][RAW_W-1:0] raw_high;
  logic [RAW_W-1:0] low_minimum;
  logic [RAW_W-1:0] high_minimum;
  logic [RAW_W-1:0] minimum;
  logic [5:0] stage_exponent;
  logic [5:0] stage_app_dec;
  logic [SIDE_W-1:0] stage_side;

  // Renormalization
  logic [Q-1:0][RAW_W-1:0] collected;
  logic [Q-1:0][RAW_W-1:0] difference;
  logic [Q-1:0] at_minimum;
  logic decision_found;

  always_comb begin
    for (int unsigned x = 0; x < Q; x++) in_field[x] = (7'(x) < (7'd1 << field_p));
  end

  // Read the lower half from the inputs and the upper half from the held copy
  assign upper = valid1;
  assign sym_base = upper ? 6'(HALF) : 6'd0;

  always_comb begin
    if (upper) begin
      source_app = hold_app;
      source_state = hold_state;
      source_edge = hold_edge;
      source_y_old = hold_y_old;
      source_first = hold_first;
      base = hold_base;
    end else begin
      source_app = in_app;
      source_state = in_state;
      source_edge = in_edge;
      source_y_old = in_y_old;
      source_first = in_first;
      base = '0;
    end
  end

  nbl_vec_unpack #(
      .CFG  (CFG),
      .WIDTH(HALF)
  ) u_unpack (
      .in_vec       (source_app),
      .sym_base     (sym_base),
      .in_base      (base),
      .out_value    (app_value),
      .out_unstored (unstored),
      .out_decision (is_decision),
      .out_next_base(next_base)
  );

  nbl_recover #(
      .CFG  (CFG),
      .WIDTH(HALF)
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
    for (int unsigned i = 0; i < HALF; i++) begin
      if (unstored[i] || app_value[i] == SAT || source_first) begin
        raw[i] = OFFSET + RAW_W'(app_value[i]);
      end else begin
        raw[i] = OFFSET + RAW_W'(app_value[i]) - RAW_W'(c2v[i]);
      end
    end
  end

  // Locate the decision of the APP vector
  always_comb begin
    half_decision = '0;
    for (int unsigned i = 0; i < HALF; i++) begin
      if (is_decision[i]) half_decision = half_decision | (sym_base + 6'(i));
    end
  end

  // Lower half in the entry cycle
  always_ff @(posedge clk) begin
    if (in_valid) begin
      hold_app <= in_app;
      hold_state <= in_state;
      hold_exponent <= in_exponent;
      hold_edge <= in_edge;
      hold_y_old <= in_y_old;
      hold_first <= in_first;
      hold_side <= in_side;
      hold_base <= next_base;
      hold_dec <= half_decision;
      raw_low <= raw;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid1 <= 1'b0;
      valid2 <= 1'b0;
      out_valid <= 1'b0;
    end else begin
      valid1 <= in_valid;
      valid2 <= valid1;
      out_valid <= valid2;
    end
  end

  nbl_vnu_min #(
      .COUNT(HALF),
      .WIDTH(RAW_W),
      .GROUP(4)
  ) u_low_minimum (
      .values (raw_low),
      .enable (in_field[HALF-1:0]),
      .minimum(low_minimum)
  );

  // Upper half one cycle later; the lower half is copied because the next vector reuses its register
  always_ff @(posedge clk) begin
    if (valid1) begin
      raw_high <= raw;
      raw_low_late <= raw_low;
      minimum <= low_minimum;
      stage_exponent <= hold_exponent;
      stage_app_dec <= hold_dec | half_decision;
      stage_side <= hold_side;
    end
    if (valid2) minimum <= (high_minimum < minimum) ? high_minimum : minimum;
  end

  nbl_vnu_min #(
      .COUNT(HALF),
      .WIDTH(RAW_W),
      .GROUP(4)
  ) u_high_minimum (
      .values (raw_high),
      .enable (in_field[Q-1:HALF]),
      .minimum(high_minimum)
  );

  // Renormalize and saturate
  assign collected = {raw_high, raw_low_late};

  always_comb begin
    for (int unsigned x = 0; x < Q; x++) begin
      difference[x] = collected[x] - minimum;
      out_u[x] = (difference[x] > RAW_W'(SAT)) ? SAT : LLR_W'(difference[x]);
      at_minimum[x] = in_field[x] && (collected[x] == minimum);
    end
  end

  // Find the decision of u
  nbl_vnu_first #(
      .CFG(CFG)
  ) u_decision (
      .candidates(at_minimum),
      .rotate    (stage_exponent),
      .found     (decision_found),
      .index     (out_y)
  );

  assign out_app_dec  = stage_app_dec;
  assign out_exponent = stage_exponent;
  assign out_side     = stage_side;

`ifndef SYNTHESIS
  // Fixed latency
  assert property (@(posedge clk) disable iff (!rst_n) in_valid |-> ##FRONT_LAT out_valid)
  else $error("nbl_vnu_front: output not FRONT_LAT cycles after the input");

  // One vector every two cycles
  assume property (@(posedge clk) disable iff (!rst_n) in_valid |=> !in_valid)
  else $error("nbl_vnu_front: in_valid in consecutive cycles");

  // Stored-vector invariants of the APP vector read
  assert property (@(posedge clk) disable iff (!rst_n)
      in_valid || valid1 |-> (source_app.mask & ~in_field) == '0)
  else $error("nbl_vnu_front: APP mask bit above the field");
  assert property (@(posedge clk) disable iff (!rst_n) in_valid || valid1 |-> $countones(
      source_app.mask
  ) == NM || source_app.mask == in_field)
  else $error("nbl_vnu_front: APP mask does not hold NM entries");

  // Renormalized u has a zero and a decision
  assert property (@(posedge clk) disable iff (!rst_n) out_valid |-> decision_found)
  else $error("nbl_vnu_front: no symbol at the minimum");
`endif

endmodule

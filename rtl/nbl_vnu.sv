// Variable-node unit

module nbl_vnu #(
    parameter nbl_pkg::cfg_t CFG = nbl_pkg::CFG_DEFAULT,
    parameter int unsigned SIDE_W = 1,
    localparam int unsigned P1_LAT = (1 << CFG.GF_PMAX) / 16 + 5,
    localparam int unsigned P2_LAT = (1 << CFG.GF_PMAX) / 16 + 7
) (
    clk,
    rst_n,
    field_p,
    p1_valid,
    p1_app,
    p1_exponent,
    p1_edge,
    p1_y_old,
    p1_first,
    p1_state,
    p1_side,
    p1_out_valid,
    p1_u,
    p1_y,
    p1_app_dec,
    p1_out_side,
    p2_valid,
    p2_app,
    p2_exponent,
    p2_edge,
    p2_y_old,
    p2_first,
    p2_state_old,
    p2_state_new,
    p2_side,
    p2_out_valid,
    p2_app_new,
    p2_y_new,
    p2_flip,
    p2_out_side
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
  localparam int unsigned STATE_W = $bits(state_t);
  localparam logic [LLR_W-1:0] SAT = LLR_W'(nbl_pkg::SAT);

  input logic clk;
  input logic rst_n;
  input logic [2:0] field_p;

  input logic p1_valid;
  input vec_t p1_app;
  input logic [5:0] p1_exponent;
  input logic [EDGE_W-1:0] p1_edge;
  input logic [5:0] p1_y_old;
  input logic p1_first;
  input state_t p1_state;
  input logic [SIDE_W-1:0] p1_side;
  output logic p1_out_valid;
  output vec_t p1_u;
  output logic [5:0] p1_y;
  output logic [5:0] p1_app_dec;
  output logic [SIDE_W-1:0] p1_out_side;

  input logic p2_valid;
  input vec_t p2_app;
  input logic [5:0] p2_exponent;
  input logic [EDGE_W-1:0] p2_edge;
  input logic [5:0] p2_y_old;
  input logic p2_first;
  input state_t p2_state_old;
  input state_t p2_state_new;
  input logic [SIDE_W-1:0] p2_side;
  output logic p2_out_valid;
  output vec_t p2_app_new;
  output logic [5:0] p2_y_new;
  output logic p2_flip;
  output logic [SIDE_W-1:0] p2_out_side;

  // Phase 1 signals
  logic u1_valid;
  full_t u1_value;
  logic [5:0] u1_y;
  logic [5:0] u1_app_dec;
  logic [5:0] u1_exponent;
  logic [SIDE_W-1:0] u1_side;
  logic select1_valid;
  logic [Q-1:0] select1_mask;
  logic [5:0] select1_dec;
  full_t select1_value;
  logic [5+SIDE_W:0] select1_side;

  // Phase 2 signals
  logic u2_valid;
  full_t u2_value;
  logic [5:0] u2_y;
  logic [5:0] u2_app_dec;
  logic [5:0] u2_exponent;
  logic [SIDE_W+STATE_W+EDGE_W-1:0] u2_side;
  logic [SIDE_W-1:0] u2_caller_side;
  state_t u2_state_new;
  logic [EDGE_W-1:0] u2_edge;
  logic [Q-1:0][LLR_W-1:0] c2v_new;
  logic [Q-1:0] in_field;
  logic sum_valid;
  logic [Q-1:0][RAW_W-1:0] sum;
  logic [5:0] sum_y;
  logic [5:0] sum_app_dec;
  logic [5:0] sum_exponent;
  logic [SIDE_W-1:0] sum_side;
  logic [RAW_W-1:0] sum_minimum;
  logic [Q-1:0][RAW_W-1:0] sum_difference;
  full_t sum_renormalized;
  logic app_valid;
  full_t app_value;
  logic [5:0] app_y;
  logic [5:0] app_app_dec;
  logic [5:0] app_exponent;
  logic [SIDE_W-1:0] app_side;
  logic select2_valid;
  logic [Q-1:0] select2_mask;
  logic [5:0] select2_dec;
  full_t select2_value;
  logic [11+SIDE_W:0] select2_side;
  logic [5:0] select2_y;
  logic [5:0] select2_app_dec;
  logic [SIDE_W-1:0] select2_caller_side;
  logic [6+SIDE_W:0] pack2_side;

  always_comb begin
    for (int unsigned x = 0; x < Q; x++) in_field[x] = (7'(x) < (7'd1 << field_p));
  end

  // Phase 1: u, select, pack

  nbl_vnu_front #(
      .CFG   (CFG),
      .SIDE_W(SIDE_W)
  ) u_front1 (
      .clk         (clk),
      .rst_n       (rst_n),
      .field_p     (field_p),
      .in_valid    (p1_valid),
      .in_app      (p1_app),
      .in_exponent (p1_exponent),
      .in_edge     (p1_edge),
      .in_y_old    (p1_y_old),
      .in_first    (p1_first),
      .in_state    (p1_state),
      .in_side     (p1_side),
      .out_valid   (u1_valid),
      .out_u       (u1_value),
      .out_y       (u1_y),
      .out_app_dec (u1_app_dec),
      .out_exponent(u1_exponent),
      .out_side    (u1_side)
  );

  nbl_rsel #(
      .CFG   (CFG),
      .SIDE_W(6 + SIDE_W),
      .HOLD  (1'b1)
  ) u_select1 (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (u1_valid),
      .field_p  (field_p),
      .in_rotate(u1_exponent),
      .in_value (u1_value),
      .in_side  ({u1_app_dec, u1_side}),
      .out_valid(select1_valid),
      .out_mask (select1_mask),
      .out_dec  (select1_dec),
      .out_value(select1_value),
      .out_side (select1_side)
  );

  nbl_vec_pack #(
      .CFG   (CFG),
      .SIDE_W(12 + SIDE_W)
  ) u_pack1 (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (select1_valid),
      .field_p  (field_p),
      .in_mask  (select1_mask),
      .in_dec   (select1_dec),
      .in_value (select1_value),
      .in_side  ({select1_dec, select1_side}),
      .out_valid(p1_out_valid),
      .out_vec  (p1_u),
      .out_side ({p1_y, p1_app_dec, p1_out_side})
  );

  // Phase 2: u and its decision

  nbl_vnu_front #(
      .CFG   (CFG),
      .SIDE_W(SIDE_W + STATE_W + EDGE_W)
  ) u_front2 (
      .clk         (clk),
      .rst_n       (rst_n),
      .field_p     (field_p),
      .in_valid    (p2_valid),
      .in_app      (p2_app),
      .in_exponent (p2_exponent),
      .in_edge     (p2_edge),
      .in_y_old    (p2_y_old),
      .in_first    (p2_first),
      .in_state    (p2_state_old),
      .in_side     ({p2_side, p2_state_new, p2_edge}),
      .out_valid   (u2_valid),
      .out_u       (u2_value),
      .out_y       (u2_y),
      .out_app_dec (u2_app_dec),
      .out_exponent(u2_exponent),
      .out_side    (u2_side)
  );

  assign {u2_caller_side, u2_state_new, u2_edge} = u2_side;

  // Phase 2: add the new message
  nbl_recover #(
      .CFG  (CFG),
      .WIDTH(Q)
  ) u_recover_new (
      .field_p (field_p),
      .state   (u2_state_new),
      .y_index (u2_y),
      .edge_pos(u2_edge),
      .sym_base(6'd0),
      .c2v     (c2v_new)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) sum_valid <= 1'b0;
    else sum_valid <= u2_valid;
  end

  always_ff @(posedge clk) begin
    if (u2_valid) begin
      for (int unsigned x = 0; x < Q; x++) sum[x] <= RAW_W'(u2_value[x]) + RAW_W'(c2v_new[x]);
      sum_y <= u2_y;
      sum_app_dec <= u2_app_dec;
      sum_exponent <= u2_exponent;
      sum_side <= u2_caller_side;
    end
  end

  // Phase 2: renormalize and saturate the sum
  nbl_vnu_min #(
      .COUNT(Q),
      .WIDTH(RAW_W),
      .GROUP(8)
  ) u_sum_minimum (
      .values (sum),
      .enable (in_field),
      .minimum(sum_minimum)
  );

  // Keep a saturated sum at SAT unless it is the minimum, so that the next subtraction passes it unchanged
  always_comb begin
    for (int unsigned x = 0; x < Q; x++) begin
      sum_difference[x] = sum[x] - sum_minimum;
      sum_renormalized[x] = ((sum_difference[x] > RAW_W'(SAT)) ||
                             ((sum[x] >= RAW_W'(SAT)) && (sum_difference[x] != '0))) ?
          SAT : LLR_W'(sum_difference[x]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) app_valid <= 1'b0;
    else app_valid <= sum_valid;
  end

  always_ff @(posedge clk) begin
    if (sum_valid) begin
      app_value <= sum_renormalized;
      app_y <= sum_y;
      app_app_dec <= sum_app_dec;
      app_exponent <= sum_exponent;
      app_side <= sum_side;
    end
  end

  // Phase 2: select and pack the new APP vector
  nbl_rsel #(
      .CFG   (CFG),
      .SIDE_W(12 + SIDE_W),
      .HOLD  (1'b1)
  ) u_select2 (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (app_valid),
      .field_p  (field_p),
      .in_rotate(app_exponent),
      .in_value (app_value),
      .in_side  ({app_y, app_app_dec, app_side}),
      .out_valid(select2_valid),
      .out_mask (select2_mask),
      .out_dec  (select2_dec),
      .out_value(select2_value),
      .out_side (select2_side)
  );

  assign {select2_y, select2_app_dec, select2_caller_side} = select2_side;
  assign pack2_side = {select2_y, select2_dec != select2_app_dec, select2_caller_side};

  nbl_vec_pack #(
      .CFG   (CFG),
      .SIDE_W(7 + SIDE_W)
  ) u_pack2 (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (select2_valid),
      .field_p  (field_p),
      .in_mask  (select2_mask),
      .in_dec   (select2_dec),
      .in_value (select2_value),
      .in_side  (pack2_side),
      .out_valid(p2_out_valid),
      .out_vec  (p2_app_new),
      .out_side ({p2_y_new, p2_flip, p2_out_side})
  );

`ifndef SYNTHESIS
  logic [Q-1:0] field_symbols;
  logic [  7:0] quiet;

  always_comb begin
    for (int unsigned x = 0; x < Q; x++) field_symbols[x] = (7'(x) < (7'd1 << field_p));
  end

  // Count the cycles since the last vector entered
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) quiet <= '1;
    else if (p1_valid || p2_valid) quiet <= '0;
    else if (quiet != '1) quiet <= quiet + 1'b1;
  end

  // Fixed latencies
  assert property (@(posedge clk) disable iff (!rst_n) p1_valid |-> ##P1_LAT p1_out_valid)
  else $error("nbl_vnu: phase 1 output not P1_LAT cycles after the input");
  assert property (@(posedge clk) disable iff (!rst_n) p2_valid |-> ##P2_LAT p2_out_valid)
  else $error("nbl_vnu: phase 2 output not P2_LAT cycles after the input");

  // The select finds the decision that the front end found
  assert property (@(posedge clk) disable iff (!rst_n) u1_valid |-> ##3 select1_dec == $past(
      u1_y, 3
  ))
  else $error("nbl_vnu: select and front end disagree on the decision");

  // One vector per slot on each phase
  assume property (@(posedge clk) disable iff (!rst_n) p1_valid |=> !p1_valid ##1 !p1_valid ##1 !p1_valid)
  else $error("nbl_vnu: p1_valid more often than once per 4 cycles");
  assume property (@(posedge clk) disable iff (!rst_n) p2_valid |=> !p2_valid ##1 !p2_valid ##1 !p2_valid)
  else $error("nbl_vnu: p2_valid more often than once per 4 cycles");

  // Field changes only between jobs
  assume property (@(posedge clk) disable iff (!rst_n) 32'(quiet) < P2_LAT |-> $stable(field_p))
  else $error("nbl_vnu: field_p changed with vectors in flight");

  // Stored-vector invariants on both outputs
  assert property (@(posedge clk) disable iff (!rst_n) p1_out_valid |-> ($countones(
      p1_u.mask
  ) == NM) || (Q'(p1_u.mask) == field_symbols))
  else $error("nbl_vnu: phase 1 mask does not hold NM entries");
  assert property (@(posedge clk) disable iff (!rst_n) p2_out_valid |-> ($countones(
      p2_app_new.mask
  ) == NM) || (Q'(p2_app_new.mask) == field_symbols))
  else $error("nbl_vnu: phase 2 mask does not hold NM entries");
  assert property (@(posedge clk) disable iff (!rst_n)
      p1_out_valid |-> (p1_u.mask & ~field_symbols) == '0)
  else $error("nbl_vnu: phase 1 mask bit above the field");
  assert property (@(posedge clk) disable iff (!rst_n)
      p2_out_valid |-> (p2_app_new.mask & ~field_symbols) == '0)
  else $error("nbl_vnu: phase 2 mask bit above the field");
  assert property (@(posedge clk) disable iff (!rst_n)
      p1_out_valid |-> p1_u.mask[P'(p1_y)] && 32'(p1_u.dec) == $countones(
      p1_u.mask & ((Q'(1) << p1_y) - 1'b1)
  ))
  else $error("nbl_vnu: phase 1 decision position does not match p1_y");
  assert property (@(posedge clk) disable iff (!rst_n)
      p2_out_valid |-> 32'(p2_app_new.dec) < $countones(
      p2_app_new.mask
  ))
  else $error("nbl_vnu: phase 2 decision position outside the mask");
`endif

endmodule

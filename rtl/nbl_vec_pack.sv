// Full values to truncated vector

module nbl_vec_pack #(
    parameter nbl_pkg::cfg_t CFG = nbl_pkg::CFG_DEFAULT,
    parameter int unsigned SIDE_W = 1,
    localparam int unsigned PACK_LAT = 2
) (
    clk,
    rst_n,
    in_valid,
    field_p,
    in_mask,
    in_dec,
    in_value,
    in_side,
    out_valid,
    out_vec,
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
  localparam int unsigned COUNT_W = $clog2(Q + 1);
  localparam int unsigned LAST_STEP = 1 << (P - 1);

  input logic clk;
  input logic rst_n;
  input logic in_valid;
  input logic [2:0] field_p;
  input logic [Q-1:0] in_mask;
  input logic [5:0] in_dec;
  input full_t in_value;
  input logic [SIDE_W-1:0] in_side;
  output logic out_valid;
  output vec_t out_vec;
  output logic [SIDE_W-1:0] out_side;

  logic [COUNT_W-1:0] unstored_total;
  logic [Q-1:0] stored_below;
  logic [Q-1:0][COUNT_W-1:0] gap;
  logic [DEC_W-1:0] position;
  vec_t packed_vec;

  // Between the two cycles
  logic mid_valid;
  logic [NM-1:0] mid_ok;
  logic [NM-1:0][LLR_W-1:0] mid_value;
  logic [NM-1:0] mid_gap;
  logic [NM-1:0] mid_far_ok;
  logic [NM-1:0][LLR_W-1:0] mid_far_value;
  logic [NM-1:0] mid_far_gap;
  logic [Q-1:0] mid_mask;
  logic [DEC_W-1:0] mid_position;
  logic [SIDE_W-1:0] mid_side;
  logic [NM-1:0] last_ok;
  logic [NM-1:0][LLR_W-1:0] last_value;

  // Count the unstored symbols below each symbol
  nbl_vnu_prefix #(
      .COUNT  (Q),
      .VALUE_W(1),
      .SUM_W  (COUNT_W)
  ) u_gap (
      .values(~in_mask),
      .below (gap),
      .total (unstored_total)
  );

  // Move every stored symbol down by its gap, one bit of the gap per stage, all but the last stage
  for (genvar s = 0; s < P - 1; s++) begin : gen_stage
    localparam int unsigned STEP = 1 << s;
    logic [Q-1:0] source_ok;
    logic [Q-1:0][LLR_W-1:0] source_value;
    logic [Q-1:0][COUNT_W-1:0] source_gap;
    // The last registered stage leaves positions and gap bits that the last stage does not read
    /* verilator lint_off UNUSEDSIGNAL */
    logic [Q-1:0] ok;
    logic [Q-1:0][LLR_W-1:0] value;
    logic [Q-1:0][COUNT_W-1:0] moved_gap;
    /* verilator lint_on UNUSEDSIGNAL */

    if (s == 0) begin : gen_from_input
      assign source_ok = in_mask;
      assign source_value = in_value;
      assign source_gap = gap;
    end else begin : gen_from_stage
      assign source_ok = gen_stage[s-1].ok;
      assign source_value = gen_stage[s-1].value;
      assign source_gap = gen_stage[s-1].moved_gap;
    end

    for (genvar x = 0; x < Q; x++) begin : gen_position
      if (x + STEP < Q) begin : gen_move
        logic arrive;
        assign arrive = source_ok[x+STEP] && source_gap[x+STEP][s];
        assign ok[x] = arrive || (source_ok[x] && !source_gap[x][s]);
        assign value[x] = arrive ? source_value[x+STEP] : source_value[x];
        assign moved_gap[x] = arrive ? source_gap[x+STEP] : source_gap[x];
      end else begin : gen_stay
        assign ok[x] = source_ok[x] && !source_gap[x][s];
        assign value[x] = source_value[x];
        assign moved_gap[x] = source_gap[x];
      end
    end
  end

  // Position of the decision among the stored symbols
  always_comb begin
    for (int unsigned x = 0; x < Q; x++) stored_below[x] = in_mask[x] && (6'(x) < in_dec);
  end

  nbl_vnu_count #(
      .WIDTH  (Q),
      .COUNT_W(DEC_W)
  ) u_position (
      .bits (stored_below),
      .count(position)
  );

  // Register the positions that the last stage can still bring below NM, because the gap prefix
  // and every stage together do not fit in one cycle
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mid_valid <= 1'b0;
      out_valid <= 1'b0;
    end else begin
      mid_valid <= in_valid;
      out_valid <= mid_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (in_valid) begin
      for (int unsigned j = 0; j < NM; j++) begin
        mid_ok[j] <= gen_stage[P-2].ok[j];
        mid_value[j] <= gen_stage[P-2].value[j];
        mid_gap[j] <= gen_stage[P-2].moved_gap[j][P-1];
        mid_far_ok[j] <= gen_stage[P-2].ok[j+LAST_STEP];
        mid_far_value[j] <= gen_stage[P-2].value[j+LAST_STEP];
        mid_far_gap[j] <= gen_stage[P-2].moved_gap[j+LAST_STEP][P-1];
      end
      mid_mask <= in_mask;
      mid_position <= position;
      mid_side <= in_side;
    end
  end

  // Last stage on the first NM positions
  always_comb begin
    for (int unsigned j = 0; j < NM; j++) begin
      logic arrive;
      arrive = mid_far_ok[j] && mid_far_gap[j];
      last_ok[j] = arrive || (mid_ok[j] && !mid_gap[j]);
      last_value[j] = arrive ? mid_far_value[j] : mid_value[j];
    end
  end

  // Drop the decision from the compacted symbols
  always_comb begin
    packed_vec.mask = mid_mask;
    packed_vec.dec  = mid_position;
    for (int unsigned j = 0; j < NM - 1; j++) begin
      if (DEC_W'(j) < mid_position) begin
        packed_vec.llr[j] = last_ok[j] ? last_value[j] : '0;
      end else begin
        packed_vec.llr[j] = last_ok[j+1] ? last_value[j+1] : '0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (mid_valid) begin
      out_vec  <= packed_vec;
      out_side <= mid_side;
    end
  end

`ifndef SYNTHESIS
  logic [  2:0] mid_field;
  logic [  2:0] out_field;
  logic [Q-1:0] out_field_mask;
  always_ff @(posedge clk) begin
    if (in_valid) mid_field <= field_p;
    if (mid_valid) out_field <= mid_field;
  end
  always_comb begin
    for (int unsigned x = 0; x < Q; x++) out_field_mask[x] = (7'(x) < (7'd1 << out_field));
  end

  // Fixed latency
  assert property (@(posedge clk) disable iff (!rst_n) in_valid |-> ##PACK_LAT out_valid)
  else $error("nbl_vec_pack: output not PACK_LAT cycles after the input");

  // Exactly NM stored symbols, or every field symbol
  assert property (@(posedge clk) disable iff (!rst_n)
      in_valid |-> 32'(unstored_total) == Q - NM || 32'(unstored_total) == Q - (1 << field_p))
  else $error("nbl_vec_pack: wrong number of stored symbols");

  // Decision stored with LLR 0
  assert property (@(posedge clk) disable iff (!rst_n) in_valid |-> in_mask[P'(in_dec)])
  else $error("nbl_vec_pack: decision not in the mask");
  assert property (@(posedge clk) disable iff (!rst_n) in_valid |-> in_value[in_dec] == '0)
  else $error("nbl_vec_pack: decision LLR not 0");

  // Stored-vector invariants
  assert property (@(posedge clk) disable iff (!rst_n) out_valid |-> ($countones(
      out_vec.mask
  ) == NM) || (((7'd1 << out_field) <= 7'(NM)) && out_vec.mask == out_field_mask))
  else $error("nbl_vec_pack: mask does not hold NM entries");
  assert property (@(posedge clk) disable iff (!rst_n)
      out_valid |-> (out_vec.mask & ~out_field_mask) == '0)
  else $error("nbl_vec_pack: mask bit above the field");
  assert property (@(posedge clk) disable iff (!rst_n) out_valid |-> 32'(out_vec.dec) < $countones(
      out_vec.mask
  ))
  else $error("nbl_vec_pack: decision position outside the mask");
`endif

endmodule

// Full values to truncated vector

module nbl_vec_pack #(
    parameter nbl_pkg::cfg_t CFG = nbl_pkg::CFG_DEFAULT,
    parameter int unsigned SIDE_W = 1,
    localparam int unsigned COMPACT_STAGE = (CFG.GF_PMAX > 6) ? 1 : 0,
    localparam int unsigned PACK_LAT = 3 + COMPACT_STAGE
) (
    clk,
    rst_n,
    in_valid,
    field_p,
    in_mask,
    in_dec,
    in_floor,
    in_side,
    in_half_listed,
    in_half_value,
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
  localparam logic [LLR_W-1:0] SAT = LLR_W'(nbl_pkg::SAT);
  localparam int unsigned HALF = Q / 2;
  localparam int unsigned STEPS = $clog2(HALF);
  localparam int unsigned GAP_W = $clog2(HALF + 1);
  localparam int unsigned LIST = NM - 1;
  localparam int unsigned LIST_COUNT_W = $clog2(LIST + 1);
  localparam int unsigned SHIFTS = $clog2(LIST + 1);
  localparam int unsigned SPLIT = 2;

  input logic clk;
  input logic rst_n;
  input logic in_valid;
  input logic [nbl_pkg::FIELD_W-1:0] field_p;
  input logic [Q-1:0] in_mask;
  input logic [P-1:0] in_dec;
  input logic [LLR_W-1:0] in_floor;
  input logic [SIDE_W-1:0] in_side;
  input logic [HALF-1:0] in_half_listed;
  input logic [HALF-1:0][LLR_W-1:0] in_half_value;
  output logic out_valid;
  output vec_t out_vec;
  output logic [SIDE_W-1:0] out_side;

  logic [Q-1:0] stored_below;
  logic [DEC_W-1:0] position;

  // Half compaction, shared by the two halves
  logic [HALF-1:0][GAP_W-1:0] gap;
  logic [GAP_W-1:0] gap_total;
  logic [LIST-1:0][LLR_W-1:0] compacted;

  // Between the cycles
  logic mid_valid;
  logic late_valid;
  logic list_valid;
  logic merge_valid;
  logic [GAP_W-1:0] list_total;
  logic [LIST-1:0][LLR_W-1:0] low_list;
  logic [LIST_COUNT_W-1:0] low_count;
  logic [LIST-1:0][LLR_W-1:0] high_list;
  logic [Q-1:0] late_mask;
  logic [DEC_W-1:0] late_position;
  logic [SIDE_W-1:0] late_side;
  logic [LLR_W-1:0] late_floor;
  logic [LIST-1:0][LLR_W-1:0] merged;
  logic [LIST-1:0][LLR_W-1:0] renormalized;
  logic [LIST-1:0] unused;

  // Count the unlisted symbols below each symbol
  nbl_vnu_prefix #(
      .COUNT  (HALF),
      .VALUE_W(1),
      .SUM_W  (GAP_W)
  ) u_gap (
      .values(~in_half_listed),
      .below (gap),
      .total (gap_total)
  );

  // Move every listed symbol down by its gap, one bit of the gap per step
  for (genvar s = 0; s < STEPS; s++) begin : gen_step
    localparam int unsigned STEP = 1 << s;
    logic [HALF-1:0] source_ok;
    logic [HALF-1:0][LLR_W-1:0] source_value;
    logic [HALF-1:0][GAP_W-1:0] source_gap;
    // The last step leaves positions past the list and gap bits that nothing reads
    /* verilator lint_off UNUSEDSIGNAL */
    logic [HALF-1:0] ok;
    logic [HALF-1:0][LLR_W-1:0] value;
    logic [HALF-1:0][GAP_W-1:0] moved_gap;
    /* verilator lint_on UNUSEDSIGNAL */

    if (s == 0) begin : gen_from_input
      assign source_ok = in_half_listed;
      assign source_value = in_half_value;
      assign source_gap = gap;
    end else if (COMPACT_STAGE != 0 && s == SPLIT) begin : gen_from_stage
      // Register each half midway through its compaction at fields above GF(64). The gap bits
      // already used are never read, so synthesis drops their flops.
      /* verilator lint_off UNUSEDSIGNAL */
      logic [GAP_W-1:0] staged_total;
      /* verilator lint_on UNUSEDSIGNAL */
      always_ff @(posedge clk) begin
        source_ok <= gen_step[s-1].ok;
        source_value <= gen_step[s-1].value;
        source_gap <= gen_step[s-1].moved_gap;
        staged_total <= gap_total;
      end
    end else begin : gen_from_step
      assign source_ok = gen_step[s-1].ok;
      assign source_value = gen_step[s-1].value;
      assign source_gap = gen_step[s-1].moved_gap;
    end

    for (genvar x = 0; x < HALF; x++) begin : gen_position
      if (x + STEP < HALF) begin : gen_move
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

  // Every half lists at most LIST symbols, and the two lists together exactly LIST
  assign compacted = gen_step[STEPS-1].value[LIST-1:0];

  // Time the lists and the merge by the compaction stage
  if (COMPACT_STAGE != 0) begin : gen_staged_valid
    assign list_valid = mid_valid;
    assign list_total = gen_step[SPLIT].gen_from_stage.staged_total;
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) merge_valid <= 1'b0;
      else merge_valid <= late_valid;
    end
  end else begin : gen_direct_valid
    assign list_valid  = in_valid;
    assign list_total  = gap_total;
    assign merge_valid = late_valid;
  end

  // Position of the decision among the stored symbols, from the whole mask of the entry cycle
  always_comb begin
    for (int unsigned x = 0; x < Q; x++) stored_below[x] = in_mask[x] && (P'(x) < in_dec);
  end

  nbl_vnu_count #(
      .WIDTH  (Q),
      .COUNT_W(DEC_W)
  ) u_position (
      .bits (stored_below),
      .count(position)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mid_valid  <= 1'b0;
      late_valid <= 1'b0;
      out_valid  <= 1'b0;
    end else begin
      mid_valid  <= in_valid;
      late_valid <= mid_valid;
      out_valid  <= merge_valid;
    end
  end

  // The lower list waits for the upper one
  always_ff @(posedge clk) begin
    if (list_valid) begin
      low_list  <= compacted;
      low_count <= LIST_COUNT_W'(HALF - list_total);
    end
    high_list <= compacted;
  end

  // Hold the mask, the position and the side until the merge, one cycle longer with the stage,
  // where the next vector enters before the merge
  if (COMPACT_STAGE != 0) begin : gen_staged_hold
    logic [Q-1:0] early_mask;
    logic [DEC_W-1:0] early_position;
    always_ff @(posedge clk) begin
      if (in_valid) begin
        early_mask <= in_mask;
        early_position <= position;
      end
      if (mid_valid) begin
        late_mask <= early_mask;
        late_position <= early_position;
        late_side <= in_side;
        late_floor <= in_floor;
      end
    end
  end else begin : gen_direct_hold
    always_ff @(posedge clk) begin
      if (in_valid) begin
        late_mask <= in_mask;
        late_position <= position;
      end
      late_side  <= in_side;
      late_floor <= in_floor;
    end
  end

  // Append the upper list to the lower one. Places below low_count take the lower list, so nothing
  // reads what the shift leaves there.
  for (genvar b = 0; b <= SHIFTS; b++) begin : gen_shift
    logic [LIST-1:0][LLR_W-1:0] moved;
    if (b == 0) begin : gen_from_list
      assign moved = high_list;
    end else begin : gen_from_shift
      for (genvar j = 0; j < LIST; j++) begin : gen_entry
        if (j >= (1 << (b - 1))) begin : gen_move
          assign moved[j] = low_count[b-1] ? gen_shift[b-1].moved[j-(1<<(b-1))] :
              gen_shift[b-1].moved[j];
        end else begin : gen_keep
          assign moved[j] = gen_shift[b-1].moved[j];
        end
      end
    end
  end

  always_comb begin
    for (int unsigned j = 0; j < LIST; j++) begin
      merged[j] = (LIST_COUNT_W'(j) < low_count) ? low_list[j] : gen_shift[SHIFTS].moved[j];
    end
  end

  // Renormalize the listed entries, where the floor stands for LLR 0 and SAT stays SAT
  always_comb begin
    for (int unsigned j = 0; j < LIST; j++) begin
      renormalized[j] = (merged[j] == SAT) ? SAT : merged[j] - late_floor;
    end
  end

  // Clear the list entries past the field, which has fewer symbols than NM only on a build whose NM
  // exceeds the order of GF(16)
  if (NM > (1 << nbl_pkg::P_GF16)) begin : gen_short_field
    logic [nbl_pkg::FIELD_W-1:0] list_field;
    always_ff @(posedge clk) begin
      if (list_valid) list_field <= field_p;
    end
    always_comb begin
      for (int unsigned j = 0; j < LIST; j++) begin
        unused[j] = nbl_pkg::ORDER_W'(j + 1) >= (nbl_pkg::ORDER_W'(1) << list_field);
      end
    end
  end else begin : gen_full_list
    assign unused = '0;
  end

  always_ff @(posedge clk) begin
    if (merge_valid) begin
      out_vec.mask <= late_mask;
      out_vec.dec  <= late_position;
      for (int unsigned j = 0; j < LIST; j++) out_vec.llr[j] <= unused[j] ? '0 : renormalized[j];
      out_side <= late_side;
    end
  end

`ifndef SYNTHESIS
  int unsigned stored_count;
  logic below_floor;
  logic [Q-1:0] listed;
  always_comb begin
    for (int unsigned x = 0; x < Q; x++) listed[x] = in_mask[x] && (P'(x) != in_dec);
  end
  logic [nbl_pkg::FIELD_W-1:0] mid_field;
  logic [nbl_pkg::FIELD_W-1:0] late_field;
  logic [nbl_pkg::FIELD_W-1:0] out_field;
  logic [Q-1:0] out_field_mask;
  always_ff @(posedge clk) begin
    mid_field  <= field_p;
    late_field <= mid_field;
    if (merge_valid) out_field <= late_field;
  end
  always_comb begin
    for (int unsigned x = 0; x < Q; x++) out_field_mask[x] = nbl_pkg::in_field(x, out_field);
  end

  // Fixed latency
  assert property (@(posedge clk) disable iff (!rst_n) in_valid |-> ##PACK_LAT out_valid)
  else $error("nbl_vec_pack: output not PACK_LAT cycles after the input");

  // The input is held for both halves
  assume property (@(posedge clk) disable iff (!rst_n) in_valid |=> !in_valid)
  else $error("nbl_vec_pack: in_valid in consecutive cycles");
  assume property (@(posedge clk) disable iff (!rst_n) in_valid |=> $stable(
      {in_dec, in_floor, in_side}
  ))
  else $error("nbl_vec_pack: decision or side changed in the cycle after in_valid");
  assume property (@(posedge clk) disable iff (!rst_n) in_valid |-> in_half_listed == listed[HALF-1:0])
  else $error("nbl_vec_pack: lower half of the list not in the entry cycle");
  assume property (@(posedge clk) disable iff (!rst_n) in_valid |=> in_half_listed == $past(
      listed[Q-1:HALF]
  ))
  else $error("nbl_vec_pack: upper half of the list not in the cycle after the entry");

  // Exactly NM stored symbols, or every field symbol
  assign stored_count = $countones(in_mask);
  assert property (@(posedge clk) disable iff (!rst_n)
      in_valid |-> stored_count == NM || stored_count == (1 << field_p))
  else $error("nbl_vec_pack: wrong number of stored symbols");

  // Decision stored at the floor
  assert property (@(posedge clk) disable iff (!rst_n) in_valid |-> in_mask[in_dec])
  else $error("nbl_vec_pack: decision not in the mask");
  assert property (@(posedge clk) disable iff (!rst_n)
      in_valid && 32'(in_dec) < HALF |-> in_half_value[(P-1)'(in_dec)] == in_floor)
  else $error("nbl_vec_pack: decision not at the floor");
  assert property (@(posedge clk) disable iff (!rst_n)
      mid_valid && 32'(in_dec) >= HALF |-> in_half_value[(P-1)'(in_dec)] == in_floor)
  else $error("nbl_vec_pack: decision not at the floor");

  // No listed entry below the floor
  always_comb begin
    below_floor = 1'b0;
    for (int unsigned j = 0; j < LIST; j++) below_floor = below_floor || (merged[j] < late_floor);
  end

  assert property (@(posedge clk) disable iff (!rst_n) merge_valid |-> !below_floor)
  else $error("nbl_vec_pack: listed entry below the floor");

  // Each half lists no more than the list holds
  assert property (@(posedge clk) disable iff (!rst_n)
      (in_valid || mid_valid) |-> 32'(HALF) - 32'(gap_total) <= LIST)
  else $error("nbl_vec_pack: half lists more symbols than the list holds");

  // Stored-vector invariants
  assert property (@(posedge clk) disable iff (!rst_n) out_valid |-> ($countones(
      out_vec.mask
  ) == NM) || (((nbl_pkg::ORDER_W'(1) << out_field) <= nbl_pkg::ORDER_W'(NM)) &&
               out_vec.mask == out_field_mask))
  else $error("nbl_vec_pack: mask does not hold NM entries");
  assert property (@(posedge clk) disable iff (!rst_n)
      out_valid |-> (out_vec.mask & ~out_field_mask) == '0)
  else $error("nbl_vec_pack: mask bit above the field");
  assert property (@(posedge clk) disable iff (!rst_n) out_valid |-> 32'(out_vec.dec) < $countones(
      out_vec.mask
  ))
  else $error("nbl_vec_pack: decision position outside the mask");

  // Count vectors stored whole because the field has fewer symbols than NM
  int unsigned stored_below_nm_hits = 0;
  stored_below_nm :
  cover property (@(posedge clk) disable iff (!rst_n) out_valid && (32'd1 << out_field) < NM)
    stored_below_nm_hits++;
`endif

endmodule

// Radix select of the NM entries

module nbl_rsel #(
    parameter nbl_pkg::cfg_t CFG = nbl_pkg::CFG_DEFAULT,
    parameter int unsigned SIDE_W = 1,
    localparam int unsigned TIE_STAGE = (CFG.GF_PMAX > 6) ? 1 : 0,
    localparam int unsigned LIMIT_STAGE = (CFG.GF_PMAX > 6) ? 1 : 0,
    localparam int unsigned RSEL_LAT = 3 + TIE_STAGE + LIMIT_STAGE
) (
    clk,
    rst_n,
    in_valid,
    field_p,
    field_set,
    in_rotate,
    in_value,
    in_floor,
    in_side,
    out_valid,
    out_mask,
    out_dec,
    out_side,
    out_half_listed,
    out_half_value
);

  localparam int unsigned P = CFG.GF_PMAX;
  localparam int unsigned Q = 1 << P;
  localparam int unsigned NM = CFG.NM;
  localparam int unsigned LANES = CFG.LANES;
  /* verilator lint_off UNUSEDPARAM */
  `include "nbl_types.svh"
  /* verilator lint_on UNUSEDPARAM */

  localparam int unsigned LLR_W = nbl_pkg::LLR_W;
  localparam int unsigned DIGIT_W = LLR_W / 2;
  localparam int unsigned DIGITS = 1 << DIGIT_W;
  localparam int unsigned COUNT_W = $clog2(Q + 1);
  localparam int unsigned K_W = $clog2(NM + 1);
  localparam int unsigned GROUP = 8;
  localparam int unsigned GROUPS = Q / GROUP;
  localparam int unsigned LOCAL_W = $clog2(GROUP) + 1;
  localparam int unsigned SIGNED_W = COUNT_W + 1;
  localparam int unsigned HALF = Q / 2;
  localparam int unsigned ORDER_W = nbl_pkg::ORDER_W;

  input logic clk;
  input logic rst_n;
  input logic in_valid;
  input logic [nbl_pkg::FIELD_W-1:0] field_p;
  input logic [Q-1:0] field_set;
  input logic [P-1:0] in_rotate;
  input full_t in_value;
  input logic [LLR_W-1:0] in_floor;
  input logic [SIDE_W-1:0] in_side;
  output logic out_valid;
  output logic [Q-1:0] out_mask;
  output logic [P-1:0] out_dec;
  output logic [SIDE_W-1:0] out_side;
  output logic [HALF-1:0] out_half_listed;
  output logic [HALF-1:0][LLR_W-1:0] out_half_value;

  // Stage registers
  full_t held_value;
  logic s1_valid;
  logic [nbl_pkg::FIELD_W-1:0] s1_field;
  logic [P-1:0] s1_rotate;
  logic [P-1:0] s1_dec;
  logic [DIGIT_W-1:0] s1_digit;
  logic [K_W-1:0] s1_need;
  logic [SIDE_W-1:0] s1_side;
  logic s2_valid;
  logic [nbl_pkg::FIELD_W-1:0] s2_field;
  logic [P-1:0] s2_rotate;
  logic [P-1:0] s2_dec;
  logic [LLR_W-1:0] s2_threshold;
  logic [K_W-1:0] s2_take;
  logic [SIDE_W-1:0] s2_side;

  // Digit counts, shared by the high digit in stage 1 and the low digit in stage 2
  logic [Q-1:0] in_field;
  logic [Q-1:0] s1_in_field;
  logic [Q/4-1:0] second_digit;
  logic [Q/16-1:0][DIGIT_W-1:0] high_digit;
  logic [Q-1:0][DIGIT_W-1:0] digit;
  logic [Q-1:0] counted;
  logic [DIGITS-1:1][COUNT_W-1:0] count;
  logic [Q-1:0] counted_below;
  logic [DIGITS-1:1] pass;
  logic [DIGITS-1:1][K_W-1:0] left;
  logic [DIGIT_W-1:0] chosen_digit;
  logic [K_W-1:0] remaining;
  logic [K_W-1:0] keep;

  // Decision
  logic [Q-1:0] at_floor;
  logic floor_found;
  logic [P-1:0] floor_index;

  // Stage 3 signals
  logic [Q-1:0] s2_in_field;
  logic [Q-1:0] tied;
  logic [Q-1:0] below;
  logic [Q-1:0] upper;
  logic [Q-1:0] tied_upper;
  logic [Q-1:0] tied_lower;

  // Ties as the take reads them, one cycle later where the build has a tie stage
  logic t_valid;
  logic [nbl_pkg::FIELD_W-1:0] t_field;
  logic [P-1:0] t_dec;
  logic [K_W-1:0] t_take;
  logic [SIDE_W-1:0] t_side;
  full_t t_value;
  logic [Q-1:0] t_in_field;
  logic [Q-1:0] t_below;
  logic [Q-1:0] t_tied_upper;
  logic [Q-1:0] t_tied_lower;
  logic t_tied_first;
  logic [GROUPS-1:0][LOCAL_W-1:0] t_upper_count;
  logic [GROUPS-1:0][LOCAL_W-1:0] t_lower_count;
  logic [GROUPS-1:0][GROUP-1:0][LOCAL_W-1:0] upper_before;
  logic [GROUPS-1:0][GROUP-1:0][LOCAL_W-1:0] lower_before;
  // A build with the tie stage counts the groups ahead of it and leaves these totals unread
  /* verilator lint_off UNUSEDSIGNAL */
  logic [GROUPS-1:0][LOCAL_W-1:0] upper_count;
  logic [GROUPS-1:0][LOCAL_W-1:0] lower_count;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [GROUPS-1:0][COUNT_W-1:0] upper_groups;
  logic [GROUPS-1:0][COUNT_W-1:0] lower_groups;
  logic [COUNT_W-1:0] upper_total;
  logic [COUNT_W-1:0] lower_total;
  logic [GROUPS-1:0][SIGNED_W-1:0] upper_limit;
  logic [GROUPS-1:0][SIGNED_W-1:0] lower_limit;

  // Limits as the take reads them, one cycle later where the build has a limit stage
  logic take_valid;
  logic [GROUPS-1:0][SIGNED_W-1:0] take_upper_limit;
  logic [GROUPS-1:0][SIGNED_W-1:0] take_lower_limit;
  logic [SIGNED_W-1:0] rest;
  logic [Q-1:0] upper_take;
  logic [Q-1:0] lower_take;
  logic [Q-1:0] chosen;
  logic [Q-1:0] mask;
  logic [Q-1:0] listed;
  logic [HALF-1:0] upper_listed;
  logic [HALF-1:0][LLR_W-1:0] upper_value;

  // Mark the symbols of the field
  function automatic logic [Q-1:0] field_mask(logic [nbl_pkg::FIELD_W-1:0] p);
    logic [Q-1:0] result;
    for (int unsigned symbol = 0; symbol < Q; symbol++)
    result[symbol] = nbl_pkg::in_field(symbol, p);
    return result;
  endfunction

  // Take the symbols of field_p from the lane, which registers them at fields above GF(64), so that
  // no decode stands ahead of the counters. Such a build registers them for the second digit cycle
  // as well; a smaller field decodes s1_field there, which is cheaper than Q flops.
  assign in_field = field_set;
  if (P > 6) begin : gen_field_held
    always_ff @(posedge clk) s1_in_field <= in_field;
  end else begin : gen_field_decoded
    assign s1_in_field = field_mask(s1_field);
  end

  // Tell the counters their digit cycle and the high digit found. At fields above GF(64) both fan
  // out to 256 symbols ahead of the counters, so each group of four symbols takes the digit cycle
  // from a copy of s1_valid of its own, without the slower reset flop, and each group of sixteen
  // the high digit from a copy of s1_digit, fewer copies because chosen_digit drives them at the
  // end of its own count. The copies are kept apart in synthesis and load in every cycle, so they
  // equal s1_valid and s1_digit from the first cycle after reset.
  if (P > 6) begin : gen_cycle_copies
    for (genvar c = 0; c < Q / 4; c++) begin : gen_cycle_copy
      (* keep *)
      always_ff @(posedge clk) second_digit[c] <= in_valid;
    end
    for (genvar c = 0; c < Q / 16; c++) begin : gen_digit_copy
      (* keep *)
      always_ff @(posedge clk) high_digit[c] <= chosen_digit;
    end
  end else begin : gen_cycle_shared
    assign second_digit = {(Q / 4) {s1_valid}};
    assign high_digit   = {(Q / 16) {s1_digit}};
  end

  // Stages 1 and 2: one digit of the threshold each, from the same counters, so a vector holds
  // them for two cycles and the next vector comes no earlier than the cycle after. Stage 1 counts
  // the field symbols whose high digit is below d. Stage 2 counts the symbols below the high digit
  // found, plus those at it whose low digit is below d, so that both stages compare with NM.
  always_comb begin
    for (int unsigned x = 0; x < Q; x++) begin
      if (second_digit[x/4]) begin
        digit[x] = held_value[x][DIGIT_W-1:0];
        counted[x] = s1_in_field[x] && (held_value[x][LLR_W-1:DIGIT_W] == high_digit[x/16]);
        counted_below[x] = s1_in_field[x] && (held_value[x][LLR_W-1:DIGIT_W] < high_digit[x/16]);
      end else begin
        digit[x] = in_value[x][LLR_W-1:DIGIT_W];
        counted[x] = in_field[x];
        counted_below[x] = 1'b0;
      end
    end
  end

  // Count the symbols below each digit
  for (genvar d = 1; d < DIGITS; d++) begin : gen_digit
    logic [Q-1:0] under;
    always_comb begin
      for (int unsigned x = 0; x < Q; x++) begin
        under[x] = counted_below[x] || (counted[x] && (digit[x] < DIGIT_W'(d)));
      end
    end
    nbl_vnu_count #(
        .WIDTH  (Q),
        .COUNT_W(COUNT_W)
    ) u_count (
        .bits (under),
        .count(count[d])
    );
  end

  // Keep NM entries, or the whole field where it has fewer symbols. Only a build whose NM exceeds
  // the order of GF(16) has such a field.
  if (NM > (1 << nbl_pkg::P_GF16)) begin : gen_keep_field
    logic [nbl_pkg::FIELD_W-1:0] count_field;
    assign count_field = s1_valid ? s1_field : field_p;
    assign keep = ((ORDER_W'(1) << count_field) < ORDER_W'(NM)) ? K_W'(ORDER_W'(1) << count_field) :
        K_W'(NM);
  end else begin : gen_keep_nm
    assign keep = K_W'(NM);
  end

  // Pick the highest digit that still leaves fewer than NM below. The counts grow with the digit,
  // so the passing digits run from 1 up and the last of them is picked with a one-hot select. With
  // none passing, stage 1 leaves all NM entries and stage 2 the entries that stage 1 left.
  always_comb begin
    for (int unsigned d = 1; d < DIGITS; d++) begin
      pass[d] = count[d] < COUNT_W'(keep);
      left[d] = keep - K_W'(count[d]);
    end
    chosen_digit = '0;
    remaining = pass[1] ? '0 : (s1_valid ? s1_need : keep);
    for (int unsigned d = 1; d < DIGITS; d++) begin
      if (pass[d] && (d == DIGITS - 1 || !pass[d+1])) begin
        chosen_digit = chosen_digit | DIGIT_W'(d);
        remaining = remaining | left[d];
      end
    end
  end

  // Find the decision among the entries at the floor, the value that stands for LLR 0
  always_comb begin
    for (int unsigned x = 0; x < Q; x++) at_floor[x] = in_field[x] && (in_value[x] == in_floor);
  end

  nbl_vnu_first #(
      .CFG(CFG)
  ) u_decision (
      .candidates(at_floor),
      .rotate    (in_rotate),
      .found     (floor_found),
      .index     (floor_index)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s1_valid  <= 1'b0;
      s2_valid  <= 1'b0;
      out_valid <= 1'b0;
    end else begin
      s1_valid  <= in_valid;
      s2_valid  <= s1_valid;
      out_valid <= take_valid;
    end
  end

  // Hold the values for stages 2 and 3, because the input is valid in the entry cycle only
  always_ff @(posedge clk) begin
    if (in_valid) held_value <= in_value;
  end

  always_ff @(posedge clk) begin
    s1_field  <= field_p;
    s1_rotate <= in_rotate;
    s1_dec    <= floor_index;
    s1_digit  <= chosen_digit;
    s1_need   <= remaining;
    s1_side   <= in_side;
    s2_field <= s1_field;
    s2_rotate <= s1_rotate;
    s2_dec <= s1_dec;
    s2_threshold <= {s1_digit, chosen_digit};
    s2_take <= remaining;
    s2_side <= s1_side;
  end

  // Stage 3: ties in rotated priority order

  assign s2_in_field = field_mask(s2_field);

  // Split the tied symbols at the rotation point
  always_comb begin
    for (int unsigned x = 0; x < Q; x++) begin
      tied[x]  = s2_in_field[x] && (held_value[x] == s2_threshold);
      below[x] = s2_in_field[x] && (held_value[x] < s2_threshold);
      upper[x] = (P'(x) > s2_rotate);
    end
    tied_upper = tied & upper;
    tied_lower = tied & ~upper;
    tied_lower[0] = 1'b0;
  end

  // Register the tied symbols and their count per group at fields above GF(64), where the whole
  // take no longer fits one cycle. The values wait with them, because the next vector reloads
  // the held values in the same cycle.
  if (TIE_STAGE != 0) begin : gen_tie_stage
    logic [GROUPS-1:0][LOCAL_W-1:0] upper_group_count;
    logic [GROUPS-1:0][LOCAL_W-1:0] lower_group_count;

    for (genvar g = 0; g < GROUPS; g++) begin : gen_group_count
      nbl_vnu_count #(
          .WIDTH  (GROUP),
          .COUNT_W(LOCAL_W)
      ) u_upper (
          .bits (tied_upper[g*GROUP+:GROUP]),
          .count(upper_group_count[g])
      );
      nbl_vnu_count #(
          .WIDTH  (GROUP),
          .COUNT_W(LOCAL_W)
      ) u_lower (
          .bits (tied_lower[g*GROUP+:GROUP]),
          .count(lower_group_count[g])
      );
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) t_valid <= 1'b0;
      else t_valid <= s2_valid;
    end

    always_ff @(posedge clk) begin
      if (s2_valid) begin
        t_field <= s2_field;
        t_dec <= s2_dec;
        t_take <= s2_take;
        t_side <= s2_side;
        t_value <= held_value;
        t_below <= below;
        t_tied_upper <= tied_upper;
        t_tied_lower <= tied_lower;
        t_tied_first <= tied[0];
        t_upper_count <= upper_group_count;
        t_lower_count <= lower_group_count;
      end
    end
  end else begin : gen_tie_direct
    assign t_valid = s2_valid;
    assign t_field = s2_field;
    assign t_dec = s2_dec;
    assign t_take = s2_take;
    assign t_side = s2_side;
    assign t_value = held_value;
    assign t_below = below;
    assign t_tied_upper = tied_upper;
    assign t_tied_lower = tied_lower;
    assign t_tied_first = tied[0];
    assign t_upper_count = upper_count;
    assign t_lower_count = lower_count;
  end

  assign t_in_field = field_mask(t_field);

  // Count the tied symbols before each symbol, first within each group
  for (genvar g = 0; g < GROUPS; g++) begin : gen_group
    nbl_vnu_prefix #(
        .COUNT  (GROUP),
        .VALUE_W(1),
        .SUM_W  (LOCAL_W)
    ) u_upper (
        .values(t_tied_upper[g*GROUP+:GROUP]),
        .below (upper_before[g]),
        .total (upper_count[g])
    );
    nbl_vnu_prefix #(
        .COUNT  (GROUP),
        .VALUE_W(1),
        .SUM_W  (LOCAL_W)
    ) u_lower (
        .values(t_tied_lower[g*GROUP+:GROUP]),
        .below (lower_before[g]),
        .total (lower_count[g])
    );
  end

  nbl_vnu_prefix #(
      .COUNT  (GROUPS),
      .VALUE_W(LOCAL_W),
      .SUM_W  (COUNT_W)
  ) u_upper_groups (
      .values(t_upper_count),
      .below (upper_groups),
      .total (upper_total)
  );

  nbl_vnu_prefix #(
      .COUNT  (GROUPS),
      .VALUE_W(LOCAL_W),
      .SUM_W  (COUNT_W)
  ) u_lower_groups (
      .values(t_lower_count),
      .below (lower_groups),
      .total (lower_total)
  );

  // Take index 0 first, then the upper side, then the lower side, up to the ties left
  always_comb begin
    rest = SIGNED_W'(t_take) - SIGNED_W'(t_tied_first);
    for (int unsigned g = 0; g < GROUPS; g++) begin
      upper_limit[g] = rest - SIGNED_W'(upper_groups[g]);
      lower_limit[g] = rest - SIGNED_W'(upper_total) - SIGNED_W'(lower_groups[g]);
    end
  end

  // Register the limits of each group at fields above GF(64), where the group prefix and the take
  // no longer fit one cycle together. The take then reads the tie registers a cycle later, which
  // still hold, because vectors come no closer than two cycles apart.
  if (LIMIT_STAGE != 0) begin : gen_limit_stage
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) take_valid <= 1'b0;
      else take_valid <= t_valid;
    end

    always_ff @(posedge clk) begin
      if (t_valid) begin
        take_upper_limit <= upper_limit;
        take_lower_limit <= lower_limit;
      end
    end
  end else begin : gen_limit_direct
    assign take_valid = t_valid;
    assign take_upper_limit = upper_limit;
    assign take_lower_limit = lower_limit;
  end

  // Take the ties within each limit
  always_comb begin
    for (int unsigned x = 0; x < Q; x++) begin
      upper_take[x] = $signed(SIGNED_W'(upper_before[x/GROUP][x%GROUP])) <
          $signed(take_upper_limit[x/GROUP]);
      lower_take[x] = $signed(SIGNED_W'(lower_before[x/GROUP][x%GROUP])) <
          $signed(take_lower_limit[x/GROUP]);
      chosen[x] = (t_tied_upper[x] && upper_take[x]) || (t_tied_lower[x] && lower_take[x]);
    end
    chosen[0] = t_tied_first;
  end

  // Keep every field symbol when nothing is truncated
  always_comb begin
    if ((ORDER_W'(1) << t_field) <= ORDER_W'(NM)) mask = t_in_field;
    else mask = t_below | chosen;
  end

  // List the stored symbols but the decision
  always_comb begin
    for (int unsigned x = 0; x < Q; x++) listed[x] = mask[x] && (P'(x) != t_dec);
  end

  // Hand the vector on half by half: the lower half in the output cycle, the upper half in the next
  always_ff @(posedge clk) begin
    if (take_valid) begin
      out_dec <= t_dec;
      out_side <= t_side;
      out_half_listed <= listed[HALF-1:0];
      out_half_value <= t_value[HALF-1:0];
      upper_listed <= listed[Q-1:HALF];
      upper_value <= t_value[Q-1:HALF];
    end else if (out_valid) begin
      out_half_listed <= upper_listed;
      out_half_value  <= upper_value;
    end
  end

  // The whole mask in the output cycle
  always_comb begin
    out_mask = {upper_listed, out_half_listed};
    out_mask[P'(out_dec)] = 1'b1;
  end

`ifndef SYNTHESIS
  logic [nbl_pkg::FIELD_W-1:0] out_field;
  always_ff @(posedge clk) begin
    if (take_valid) out_field <= t_field;
  end

  // Fixed latency
  assert property (@(posedge clk) disable iff (!rst_n) in_valid |-> ##RSEL_LAT out_valid)
  else $error("nbl_rsel: output not RSEL_LAT cycles after the input");

  // The digit counters serve one vector for two cycles
  assume property (@(posedge clk) disable iff (!rst_n) in_valid |=> !in_valid)
  else $error("nbl_rsel: in_valid in consecutive cycles");

  // Never more ties to take than tied symbols
  assert property (@(posedge clk) disable iff (!rst_n)
      t_valid |-> 32'(t_take) <= 32'(upper_total) + 32'(lower_total) + 32'(t_tied_first))
  else $error("nbl_rsel: more ties to take than tied symbols");

  // Stored-vector invariants
  assert property (@(posedge clk) disable iff (!rst_n) out_valid |-> ($countones(
      out_mask
  ) == NM) || ((ORDER_W'(1) << out_field) <= ORDER_W'(NM)))
  else $error("nbl_rsel: mask does not hold NM entries");
  assert property (@(posedge clk) disable iff (!rst_n)
      out_valid && ((ORDER_W'(1) << out_field) <= ORDER_W'(NM)) |-> out_mask == field_mask(
      out_field
  ))
  else $error("nbl_rsel: untruncated mask is not the whole field");
  assert property (@(posedge clk) disable iff (!rst_n) out_valid |-> (out_mask & ~field_mask(
      out_field
  )) == '0)
  else $error("nbl_rsel: mask bit above the field");
  // The copies of the digit cycle agree with s1_valid
  assert property (@(posedge clk) disable iff (!rst_n) second_digit == {(Q / 4) {s1_valid}})
  else $error("nbl_rsel: copy of the digit cycle differs from s1_valid");
  assert property (@(posedge clk) disable iff (!rst_n) high_digit == {(Q / 16) {s1_digit}})
  else $error("nbl_rsel: copy of the high digit differs from s1_digit");
  assert property (@(posedge clk) disable iff (!rst_n) out_valid |-> out_mask[P'(out_dec)])
  else $error("nbl_rsel: decision not in the mask");
  assert property (@(posedge clk) disable iff (!rst_n) in_valid |-> floor_found)
  else $error("nbl_rsel: input vector has no entry at the floor");
`endif

endmodule

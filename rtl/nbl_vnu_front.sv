// Variable-node front end: u_raw, its minimum and its decision

module nbl_vnu_front #(
    parameter nbl_pkg::cfg_t CFG = nbl_pkg::CFG_DEFAULT,
    parameter int unsigned SIDE_W = 1,
    localparam int unsigned SPLIT_STAGES = (CFG.GF_PMAX > 6) ? 2 : 0,
    localparam int unsigned FRONT_LAT = 4 + SPLIT_STAGES
) (
    clk,
    rst_n,
    field_p,
    in_valid,
    in_app,
    in_exponent,
    in_first,
    in_side,
    init_valid,
    init_value,
    init_side,
    recover_valid,
    recover_c2v,
    next_y,
    out_valid,
    out_raw,
    out_minimum,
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
  localparam int unsigned RAW_W = LLR_W + 1;
  localparam int unsigned KEY_W = RAW_W + 1;
  localparam int unsigned HALF = Q / 2;
  localparam int unsigned NODE_W = KEY_W + P;
  localparam int unsigned MIN_GROUP = 4;
  localparam int unsigned EARLY_LEVELS = 2;
  localparam int unsigned EARLY_WINNERS = HALF / (MIN_GROUP ** EARLY_LEVELS);
  localparam int unsigned LEAVES = (SPLIT_STAGES != 0) ? EARLY_WINNERS + 1 : HALF + 1;
  localparam int unsigned GROUP = 8;
  localparam int unsigned GROUPS = Q / GROUP;
  localparam int unsigned HALF_GROUPS = GROUPS / 2;
  localparam int unsigned GROUP_COUNT_W = $clog2(GROUP + 1);
  localparam int unsigned RANK_BITS = $clog2(NM + 1);
  localparam logic [LLR_W-1:0] SAT = LLR_W'(nbl_pkg::SAT);
  localparam logic [RAW_W-1:0] OFFSET = RAW_W'(1 << LLR_W);

  input logic clk;
  input logic rst_n;
  input logic [nbl_pkg::FIELD_W-1:0] field_p;
  input logic in_valid;
  input vec_t in_app;
  input logic [P-1:0] in_exponent;
  input logic in_first;
  input logic [SIDE_W-1:0] in_side;
  input logic init_valid;
  input full_t init_value;
  input logic [SIDE_W-1:0] init_side;
  output logic recover_valid;
  input full_t recover_c2v;
  output logic [P-1:0] next_y;
  output logic out_valid;
  output logic [Q-1:0][RAW_W-1:0] out_raw;
  output logic [RAW_W-1:0] out_minimum;
  output logic [P-1:0] out_app_dec;
  output logic [P-1:0] out_exponent;
  output logic [SIDE_W-1:0] out_side;

  logic [Q-1:0] in_field;

  // Vector as read in the entry cycle
  logic [NM-1:0][LLR_W-1:0] list;
  logic [NM-2:0][LLR_W-1:0] inverted;
  logic [LLR_W-1:0] fill_inverted;
  logic [GROUPS-1:0][GROUP_COUNT_W-1:0] group_count;
  logic [GROUPS-1:0][RANK_BITS-1:0] base;
  /* verilator lint_off UNUSEDSIGNAL */
  logic [RANK_BITS-1:0] base_total;
  /* verilator lint_on UNUSEDSIGNAL */

  // Held for both halves
  logic [HALF-1:0] half_mask;
  logic [HALF-1:0] upper_mask;
  logic [NM-1:0][LLR_W-1:0] hold_list;
  logic [LLR_W-1:0] hold_fill;
  logic [HALF_GROUPS-1:0][RANK_BITS-1:0] half_base;
  logic [HALF_GROUPS-1:0][RANK_BITS-1:0] upper_base;
  logic [DEC_W-1:0] hold_dec;
  logic hold_first;
  logic [P-1:0] hold_exponent;
  logic [SIDE_W-1:0] hold_side;

  // Half datapath
  logic valid1;
  logic valid2;
  logic valid3;
  logic last_valid;
  logic upper;
  logic [HALF-1:0][LLR_W-1:0] half_c2v;
  logic [HALF-1:0][LLR_W-1:0] app_value;
  logic [HALF-1:0] unstored;
  logic [HALF-1:0] is_decision;
  logic [HALF-1:0][RAW_W-1:0] raw;
  logic [HALF-1:0][KEY_W-1:0] key;
  logic [P-1:0] half_decision;
  logic [HALF-1:0][KEY_W-1:0] key_half;
  logic [HALF-1:0][LLR_W-1:0] c2v_high;
  logic [P-1:0] low_decision;

  // Minimum with its decision
  logic [LEAVES-1:0][NODE_W-1:0] leaf;
  logic [KEY_W-1:0] best_key;
  logic [P-1:0] best_y;
  logic [KEY_W-1:0] low_key;
  logic [P-1:0] low_y;

  // Collected vector
  logic [HALF-1:0][RAW_W-1:0] raw_low_late;
  logic [HALF-1:0][RAW_W-1:0] raw_high_late;
  logic [RAW_W-1:0] minimum;
  logic [P-1:0] stage_app_dec;
  logic [P-1:0] stage_exponent;
  logic [SIDE_W-1:0] stage_side;
  logic valid4;
  logic valid5;

  always_comb begin
    for (int unsigned x = 0; x < Q; x++) in_field[x] = nbl_pkg::in_field(x, field_p);
  end

  // Insert the decision into the list
  always_comb begin
    for (int unsigned i = 0; i < NM; i++) begin
      if (DEC_W'(i) == in_app.dec) list[i] = '0;
      else if (DEC_W'(i) > in_app.dec) list[i] = in_app.llr[(i>0)?i-1 : 0];
      else list[i] = in_app.llr[(i<NM-1)?i : NM-2];
    end
  end

  // Take the largest listed value as the fill
  always_comb begin
    for (int unsigned i = 0; i < NM - 1; i++) inverted[i] = ~in_app.llr[i];
  end

  nbl_vnu_min #(
      .COUNT(NM - 1),
      .WIDTH(LLR_W)
  ) u_fill (
      .values (inverted),
      .enable ('1),
      .minimum(fill_inverted)
  );

  // Count the stored symbols ahead of every group of eight
  for (genvar g = 0; g < GROUPS; g++) begin : gen_group
    nbl_vnu_count #(
        .WIDTH  (GROUP),
        .COUNT_W(GROUP_COUNT_W)
    ) u_count (
        .bits (in_app.mask[g*GROUP+:GROUP]),
        .count(group_count[g])
    );
  end

  nbl_vnu_prefix #(
      .COUNT  (GROUPS),
      .VALUE_W(GROUP_COUNT_W),
      .SUM_W  (RANK_BITS)
  ) u_base (
      .values(group_count),
      .below (base),
      .total (base_total)
  );

  // Hold the vector for both halves. The mask and bases of the half being read stand in one
  // register, which takes the upper half in the second cycle.
  always_ff @(posedge clk) begin
    if (in_valid) begin
      half_mask  <= in_app.mask[HALF-1:0];
      upper_mask <= in_app.mask[Q-1:HALF];
      half_base  <= base[HALF_GROUPS-1:0];
      upper_base <= base[GROUPS-1:HALF_GROUPS];
    end else if (valid1) begin
      half_mask <= upper_mask;
      half_base <= upper_base;
    end
  end

  always_ff @(posedge clk) begin
    if (in_valid) begin
      hold_list <= list;
      hold_fill <= ~fill_inverted;
      hold_dec <= in_app.dec;
      hold_first <= in_first;
      hold_exponent <= in_exponent;
      hold_side <= in_side;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid1 <= 1'b0;
      valid2 <= 1'b0;
      valid3 <= 1'b0;
      out_valid <= 1'b0;
    end else begin
      valid1 <= in_valid;
      valid2 <= valid1;
      valid3 <= valid2;
      out_valid <= last_valid || init_valid;
    end
  end

  // The shared recovery delivers the whole old message in the cycle after the entry
  assign recover_valid = valid1;

  // Lower half in the cycle after the entry, upper half in the next
  assign upper = valid2;

  assign half_c2v = upper ? c2v_high : recover_c2v[HALF-1:0];

  nbl_vec_unpack #(
      .CFG  (CFG),
      .WIDTH(HALF)
  ) u_unpack (
      .in_mask     (half_mask),
      .in_base     (half_base),
      .in_list     (hold_list),
      .in_fill     (hold_fill),
      .in_dec      (hold_dec),
      .out_value   (app_value),
      .out_unstored(unstored),
      .out_decision(is_decision)
  );

  // Subtract the old message unless the entry is unstored or saturated
  always_comb begin
    for (int unsigned i = 0; i < HALF; i++) begin
      if (unstored[i] || app_value[i] == SAT || hold_first) begin
        raw[i] = OFFSET + RAW_W'(app_value[i]);
      end else begin
        raw[i] = OFFSET + RAW_W'(app_value[i]) - RAW_W'(half_c2v[i]);
      end
    end
  end

  // Locate the decision of the APP vector
  always_comb begin
    half_decision = '0;
    for (int unsigned i = 0; i < HALF; i++) begin
      if (is_decision[i]) half_decision = half_decision | (upper ? P'(HALF + i) : P'(i));
    end
  end

  // Key the minimum by u_raw, then index 0, then the indices above the rotation point, then the
  // rest. Symbols outside the field take the largest key, which only ties with a field symbol of a
  // lower index.
  always_comb begin
    for (int unsigned i = 0; i < HALF; i++) begin
      logic [P-1:0] symbol;
      symbol = upper ? P'(HALF + i) : P'(i);
      if (in_field[symbol]) key[i] = {raw[i], (symbol != '0) && (symbol <= hold_exponent)};
      else key[i] = '1;
    end
  end

  // Pass each half to the minimum in the next cycle, and hold the upper half of the old message
  always_ff @(posedge clk) begin
    key_half <= key;
    c2v_high <= recover_c2v[Q-1:HALF];
    low_decision <= half_decision;
  end

  // Leaf 0 is the lower half's winner while the upper half is keyed, so a tie goes to the lower
  // index, and a copy of leaf 1 while the lower half is keyed
  if (SPLIT_STAGES == 0) begin : gen_whole_leaf
    assign valid4 = 1'b0;
    assign valid5 = 1'b0;
    assign last_valid = valid3;

    always_comb begin
      for (int unsigned i = 0; i < HALF; i++) begin
        leaf[i+1] = {key_half[i], valid3 ? P'(HALF + i) : P'(i)};
      end
      leaf[0] = valid3 ? {low_key, low_y} : leaf[1];
    end
  end else begin : gen_split_leaf
    logic [HALF-1:0][NODE_W-1:0] node;
    logic [EARLY_WINNERS-1:0][NODE_W-1:0] early;
    logic [EARLY_WINNERS-1:0][NODE_W-1:0] early_held;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        valid4 <= 1'b0;
        valid5 <= 1'b0;
      end else begin
        valid4 <= valid3;
        valid5 <= valid4;
      end
    end

    assign last_valid = valid5;

    // Take the first levels of the minimum a cycle ahead, at fields above GF(64), where the whole
    // tree and the recovery of the new message no longer fit one cycle
    always_comb begin
      for (int unsigned i = 0; i < HALF; i++) begin
        node[i] = {key_half[i], valid3 ? P'(HALF + i) : P'(i)};
      end
    end

    nbl_vnu_winners #(
        .COUNT (HALF),
        .NODE_W(NODE_W),
        .KEY_W (KEY_W),
        .LEVELS(EARLY_LEVELS)
    ) u_early (
        .nodes  (node),
        .winners(early)
    );

    always_ff @(posedge clk) begin
      early_held <= early;
    end

    always_comb begin
      for (int unsigned i = 0; i < EARLY_WINNERS; i++) leaf[i+1] = early_held[i];
      leaf[0] = valid4 ? {low_key, low_y} : leaf[1];
    end
  end

  // Reduce groups of four by comparing every pair, keeping the first of equal keys
  function automatic int unsigned left_after(int unsigned levels);
    int unsigned left = LEAVES;
    for (int unsigned l = 0; l < levels; l++) left = (left + MIN_GROUP - 1) / MIN_GROUP;
    return left;
  endfunction

  for (genvar l = 1; left_after(l - 1) > 1; l++) begin : gen_level
    localparam int unsigned INPUTS = left_after(l - 1);
    localparam int unsigned OUTPUTS = left_after(l);
    logic [ INPUTS-1:0][NODE_W-1:0] source;
    logic [OUTPUTS-1:0][NODE_W-1:0] result;

    if (l == 1) begin : gen_from_leaf
      assign source = leaf;
    end else begin : gen_from_level
      assign source = gen_level[l-1].result;
    end

    for (genvar g = 0; g < OUTPUTS; g++) begin : gen_group
      localparam int unsigned MEMBERS = (INPUTS - g * MIN_GROUP < MIN_GROUP) ? INPUTS - g * MIN_GROUP : MIN_GROUP;
      logic [MEMBERS-1:0] wins;

      always_comb begin
        for (int unsigned i = 0; i < MEMBERS; i++) begin
          wins[i] = 1'b1;
          for (int unsigned j = 0; j < MEMBERS; j++) begin
            if (j < i && !(source[g*MIN_GROUP+i][NODE_W-1-:KEY_W] <
                           source[g*MIN_GROUP+j][NODE_W-1-:KEY_W]))
              wins[i] = 1'b0;
            if (j > i && !(source[g*MIN_GROUP+i][NODE_W-1-:KEY_W] <=
                           source[g*MIN_GROUP+j][NODE_W-1-:KEY_W]))
              wins[i] = 1'b0;
          end
        end
        result[g] = '0;
        for (int unsigned i = 0; i < MEMBERS; i++) begin
          if (wins[i]) result[g] = result[g] | source[g*MIN_GROUP+i];
        end
      end

      if (OUTPUTS == 1) begin : gen_root
        assign {best_key, best_y} = result[0];
      end
    end
  end

  // Keep the lower half's winner for the upper half's cycle, which gives the minimum and the decision
  if (SPLIT_STAGES == 0) begin : gen_whole_minimum
    always_ff @(posedge clk) begin
      low_key <= best_key;
      low_y   <= best_y;
      if (init_valid) minimum <= '0;
      else minimum <= best_key[KEY_W-1:1];
    end

    // The decision goes to the recovery of the new message, which registers it
    assign next_y = init_valid ? '0 : best_y;

    // Collect the vector, where a channel vector enters with a minimum of 0
    always_ff @(posedge clk) begin
      if (init_valid) begin
        for (int unsigned x = 0; x < HALF; x++) begin
          raw_low_late[x]  <= RAW_W'(init_value[x]);
          raw_high_late[x] <= RAW_W'(init_value[HALF+x]);
        end
        stage_app_dec <= '0;
        stage_exponent <= '0;
        stage_side <= init_side;
      end else begin
        if (valid2) begin
          for (int unsigned i = 0; i < HALF; i++) raw_low_late[i] <= key_half[i][KEY_W-1:1];
          stage_app_dec <= low_decision | half_decision;
          stage_exponent <= hold_exponent;
          stage_side <= hold_side;
        end
        if (valid3) begin
          for (int unsigned i = 0; i < HALF; i++) raw_high_late[i] <= key_half[i][KEY_W-1:1];
        end
      end
    end

    assign out_raw = {raw_high_late, raw_low_late};
    assign out_app_dec = stage_app_dec;
    assign out_exponent = stage_exponent;
    assign out_side = stage_side;
  end else begin : gen_split_minimum
    logic [P-1:0] decision;
    logic [HALF-1:0][RAW_W-1:0] raw_low_out;
    logic [HALF-1:0][RAW_W-1:0] raw_high_out;
    logic [P-1:0] out_app_dec_held;
    logic [P-1:0] out_exponent_held;
    logic [SIDE_W-1:0] out_side_held;

    // Register the decision for the recovery, which takes it two cycles before the output, in a
    // cycle of the other parity than the entries. The minimum holds until the output.
    always_ff @(posedge clk) begin
      low_key <= best_key;
      low_y   <= best_y;
      if (init_valid) minimum <= '0;
      else if (valid4) minimum <= best_key[KEY_W-1:1];
      if (valid4) decision <= best_y;
    end

    assign next_y = init_valid ? '0 : decision;

    // Collect the vector and hold it two cycles more, because the next vector reloads the
    // collecting registers before the output
    always_ff @(posedge clk) begin
      if (init_valid) begin
        for (int unsigned x = 0; x < HALF; x++) begin
          raw_low_out[x]  <= RAW_W'(init_value[x]);
          raw_high_out[x] <= RAW_W'(init_value[HALF+x]);
        end
        out_app_dec_held <= '0;
        out_exponent_held <= '0;
        out_side_held <= init_side;
      end else begin
        if (valid2) begin
          for (int unsigned i = 0; i < HALF; i++) raw_low_late[i] <= key_half[i][KEY_W-1:1];
          stage_app_dec <= low_decision | half_decision;
          stage_exponent <= hold_exponent;
          stage_side <= hold_side;
        end
        if (valid3) begin
          for (int unsigned i = 0; i < HALF; i++) raw_high_late[i] <= key_half[i][KEY_W-1:1];
        end
        if (valid4) begin
          raw_low_out <= raw_low_late;
          out_app_dec_held <= stage_app_dec;
          out_exponent_held <= stage_exponent;
          out_side_held <= stage_side;
        end
        if (valid5) raw_high_out <= raw_high_late;
      end
    end

    assign out_raw = {raw_high_out, raw_low_out};
    assign out_app_dec = out_app_dec_held;
    assign out_exponent = out_exponent_held;
    assign out_side = out_side_held;
  end

  assign out_minimum = minimum;

`ifndef SYNTHESIS
  logic out_decode;
  logic [P-1:0] out_y;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) out_decode <= 1'b0;
    else out_decode <= last_valid;
  end
  always_ff @(posedge clk) out_y <= next_y;

  // Fixed latency
  assert property (@(posedge clk) disable iff (!rst_n) in_valid |-> ##FRONT_LAT out_valid)
  else $error("nbl_vnu_front: output not FRONT_LAT cycles after the input");
  assert property (@(posedge clk) disable iff (!rst_n) init_valid |=> out_valid)
  else $error("nbl_vnu_front: channel vector not passed in the next cycle");

  // One vector every two cycles, channel vectors alone
  assume property (@(posedge clk) disable iff (!rst_n) in_valid |=> !in_valid)
  else $error("nbl_vnu_front: in_valid in consecutive cycles");
  assume property (@(posedge clk) disable iff (!rst_n) !(init_valid && (in_valid || valid1 || valid2 ||
                                                                          valid3 || valid4 || valid5)))
  else $error("nbl_vnu_front: channel vector with decode vectors in flight");

  // Stored-vector invariants of the APP vector read
  assert property (@(posedge clk) disable iff (!rst_n) in_valid |-> (in_app.mask & ~in_field) == '0)
  else $error("nbl_vnu_front: APP mask bit above the field");
  assert property (@(posedge clk) disable iff (!rst_n) in_valid |-> $countones(
      in_app.mask
  ) == NM || in_app.mask == in_field)
  else $error("nbl_vnu_front: APP mask does not hold NM entries");
  assert property (@(posedge clk) disable iff (!rst_n) (valid1 || valid2) |-> $onehot0(is_decision))
  else $error("nbl_vnu_front: several decisions in one half");
  assert property (@(posedge clk) disable iff (!rst_n) valid2 |-> $onehot(
      {is_decision, $past(is_decision)}
  ))
  else $error("nbl_vnu_front: APP vector without exactly one decision");

  // The decision is a field symbol at the minimum
  assert property (@(posedge clk) disable iff (!rst_n)
      out_valid && out_decode |-> in_field[out_y] && out_raw[out_y] == out_minimum)
  else $error("nbl_vnu_front: decision not at the minimum");
  assert property (@(posedge clk) disable iff (!rst_n) out_valid && out_decode |-> 32'(out_y) < Q)
  else $error("nbl_vnu_front: decision beyond the build's field");
`endif

endmodule

// Variable-node unit

module nbl_vnu #(
    parameter nbl_pkg::cfg_t CFG = nbl_pkg::CFG_DEFAULT,
    parameter int unsigned SIDE_W = 1,
    localparam int unsigned WIDE_STAGES = (CFG.GF_PMAX > 6) ? 3 : 0,
    localparam int unsigned FRONT_STAGES = (CFG.GF_PMAX > 6) ? 2 : 0,
    localparam int unsigned VNU_LAT = 12 + WIDE_STAGES + FRONT_STAGES,
    localparam int unsigned INIT_LAT = 9 + WIDE_STAGES
) (
    clk,
    rst_n,
    field_p,
    p1_valid,
    p2_valid,
    in_app,
    in_exponent,
    in_edge,
    in_y_old,
    in_first,
    in_state_old,
    in_state_new,
    in_side,
    init_valid,
    init_value,
    init_side,
    p1_out_valid,
    p2_out_valid,
    init_out_valid,
    out_vec,
    out_y,
    out_dec,
    out_app_dec,
    out_flip,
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
  localparam int unsigned SEARCH_W = (CFG.GF_PMAX > 6) ? LLR_W - 1 : LLR_W;
  localparam logic [LLR_W-1:0] SAT = LLR_W'(nbl_pkg::SAT);

  // Kind of a vector, carried with it
  typedef struct packed {
    logic phase2;
    logic init;
  } kind_t;

  localparam int unsigned KIND_W = $bits(kind_t);
  localparam int unsigned CARRY_W = 2 * P + KIND_W + SIDE_W;

  input logic clk;
  input logic rst_n;
  input logic [nbl_pkg::FIELD_W-1:0] field_p;

  input logic p1_valid;
  input logic p2_valid;
  input vec_t in_app;
  input logic [P-1:0] in_exponent;
  input logic [EDGE_W-1:0] in_edge;
  input logic [P-1:0] in_y_old;
  input logic in_first;
  input state_t in_state_old;
  input state_t in_state_new;
  input logic [SIDE_W-1:0] in_side;

  input logic init_valid;
  input full_t init_value;
  input logic [SIDE_W-1:0] init_side;

  output logic p1_out_valid;
  output logic p2_out_valid;
  output logic init_out_valid;
  output vec_t out_vec;
  output logic [P-1:0] out_y;
  output logic [P-1:0] out_dec;
  output logic [P-1:0] out_app_dec;
  output logic out_flip;
  output logic [SIDE_W-1:0] out_side;

  logic [nbl_pkg::FIELD_W-1:0] lane_field;
  logic [Q-1:0] in_field;
  logic in_valid;
  kind_t in_kind;
  kind_t init_kind;

  // Front end
  logic front_valid;
  logic [Q-1:0][RAW_W-1:0] front_raw;
  logic [RAW_W-1:0] front_minimum;
  logic [P-1:0] front_next_y;
  logic [P-1:0] front_app_dec;
  logic [P-1:0] front_exponent;
  logic [KIND_W+SIDE_W-1:0] front_side;
  logic front_phase2;

  // Shared recovery
  logic old_valid;
  state_t recover_state;
  logic [P-1:0] recover_y;
  logic [EDGE_W-1:0] recover_edge;
  full_t c2v;

  // New check state of the phase-2 vector
  state_t new_state;
  logic [EDGE_W-1:0] new_edge;
  state_t late_state;
  logic [EDGE_W-1:0] late_edge;

  // Update
  logic [Q-1:0][RAW_W-1:0] difference;
  logic [Q-1:0][RAW_W-1:0] sum;
  logic w_valid;
  logic [Q-1:0][RAW_W-1:0] w_value;
  logic [P-1:0] w_exponent;
  logic [CARRY_W-1:0] w_carry;

  // Phase-2 renormalization
  logic m_valid;
  full_t clipped;
  logic [Q-1:0][SEARCH_W-1:0] search_value;
  logic [SEARCH_W-1:0] search_minimum;
  logic [LLR_W-1:0] w_minimum;
  logic [LLR_W-1:0] minimum;
  logic at_sat;
  logic [LLR_W-1:0] floor;
  full_t key;

  // Select and pack
  logic select_valid;
  logic [Q-1:0] select_mask;
  logic [P-1:0] select_dec;
  logic [Q/2-1:0] select_half_listed;
  logic [Q/2-1:0][LLR_W-1:0] select_half_value;
  logic [LLR_W+CARRY_W-1:0] select_side;
  logic [LLR_W-1:0] select_floor;
  logic [CARRY_W-1:0] select_carry;
  logic [P-1:0] select_y;
  logic [P-1:0] select_app_dec;
  kind_t select_kind;
  logic pack_valid;
  logic [P+1+CARRY_W-1:0] pack_side;
  kind_t out_kind;

  // Register the field here, so that no one register drives every lane. nbl_core drives
  // field_p from the input of the field register of nbl_ctrl, so this copy is never behind.
  always_ff @(posedge clk) begin
    lane_field <= field_p;
  end

  // Register the field symbols beside the field at fields above GF(64), because their decode and
  // its fanout to 256 sums would stand ahead of the minimum
  if (SEARCH_W == LLR_W) begin : gen_field_decoded
    always_comb begin
      for (int unsigned x = 0; x < Q; x++) in_field[x] = nbl_pkg::in_field(x, lane_field);
    end
  end else begin : gen_field_registered
    always_ff @(posedge clk) begin
      for (int unsigned x = 0; x < Q; x++) in_field[x] <= nbl_pkg::in_field(x, field_p);
    end
  end

  assign in_valid  = p1_valid || p2_valid;
  assign in_kind   = '{phase2: p2_valid, init: 1'b0};
  assign init_kind = '{phase2: 1'b0, init: 1'b1};

  // Front end: u_raw of both halves, its minimum and the decision of u
  nbl_vnu_front #(
      .CFG   (CFG),
      .SIDE_W(KIND_W + SIDE_W)
  ) u_front (
      .clk          (clk),
      .rst_n        (rst_n),
      .field_p      (lane_field),
      .in_valid     (in_valid),
      .in_app       (in_app),
      .in_exponent  (in_exponent),
      .in_first     (in_first),
      .in_side      ({in_kind, in_side}),
      .init_valid   (init_valid),
      .init_value   (init_value),
      .init_side    ({init_kind, init_side}),
      .recover_valid(old_valid),
      .recover_c2v  (c2v),
      .next_y       (front_next_y),
      .out_valid    (front_valid),
      .out_raw      (front_raw),
      .out_minimum  (front_minimum),
      .out_app_dec  (front_app_dec),
      .out_exponent (front_exponent),
      .out_side     (front_side)
  );

  assign front_phase2 = front_side[SIDE_W+1];

  // Hold the new state until the update, because the next vector reuses the input registers
  always_ff @(posedge clk) begin
    if (p2_valid) begin
      new_state <= in_state_new;
      new_edge  <= in_edge;
    end
  end

  // Keep the new state a cycle longer at fields above GF(64), because the recovery takes it after
  // the next phase-2 vector has entered
  if (FRONT_STAGES != 0) begin : gen_late_state
    always_ff @(posedge clk) begin
      late_state <= new_state;
      late_edge  <= new_edge;
    end
  end else begin : gen_state
    assign late_state = new_state;
    assign late_edge  = new_edge;
  end

  // One recovery serves both messages from one input register. It takes the old state in the entry
  // cycle and the new state with the decision of u three cycles later (five at fields above GF(64)),
  // so the old message comes out in the cycle after a vector enters and the new one in the output
  // cycle of the front end. Vectors enter in cycles of one parity, so the two never meet.
  always_ff @(posedge clk) begin
    if (in_valid) begin
      recover_state <= in_state_old;
      recover_y <= in_y_old;
      recover_edge <= in_edge;
    end else begin
      recover_state <= late_state;
      recover_y <= front_next_y;
      recover_edge <= late_edge;
    end
  end

  nbl_recover #(
      .CFG  (CFG),
      .WIDTH(Q)
  ) u_recover (
      .field_p (lane_field),
      .state   (recover_state),
      .y_index (recover_y),
      .edge_pos(recover_edge),
      .sym_base('0),
      .c2v     (c2v)
  );

  // Renormalize u and add the new message, none for phase 1 and the init
  always_comb begin
    for (int unsigned x = 0; x < Q; x++) begin
      difference[x] = front_raw[x] - front_minimum;
      sum[x] = ((difference[x] > RAW_W'(SAT)) ? RAW_W'(SAT) : difference[x]) +
          (front_phase2 ? RAW_W'(c2v[x]) : '0);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      w_valid <= 1'b0;
      m_valid <= 1'b0;
    end else begin
      w_valid <= front_valid;
      m_valid <= w_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (front_valid) begin
      w_value <= sum;
      w_exponent <= front_exponent;
      w_carry <= {recover_y, front_app_dec, front_side};
    end
  end

  // Find the minimum of the sum a cycle ahead of the select. The decision of u has w = c2v_new, so
  // the minimum is at most SAT and the sums can be clipped to SAT before the search.
  always_comb begin
    for (int unsigned x = 0; x < Q; x++) begin
      clipped[x] = w_value[x][LLR_W] ? SAT : w_value[x][LLR_W-1:0];
    end
  end

  nbl_vnu_min #(
      .COUNT(Q),
      .WIDTH(SEARCH_W)
  ) u_sum_minimum (
      .values (search_value),
      .enable (in_field),
      .minimum(search_minimum)
  );

  // Search the low bits among the sums below half of SAT beside the search among all, and let
  // the top bit choose at fields above GF(64), because the search one bit at a time over 256 sums
  // is too long for one cycle
  if (SEARCH_W == LLR_W) begin : gen_sum_whole
    assign search_value = clipped;
    assign w_minimum = search_minimum;
  end else begin : gen_sum_split
    logic [Q-1:0] below_half;
    logic [SEARCH_W-1:0] below_minimum;

    always_comb begin
      for (int unsigned x = 0; x < Q; x++) begin
        search_value[x] = clipped[x][SEARCH_W-1:0];
        below_half[x]   = in_field[x] && !clipped[x][LLR_W-1];
      end
    end

    nbl_vnu_min #(
        .COUNT(Q),
        .WIDTH(SEARCH_W)
    ) u_sum_below (
        .values (search_value),
        .enable (below_half),
        .minimum(below_minimum)
    );

    assign w_minimum = (below_half != '0) ? {1'b0, below_minimum} : {1'b1, search_minimum};
  end

  always_ff @(posedge clk) begin
    minimum <= w_minimum;
  end

  // Hand the select a key of the same order as the renormalized entry, so that no subtraction
  // stands ahead of it. A sum below SAT is its own key and renormalizes to key - floor. A larger sum
  // keys at SAT and stays at SAT. When the minimum itself is SAT, a sum of exactly SAT
  // renormalizes to 0 and keys one below SAT, which is then the floor. The pack renormalizes the
  // listed entries.
  assign at_sat = minimum == SAT;
  assign floor  = at_sat ? SAT - 1'b1 : minimum;

  if (SEARCH_W == LLR_W) begin : gen_key_whole
    always_comb begin
      for (int unsigned x = 0; x < Q; x++) begin
        key[x] = (at_sat && w_value[x] == RAW_W'(SAT)) ? SAT - 1'b1 : clipped[x];
      end
    end
  end else begin : gen_key_split
    // Take every bit but the lowest from the clipped sum at fields above GF(64), so that the
    // digit counts of the select do not wait for the minimum. SAT is odd, so SAT - 1 differs from
    // it in the lowest bit only.
    always_comb begin
      for (int unsigned x = 0; x < Q; x++) begin
        key[x] = {clipped[x][LLR_W-1:1], !(at_sat && w_value[x] == RAW_W'(SAT)) && clipped[x][0]};
      end
    end
  end

  // Select and pack the new vector
  nbl_rsel #(
      .CFG   (CFG),
      .SIDE_W(LLR_W + CARRY_W)
  ) u_select (
      .clk            (clk),
      .rst_n          (rst_n),
      .in_valid       (m_valid),
      .field_p        (lane_field),
      .field_set      (in_field),
      .in_rotate      (w_exponent),
      .in_value       (key),
      .in_floor       (floor),
      .in_side        ({floor, w_carry}),
      .out_valid      (select_valid),
      .out_mask       (select_mask),
      .out_dec        (select_dec),
      .out_side       (select_side),
      .out_half_listed(select_half_listed),
      .out_half_value (select_half_value)
  );

  assign {select_floor, select_carry} = select_side;
  assign select_y = select_carry[CARRY_W-1-:P];
  assign select_app_dec = select_carry[CARRY_W-P-1-:P];
  assign select_kind = kind_t'(select_carry[SIDE_W+:KIND_W]);
  assign pack_side = {select_dec, select_dec != select_app_dec, select_carry};

  nbl_vec_pack #(
      .CFG   (CFG),
      .SIDE_W(P + 1 + CARRY_W)
  ) u_pack (
      .clk           (clk),
      .rst_n         (rst_n),
      .in_valid      (select_valid),
      .field_p       (lane_field),
      .in_mask       (select_mask),
      .in_dec        (select_dec),
      .in_floor      (select_floor),
      .in_side       (pack_side),
      .in_half_listed(select_half_listed),
      .in_half_value (select_half_value),
      .out_valid     (pack_valid),
      .out_vec       (out_vec),
      .out_side      ({out_dec, out_flip, out_y, out_app_dec, out_kind, out_side})
  );

  assign p1_out_valid   = pack_valid && !out_kind.phase2 && !out_kind.init;
  assign p2_out_valid   = pack_valid && out_kind.phase2;
  assign init_out_valid = pack_valid && out_kind.init;

`ifndef SYNTHESIS
  logic         recover_new;
  logic [Q-1:0] field_symbols;
  logic [  7:0] quiet;
  logic [  7:0] decode_quiet;
  logic [  7:0] init_quiet;
  logic         w_init;

  always_comb begin
    for (int unsigned x = 0; x < Q; x++) field_symbols[x] = nbl_pkg::in_field(x, lane_field);
  end

  // Count the cycles since the last vector entered
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      decode_quiet <= '1;
      init_quiet   <= '1;
    end else begin
      if (in_valid) decode_quiet <= '0;
      else if (decode_quiet != '1) decode_quiet <= decode_quiet + 1'b1;
      if (init_valid) init_quiet <= '0;
      else if (init_quiet != '1) init_quiet <= init_quiet + 1'b1;
    end
  end

  assign quiet  = (decode_quiet < init_quiet) ? decode_quiet : init_quiet;
  assign w_init = w_carry[SIDE_W];

  // Fixed latencies
  assert property (@(posedge clk) disable iff (!rst_n) p1_valid |-> ##VNU_LAT p1_out_valid)
  else $error("nbl_vnu: phase 1 output not VNU_LAT cycles after the input");
  assert property (@(posedge clk) disable iff (!rst_n) p2_valid |-> ##VNU_LAT p2_out_valid)
  else $error("nbl_vnu: phase 2 output not VNU_LAT cycles after the input");
  assert property (@(posedge clk) disable iff (!rst_n) init_valid |-> ##INIT_LAT init_out_valid)
  else $error("nbl_vnu: init output not INIT_LAT cycles after the input");

  // The select finds the decision of u for phase 1
  assert property (@(posedge clk) disable iff (!rst_n)
      select_valid && !select_kind.phase2 && !select_kind.init |-> select_dec == select_y)
  else $error("nbl_vnu: select and front end disagree on the decision");

  // Phase 1 in one cycle of the slot, phase 2 two cycles later, channel vectors alone
  assume property (@(posedge clk) disable iff (!rst_n) !(p1_valid && p2_valid))
  else $error("nbl_vnu: phase 1 and phase 2 in the same cycle");
  assume property (@(posedge clk) disable iff (!rst_n) in_valid |=> !in_valid)
  else $error("nbl_vnu: vectors in consecutive cycles");
  assume property (@(posedge clk) disable iff (!rst_n) p1_valid |=> !p1_valid ##1 !p1_valid ##1 !p1_valid)
  else $error("nbl_vnu: p1_valid more often than once per 4 cycles");
  assume property (@(posedge clk) disable iff (!rst_n) p2_valid |=> !p2_valid ##1 !p2_valid ##1 !p2_valid)
  else $error("nbl_vnu: p2_valid more often than once per 4 cycles");
  assume property (@(posedge clk) disable iff (!rst_n) init_valid |=> !init_valid)
  else $error("nbl_vnu: channel vectors in consecutive cycles");
  assume property (@(posedge clk) disable iff (!rst_n) init_valid |-> 32'(decode_quiet) >= VNU_LAT)
  else $error("nbl_vnu: channel vector with decode vectors in flight");
  assume property (@(posedge clk) disable iff (!rst_n) in_valid |-> 32'(init_quiet) >= INIT_LAT)
  else $error("nbl_vnu: decode vector with channel vectors in flight");

  // Vectors enter in cycles of one parity, so the shared recovery serves one message a cycle
  assign recover_new = front_valid && front_phase2;

  assume property (@(posedge clk) disable iff (!rst_n) in_valid |-> !$past(in_valid, 3))
  else $error("nbl_vnu: vectors three cycles apart");
  assert property (@(posedge clk) disable iff (!rst_n) !(recover_new && old_valid))
  else $error("nbl_vnu: old and new message recovered in the same cycle");

  // Field changes only between jobs
  assume property (@(posedge clk) disable iff (!rst_n) 32'(quiet) < VNU_LAT |-> $stable(field_p))
  else $error("nbl_vnu: field_p changed with vectors in flight");
  assume property (@(posedge clk) disable iff (!rst_n) in_valid || init_valid |-> lane_field == field_p)
  else $error("nbl_vnu: vector in the cycle after a field change");

  // Keep the copy of the field until the last vector in the lane has left it
  assert property (@(posedge clk) disable iff (!rst_n)
      32'(decode_quiet) < VNU_LAT || 32'(init_quiet) < INIT_LAT |-> $stable(
      lane_field
  ))
  else $error("nbl_vnu: field copy changed to %0d with vectors in flight", lane_field);

  // Stored-vector invariants on the output
  assert property (@(posedge clk) disable iff (!rst_n) pack_valid |-> ($countones(
      out_vec.mask
  ) == NM) || (Q'(out_vec.mask) == field_symbols))
  else $error("nbl_vnu: mask does not hold NM entries");
  assert property (@(posedge clk) disable iff (!rst_n)
      pack_valid |-> (out_vec.mask & ~field_symbols) == '0)
  else $error("nbl_vnu: mask bit above the field");
  assert property (@(posedge clk) disable iff (!rst_n)
      pack_valid |-> out_vec.mask[out_dec] && 32'(out_vec.dec) == $countones(
      out_vec.mask & ((Q'(1) << out_dec) - 1'b1)
  ))
  else $error("nbl_vnu: decision position does not match the decision");
  assert property (@(posedge clk) disable iff (!rst_n) pack_valid |-> 32'(out_vec.dec) < $countones(
      out_vec.mask
  ))
  else $error("nbl_vnu: decision position outside the mask");

  // The sum at the decision of u is within SAT, so clipping keeps the minimum
  assert property (@(posedge clk) disable iff (!rst_n)
      w_valid && !w_init |-> w_value[w_carry[CARRY_W-1-:P]] <= RAW_W'(SAT))
  else $error("nbl_vnu: sum at the decision of u above SAT");

  // Split search and keys above GF(64) as the whole ones would give them
  if (SEARCH_W != LLR_W) begin : gen_check_split
    always_comb begin
      logic reached;
      reached = 1'b0;
      for (int unsigned x = 0; x < Q; x++) begin
        if (in_field[x] && clipped[x] == w_minimum) reached = 1'b1;
        assert (!w_valid || !in_field[x] || w_minimum <= clipped[x])
        else $error("nbl_vnu: split minimum above sum %0d", x);
        assert (!m_valid || key[x] == ((at_sat && w_value[x] == RAW_W'(SAT)) ? SAT - 1'b1 : clipped[x]))
        else $error("nbl_vnu: split key %0d differs from the whole key", x);
      end
      assert (!w_valid || reached)
      else $error("nbl_vnu: split minimum is none of the sums");
    end
  end

  // A channel vector has a zero, so the renormalization keeps it
  assert property (@(posedge clk) disable iff (!rst_n) m_valid && w_init |-> minimum == '0)
  else $error("nbl_vnu: channel vector without a zero");
`endif

endmodule

// Coefficient multiply of one truncated vector

module nbl_perm_mul #(
    parameter nbl_pkg::cfg_t CFG = nbl_pkg::CFG_DEFAULT
) (
    clk,
    field_p,
    in_exponent,
    in_vec,
    out_vec
);

  localparam int unsigned P = CFG.GF_PMAX;
  localparam int unsigned Q = 1 << P;
  localparam int unsigned NM = CFG.NM;
  localparam int unsigned LANES = CFG.LANES;
  /* verilator lint_off UNUSEDPARAM */
  `include "nbl_types.svh"
  /* verilator lint_on UNUSEDPARAM */

  localparam int unsigned LLR_W = nbl_pkg::LLR_W;
  localparam int unsigned RING = Q - 1;
  localparam int unsigned LIST = NM - 1;
  localparam int unsigned EXTENDED = 2 * NM - 3;
  localparam int unsigned COUNT_W = $clog2(NM + 1);
  localparam int unsigned SHIFT_W = $clog2(NM - 1);
  localparam int unsigned PADDED = LIST + (1 << SHIFT_W) - 1;
  localparam int unsigned FIRST_FIELD = nbl_pkg::P_GF16;
  localparam int unsigned PARTS = (P > 6) ? 8 : 2;
  localparam int unsigned PART_LEVELS = $clog2(PARTS);
  localparam int unsigned PART_W = (RING + PARTS - 1) / PARTS;

  input logic clk;
  input logic [nbl_pkg::FIELD_W-1:0] field_p;
  input logic [P-1:0] in_exponent;  // 0 to q-1, q-1 acts as 0
  input vec_t in_vec;
  output vec_t out_vec;

  logic [RING-1:0] nonzero;
  logic [P:0][RING-1:0] folded;
  logic [RING-1:0] rotated;
  logic [RING-1:0] wrapped;
  logic [PARTS-1:0][COUNT_W-1:0] wrap_part;

  logic [Q-1:0] mask_q;
  logic [PARTS-1:0][COUNT_W-1:0] wrap_part_q;
  logic [DEC_W-1:0] dec_q;
  logic [LIST-1:0][LLR_W-1:0] llr_q;

  logic [COUNT_W-1:0] wrap_count;
  logic [COUNT_W-1:0] stored_count;
  logic zero_stored;
  logic zero_decision;
  logic skip_first;
  logic [COUNT_W-1:0] nonzero_count;
  logic [COUNT_W-1:0] decision_rank;
  logic [COUNT_W-1:0] start;
  logic [SHIFT_W-1:0] shift;
  logic [COUNT_W:0] moved_rank;
  logic [DEC_W-1:0] dec_next;
  logic [PADDED-1:0][LLR_W-1:0] extended;
  logic [LIST-1:0][LLR_W-1:0] llr_next;

  assign nonzero = in_vec.mask[Q-1:1];

  // Rotate the nonzero mask bits in the ring of the largest field
  for (genvar level = 0; level <= P; level++) begin : gen_ring
    logic [RING-1:0] stage;

    if (level == 0) begin : gen_input
      assign stage = nonzero;
    end else begin : gen_rotate
      localparam int unsigned STEP = 1 << (level - 1);
      assign stage = in_exponent[level-1]
          ? {gen_ring[level-1].stage[RING-STEP-1:0], gen_ring[level-1].stage[RING-1:RING-STEP]}
          : gen_ring[level-1].stage;
    end
  end

  // Fold the overflow of a smaller field back to its low end. Its bits never pass the top of the
  // large ring, so the overflow lands just above the field's own ring.
  for (genvar field = 0; field <= P; field++) begin : gen_fold
    localparam int unsigned FIELD_RING = (1 << field) - 1;
    if (field == P) begin : gen_full
      assign folded[field] = gen_ring[P].stage;
    end else if (field >= FIRST_FIELD) begin : gen_smaller
      assign folded[field] = RING'(gen_ring[P].stage[FIELD_RING-1:0]
          | gen_ring[P].stage[2*FIELD_RING-1:FIELD_RING]);
    end else begin : gen_unused
      assign folded[field] = '0;
    end
  end

  // Select the fold of the run-time field
  always_comb begin
    rotated = folded[P];
    for (int unsigned field = FIRST_FIELD; field < P; field++) begin
      if (field_p == nbl_pkg::FIELD_W'(field)) rotated = folded[field];
    end
  end

  // Mark the stored nonzero symbols that wrap past alpha^(q-2), j + e >= q - 1
  always_comb begin
    for (int unsigned j = 0; j < RING; j++) begin
      wrapped[j] = 1'b0;
      for (int unsigned field = FIRST_FIELD; field <= P; field++) begin
        if (field_p == nbl_pkg::FIELD_W'(field) && j < (1 << field) - 1) begin
          wrapped[j] = nonzero[j] && (32'(in_exponent) + j >= (1 << field) - 1);
        end
      end
    end
  end

  // Count them in parts, the sum is formed after the register for timing
  for (genvar part = 0; part < PARTS; part++) begin : gen_part
    localparam int unsigned LOW = part * PART_W;
    localparam int unsigned WIDTH = (part == PARTS - 1) ? RING - LOW : PART_W;

    nbl_perm_count #(
        .WIDTH  (WIDTH),
        .COUNT_W(COUNT_W)
    ) u_count (
        .bits (wrapped[LOW+:WIDTH]),
        .count(wrap_part[part])
    );
  end

  // Register the rotated mask and the wrap counts
  always_ff @(posedge clk) begin
    mask_q <= {rotated, in_vec.mask[0]};
    wrap_part_q <= wrap_part;
    dec_q <= in_vec.dec;
    llr_q <= in_vec.llr;
  end

  // Store a field smaller than NM whole
  always_comb begin
    stored_count = COUNT_W'(NM);
    for (int unsigned field = FIRST_FIELD; field <= P; field++) begin
      if ((1 << field) < NM && field_p == nbl_pkg::FIELD_W'(field)) begin
        stored_count = COUNT_W'(1 << field);
      end
    end
  end

  // Sum the wrap counts pairwise
  for (genvar level = 0; level <= PART_LEVELS; level++) begin : gen_sum
    localparam int unsigned NODES = PARTS >> level;
    logic [NODES-1:0][COUNT_W-1:0] total;

    if (level == 0) begin : gen_input
      assign total = wrap_part_q;
    end else begin : gen_add
      for (genvar node = 0; node < NODES; node++) begin : gen_node
        assign total[node] = gen_sum[level-1].total[2*node] + gen_sum[level-1].total[2*node+1];
      end
    end
  end

  assign wrap_count = gen_sum[PART_LEVELS].total[0];

  // Locate the decision among the rotating entries
  assign zero_stored = mask_q[0];
  assign zero_decision = zero_stored && (dec_q == '0);
  assign skip_first = zero_stored && !zero_decision;
  assign nonzero_count = stored_count - COUNT_W'(zero_stored);
  assign decision_rank = COUNT_W'(dec_q) - COUNT_W'(zero_stored);

  // Find the new first entry, the w stored nonzero entries that wrapped move to the front
  always_comb begin
    if (wrap_count == '0) start = '0;
    else start = nonzero_count - wrap_count;

    // Step over the decision, which is not in the list
    if (zero_decision) shift = SHIFT_W'(start);
    else if (start > decision_rank) shift = SHIFT_W'(start - 1'b1);
    else if (start == nonzero_count - 1'b1) shift = '0;
    else shift = SHIFT_W'(start);
  end

  // Move the decision with its entry
  always_comb begin
    moved_rank = {1'b0, decision_rank} + {1'b0, wrap_count};
    if (moved_rank >= {1'b0, nonzero_count}) moved_rank = moved_rank - {1'b0, nonzero_count};
    if (zero_decision) dec_next = '0;
    else dec_next = DEC_W'(moved_rank) + DEC_W'(zero_stored);
  end

  // Extend the list by one period of the rotating ring. When the zero symbol is stored but is not
  // the decision, its entry stays first and the ring holds entries 1 to NM-2 only.
  always_comb begin
    extended = '0;
    for (int unsigned j = 0; j < EXTENDED; j++) begin
      if (j < LIST) extended[j] = llr_q[j];
      else if (skip_first) extended[j] = llr_q[(j-LIST+1)%LIST];
      else extended[j] = llr_q[(j-LIST)%LIST];
    end

    // Take the shorter period of a field stored whole, whose zero symbol is always stored
    for (int unsigned field = FIRST_FIELD; field <= P; field++) begin
      if ((1 << field) < NM && field_p == nbl_pkg::FIELD_W'(field)) begin
        for (int unsigned j = 0; j < EXTENDED; j++) begin
          if (j < (1 << field) - 1) extended[j] = llr_q[j];
          else if (j >= 2 * (1 << field) - 2) extended[j] = '0;
          else if (skip_first) extended[j] = llr_q[j-(1<<field)+2];
          else extended[j] = llr_q[j-(1<<field)+1];
        end
      end
    end
  end

  // Shift the extended list down by the rotation, largest step first
  for (genvar step = 0; step <= SHIFT_W; step++) begin : gen_shift
    localparam int unsigned LEVEL = SHIFT_W - step;
    localparam int unsigned SPAN = LIST + (1 << LEVEL) - 1;
    logic [SPAN-1:0][LLR_W-1:0] stage;

    if (step == 0) begin : gen_input
      assign stage = extended;
    end else begin : gen_step
      localparam int unsigned DISTANCE = 1 << LEVEL;
      assign stage = shift[LEVEL] ? gen_shift[step-1].stage[SPAN+DISTANCE-1:DISTANCE]
          : gen_shift[step-1].stage[SPAN-1:0];
    end
  end

  // Keep the zero symbol entry in place
  always_comb begin
    llr_next = gen_shift[SHIFT_W].stage;
    if (skip_first) llr_next[0] = llr_q[0];

    // Clear the unused entries of a field stored whole
    for (int unsigned field = FIRST_FIELD; field <= P; field++) begin
      if ((1 << field) < NM && field_p == nbl_pkg::FIELD_W'(field)) begin
        for (int unsigned j = (1 << field) - 1; j < LIST; j++) llr_next[j] = '0;
      end
    end
  end

  // Register the product
  always_ff @(posedge clk) begin
    out_vec.mask <= mask_q;
    out_vec.dec  <= dec_next;
    out_vec.llr  <= llr_next;
  end

endmodule

// Check-node deviation extractor

module nbl_cnu_extract #(
    parameter nbl_pkg::cfg_t CFG = nbl_pkg::CFG_DEFAULT
) (
    clk,
    rst_n,
    field_p,
    flush,
    in_valid,
    in_ready,
    in_u,
    in_y,
    in_edge,
    in_last,
    dev_valid,
    dev_low_hot,
    dev_high_hot,
    dev_llr,
    dev_edge,
    dev_y_poly,
    dev_first,
    dev_row_end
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
  localparam int unsigned GROUPS = 4;
  localparam int unsigned GROUP_W = $clog2(GROUPS);
  localparam int unsigned GROUP_N = NM / GROUPS;
  localparam int unsigned LOW_N = (GROUP_N + 1) / 2;
  localparam int unsigned HIGH_N = GROUP_N / 2;
  localparam int unsigned LEVELS = P;
  localparam int unsigned SPLIT = P / 2;
  localparam int unsigned LOW_SIZE = 1 << SPLIT;
  localparam int unsigned HIGH_SIZE = 1 << (P - SPLIT);
  // Counts of set bits below a position saturate at the most picks from one end in a group,
  // which is 3 at NM 24
  localparam int unsigned BELOW_W = (LOW_N > 2) ? 3 : 2;
  // Lists shorter than NM occur only when NM exceeds the smallest field
  localparam bit SHORT = (NM > (1 << nbl_pkg::GF_PMIN));

  input logic clk;
  input logic rst_n;
  input logic [nbl_pkg::FIELD_W-1:0] field_p;
  input logic flush;
  input logic in_valid;
  output logic in_ready;
  input vec_t in_u;
  input logic [P-1:0] in_y;
  input logic [EDGE_W-1:0] in_edge;
  input logic in_last;
  output logic dev_valid;
  output logic [GROUP_N-1:0][LOW_SIZE-1:0] dev_low_hot;
  output logic [GROUP_N-1:0][HIGH_SIZE-1:0] dev_high_hot;
  output logic [GROUP_N-1:0][LLR_W-1:0] dev_llr;
  output logic [EDGE_W-1:0] dev_edge;
  output logic [P-1:0] dev_y_poly;
  output logic dev_first;
  output logic dev_row_end;

  // Count set bits strictly below each position, saturated at LIMIT
  function automatic logic [Q-1:0][BELOW_W-1:0] count_below(logic [Q-1:0] bits, int unsigned limit);
    logic [Q-1:0][BELOW_W-1:0] prefix;
    logic [Q-1:0][BELOW_W-1:0] result;
    logic [BELOW_W-1:0] low;
    logic [BELOW_W-1:0] high;
    for (int unsigned i = 0; i < Q; i++) prefix[i] = {(BELOW_W - 1)'(0), bits[i]};
    for (int unsigned level = 0; level < LEVELS; level++) begin
      for (int unsigned i = 0; i < Q; i++) begin
        if (((i >> level) & 1) == 1) begin
          low = prefix[((i>>level)<<level)-1];
          high = prefix[i];
          prefix[i][0] = low[0] | high[0];
          prefix[i][1] = (limit > 1) && (low[1] | high[1] | (low[0] & high[0]));
          if (BELOW_W > 2) begin
            prefix[i][BELOW_W-1] = (limit > 2) && (low[BELOW_W-1] | high[BELOW_W-1]
                | (low[1] & high[0]) | (low[0] & high[1]));
          end
        end
      end
    end
    result[0] = '0;
    for (int unsigned i = 1; i < Q; i++) result[i] = prefix[i-1];
    return result;
  endfunction

  // Last list entry, which a GF(16) vector on a longer list places at 15
  function automatic logic [DEC_W-1:0] list_end(logic [nbl_pkg::FIELD_W-1:0] field);
    logic [DEC_W-1:0] last;
    last = DEC_W'(NM - 1);
    for (int unsigned p = nbl_pkg::GF_PMIN; p <= P; p++) begin
      if ((1 << p) < NM && field == nbl_pkg::FIELD_W'(p)) last = DEC_W'((1 << p) - 1);
    end
    return last;
  endfunction

  // Encode a one-hot position
  function automatic logic [P-1:0] encode(logic [Q-1:0] one_hot);
    logic [P-1:0] index;
    index = '0;
    for (int unsigned i = 0; i < Q; i++) begin
      if (one_hot[i]) index = index | P'(i);
    end
    return index;
  endfunction

  // Reverse bit order
  function automatic logic [Q-1:0] reverse(logic [Q-1:0] bits);
    logic [Q-1:0] result;
    for (int unsigned i = 0; i < Q; i++) result[i] = bits[Q-1-i];
    return result;
  endfunction

  // Held vector
  logic busy;
  logic [GROUP_W-1:0] group;
  logic [Q-1:0] remain;
  logic [NM-2:0][LLR_W-1:0] held_llr;
  logic [DEC_W-1:0] held_dec;
  logic [P-1:0] held_y;
  logic [EDGE_W-1:0] held_edge;
  logic held_last;
  logic accept;

  // Extracted entries
  logic [Q-1:0][BELOW_W-1:0] below;
  logic [Q-1:0][BELOW_W-1:0] above;
  logic [GROUP_N-1:0][Q-1:0] pick;
  logic [GROUP_N-1:0][DEC_W-1:0] entry;
  logic [GROUP_N-1:0][DEC_W-1:0] position;
  logic [Q-1:0] picked;

  // Symbol stage
  logic sym_valid;
  logic [GROUP_N-1:0][P-1:0] sym_index;
  logic [GROUP_N-1:0][LLR_W-1:0] sym_llr;
  logic [GROUP_N-1:0] sym_keep;
  logic [P-1:0] sym_y;
  logic [EDGE_W-1:0] sym_edge;
  logic sym_first;
  logic sym_row_end;

  // Delta stage
  logic [GROUP_N-1:0][P-1:0] sym_delta;
  logic [GROUP_N-1:0][P-1:0] dev_delta;
  logic [GROUP_N-1:0] dev_keep;

  assign in_ready = !busy || (group == GROUP_W'(GROUPS - 1));
  assign accept   = in_valid && in_ready;

  // Hold the vector for its four groups
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy  <= 1'b0;
      group <= '0;
    end else if (flush) begin
      busy  <= 1'b0;
      group <= '0;
    end else if (accept) begin
      busy  <= 1'b1;
      group <= '0;
    end else if (busy) begin
      busy  <= (group != GROUP_W'(GROUPS - 1));
      group <= group + GROUP_W'(1);
    end
  end

  always_ff @(posedge clk) begin
    if (accept) begin
      held_llr  <= in_u.llr;
      held_dec  <= in_u.dec;
      held_y    <= in_y;
      held_edge <= in_edge;
      held_last <= in_last;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) remain <= '0;
    else if (accept) remain <= in_u.mask;
    else if (busy) remain <= remain & ~picked;
  end

  // Pick the lowest and highest remaining entries
  always_comb begin
    below  = count_below(remain, LOW_N);
    above  = count_below(reverse(remain), HIGH_N);
    picked = '0;
    for (int unsigned s = 0; s < LOW_N; s++) begin
      for (int unsigned i = 0; i < Q; i++) begin
        pick[s][i] = remain[i] && (below[i] == BELOW_W'((1 << s) - 1));
      end
      entry[s] = DEC_W'(32'(group) * LOW_N + s);
      picked   = picked | pick[s];
    end
    for (int unsigned s = 0; s < HIGH_N; s++) begin
      for (int unsigned i = 0; i < Q; i++) begin
        pick[LOW_N+s][i] = remain[i] && (above[Q-1-i] == BELOW_W'((1 << s) - 1));
      end
      entry[LOW_N+s] = DEC_W'(NM - 1 - (32'(group) * HIGH_N + s));
      picked = picked | pick[LOW_N+s];
    end

    // Shorten the list to min(NM, q) entries. The high picks leave to the low picks the entries
    // that they take, and a slot left empty takes the decision position, so that it carries no
    // deviation.
    if (SHORT) begin
      picked = '0;
      for (int unsigned s = 0; s < GROUP_N; s++) begin
        if (s >= LOW_N) begin
          for (int unsigned i = 0; i < Q; i++) pick[s][i] = pick[s][i] && below[i][LOW_N-1];
          entry[s] = list_end(field_p) - DEC_W'(32'(group) * HIGH_N + s - LOW_N);
        end
        if (32'(group) * GROUP_N + s > 32'(list_end(field_p))) entry[s] = held_dec;
        picked = picked | pick[s];
      end
    end
  end

  // Skip the decision in the LLR list
  always_comb begin
    for (int unsigned s = 0; s < GROUP_N; s++) begin
      if (entry[s] > held_dec || entry[s] == DEC_W'(NM - 1)) position[s] = entry[s] - DEC_W'(1);
      else position[s] = entry[s];
    end
  end

  // Register symbols and their listed LLRs
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) sym_valid <= 1'b0;
    else sym_valid <= busy && !flush;
  end

  always_ff @(posedge clk) begin
    if (busy) begin
      for (int unsigned s = 0; s < GROUP_N; s++) begin
        sym_index[s] <= encode(pick[s]);
        sym_keep[s]  <= (entry[s] != held_dec);
        sym_llr[s]   <= held_llr[position[s]];
      end
      sym_y       <= held_y;
      sym_edge    <= held_edge;
      sym_first   <= (group == '0);
      sym_row_end <= held_last && (group == GROUP_W'(GROUPS - 1));
    end
  end

  // Form deltas against the decision
  always_comb begin
    for (int unsigned s = 0; s < GROUP_N; s++) begin
      sym_delta[s] = P'(nbl_pkg::to_poly(field_p, nbl_pkg::P_MAX'(sym_index[s])) ^
                        nbl_pkg::to_poly(field_p, nbl_pkg::P_MAX'(sym_y)));
    end
  end

  // Register predecoded deltas, idle slots and the decision decoding to nothing
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dev_valid   <= 1'b0;
      dev_low_hot <= '0;
    end else begin
      dev_valid <= sym_valid && !flush;
      for (int unsigned s = 0; s < GROUP_N; s++) begin
        if (sym_valid && !flush && sym_keep[s]) begin
          dev_low_hot[s] <= LOW_SIZE'(1) << sym_delta[s][SPLIT-1:0];
        end else begin
          dev_low_hot[s] <= '0;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (sym_valid) begin
      for (int unsigned s = 0; s < GROUP_N; s++) begin
        dev_high_hot[s] <= HIGH_SIZE'(1) << sym_delta[s][P-1:SPLIT];
      end
      dev_delta   <= sym_delta;
      dev_keep    <= sym_keep;
      dev_llr     <= sym_llr;
      dev_edge    <= sym_edge;
      dev_y_poly  <= P'(nbl_pkg::to_poly(field_p, nbl_pkg::P_MAX'(sym_y)));
      dev_first   <= sym_first;
      dev_row_end <= sym_row_end;
    end
  end

`ifndef SYNTHESIS
  logic [DEC_W-1:0] list_last;
  assign list_last = list_end(field_p);

  // Count stored symbols
  function automatic int unsigned popcount(logic [Q-1:0] bits);
    int unsigned total = 0;
    for (int unsigned i = 0; i < Q; i++) total += 32'(bits[i]);
    return total;
  endfunction

  // Input handshake held while stalled
  assert property (@(posedge clk) disable iff (!rst_n) in_valid && !in_ready && !flush |=> in_valid)
  else $error("nbl_cnu_extract: in_valid dropped while stalled");
  assert property (@(posedge clk) disable iff (!rst_n) in_valid && !in_ready && !flush |=> $stable(
      in_u
  ) && $stable(
      in_y
  ) && $stable(
      in_edge
  ) && $stable(
      in_last
  ))
  else $error("nbl_cnu_extract: input changed while stalled");

  // Vector carries exactly min(NM, q) stored symbols
  assert property (@(posedge clk) disable iff (!rst_n) accept |-> popcount(
      in_u.mask
  ) == 32'(list_last) + 1)
  else $error("nbl_cnu_extract: mask does not hold min(NM, q) symbols");
  assert property (@(posedge clk) disable iff (!rst_n) accept |-> 32'(in_u.dec) <= 32'(list_last))
  else $error("nbl_cnu_extract: decision position out of range");

  // Every group finds its entries, a short list only while entries remain, and the last group
  // empties the mask
  for (genvar s = 0; s < GROUP_N; s++) begin : gen_found
    if (SHORT) begin : gen_short
      assert property (@(posedge clk) disable iff (!rst_n) busy |-> $onehot0(
          pick[s]
      ) && (pick[s] != '0 || (remain & ~picked) == '0))
      else $error("nbl_cnu_extract: entry %0d not found", s);
    end else begin : gen_full
      assert property (@(posedge clk) disable iff (!rst_n) busy |-> $onehot(pick[s]))
      else $error("nbl_cnu_extract: entry %0d not found", s);
    end
  end
  assert property (@(posedge clk) disable iff (!rst_n)
      busy && group == GROUP_W'(GROUPS - 1) |-> (remain & ~picked) == '0)
  else $error("nbl_cnu_extract: entries left after the last group");

  // Deltas of one group are distinct
  for (genvar s = 0; s < GROUP_N; s++) begin : gen_distinct
    for (genvar t = s + 1; t < GROUP_N; t++) begin : gen_pair
      assert property (@(posedge clk) disable iff (!rst_n)
          dev_valid && dev_keep[s] && dev_keep[t] |-> dev_delta[s] != dev_delta[t])
      else $error("nbl_cnu_extract: repeated delta in one group");
    end
  end

  // Mark the entries found, as a short list leaves some slots empty
  logic [GROUP_N-1:0] sym_found;

  always_ff @(posedge clk) begin
    if (busy) begin
      for (int unsigned s = 0; s < GROUP_N; s++) sym_found[s] <= (pick[s] != '0);
    end
  end

  // Decision entry is the decision symbol
  for (genvar s = 0; s < GROUP_N; s++) begin : gen_decision
    assert property (@(posedge clk) disable iff (!rst_n)
        sym_valid && sym_found[s] && !sym_keep[s] |-> sym_index[s] == sym_y)
    else $error("nbl_cnu_extract: decision position does not hold the decision");
  end
`endif

endmodule

// Minimum-basis constructor

module nbl_basis #(
    parameter nbl_pkg::cfg_t CFG = nbl_pkg::CFG_DEFAULT
) (
    clk,
    rst_n,
    field_p,
    flush,
    in_valid,
    in_ready,
    in_min1,
    in_min2,
    in_edge,
    in_syndrome,
    out_valid,
    out_ready,
    out_state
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
  localparam logic [LLR_W-1:0] SAT = LLR_W'(nbl_pkg::SAT);
  // Split the minimum tree evenly between its two cycles at GF_PMAX 8, which also keeps the
  // partial minima to 16 nodes
  localparam int unsigned FIRST_LEVELS = (P > 6) ? 4 : ((P > 2) ? 2 : 1);
  localparam int unsigned PARTIAL_N = Q >> FIRST_LEVELS;
  localparam int unsigned INVERT_CYCLES = P;
  localparam int unsigned FETCH_SPLIT = P / 2;
  localparam int unsigned FETCH_GROUPS = Q >> FETCH_SPLIT;
  localparam int unsigned STEP_W = $clog2(INVERT_CYCLES + FETCH_GROUPS + 3);

  input logic clk;
  input logic rst_n;
  input logic [nbl_pkg::FIELD_W-1:0] field_p;
  input logic flush;
  input logic in_valid;
  output logic in_ready;
  input logic [Q-1:1][LLR_W-1:0] in_min1;
  input logic [Q-1:1][LLR_W-1:0] in_min2;
  input logic [Q-1:1][EDGE_W-1:0] in_edge;
  input logic [P-1:0] in_syndrome;
  output logic out_valid;
  input logic out_ready;
  output state_t out_state;

  typedef struct packed {
    logic [LLR_W-1:0] key;
    logic [P-1:0] index;
  } node_t;

  typedef node_t [Q-1:0] nodes_t;

  // Matrix row, a basis vector and its combination of the original rows
  typedef struct packed {
    logic [P-1:0] left;
    logic [P-1:0] right;
  } row_t;

  typedef enum logic [2:0] {
    PHASE_IDLE,
    PHASE_SELECT,
    PHASE_CHOOSE,
    PHASE_ADD,
    PHASE_LEAD,
    PHASE_FILL,
    PHASE_INVERT,
    PHASE_SECOND
  } phase_e;

  // Keep the smaller key, the lower index on a tie
  function automatic node_t pick(node_t low, node_t high);
    return (high.key < low.key) ? high : low;
  endfunction

  // Keep the smallest of four nodes, the lowest index on a tie
  function automatic node_t pick4(node_t first, node_t second, node_t third, node_t fourth);
    logic  le01;
    logic  le02;
    logic  le03;
    logic  le12;
    logic  le13;
    logic  le23;
    node_t chosen;
    le01   = (first.key <= second.key);
    le02   = (first.key <= third.key);
    le03   = (first.key <= fourth.key);
    le12   = (second.key <= third.key);
    le13   = (second.key <= fourth.key);
    le23   = (third.key <= fourth.key);
    chosen = '0;
    if (le01 && le02 && le03) chosen = chosen | first;
    if (!le01 && le12 && le13) chosen = chosen | second;
    if (!le02 && !le12 && le23) chosen = chosen | third;
    if (!le03 && !le13 && !le23) chosen = chosen | fourth;
    return chosen;
  endfunction

  // Reduce a run of nodes by LEVELS tree levels, two at a time where possible
  function automatic nodes_t reduce(nodes_t nodes, int unsigned first_size, int unsigned levels);
    int unsigned size;
    size = first_size;
    for (int unsigned level = 0; level + 1 < levels; level += 2) begin
      for (int unsigned n = 0; n < Q / 4; n++) begin
        if (n < size / 4) nodes[n] = pick4(nodes[4*n], nodes[4*n+1], nodes[4*n+2], nodes[4*n+3]);
      end
      size = size / 4;
    end
    if (levels % 2 == 1) begin
      for (int unsigned n = 0; n < Q / 2; n++) begin
        if (n < size / 2) nodes[n] = pick(nodes[2*n], nodes[2*n+1]);
      end
    end
    return nodes;
  endfunction

  // Smallest node of a run
  function automatic node_t smallest(nodes_t nodes, int unsigned first_size, int unsigned levels);
    nodes = reduce(nodes, first_size, levels);
    return nodes[0];
  endfunction

  // Rows are independent when no nonempty subset of the first COUNT sums to zero
  function automatic logic independent(logic [P-1:0][P-1:0] deltas, logic [RANK_W-1:0] count);
    logic [P-1:0] sum;
    logic ok;
    ok = 1'b1;
    for (int unsigned subset = 1; subset < Q; subset++) begin
      sum = '0;
      for (int unsigned k = 0; k < P; k++) begin
        if (((subset >> k) & 1) == 1) sum = sum ^ deltas[k];
      end
      if ((subset >> count) == 0 && sum == '0) ok = 1'b0;
    end
    return ok;
  endfunction

  // Smaller of two values
  function automatic logic [LLR_W-1:0] lower(logic [LLR_W-1:0] first_value,
                                             logic [LLR_W-1:0] second_value);
    return (second_value < first_value) ? second_value : first_value;
  endfunction

  // Snapshot of the trellis table
  logic [Q-1:1][LLR_W-1:0] snap_min1;
  logic [Q-1:1][LLR_W-1:0] snap_min2;
  logic [Q-1:1][EDGE_W-1:0] snap_edge;
  logic [P-1:0] snap_syndrome;
  logic [nbl_pkg::FIELD_W-1:0] field;

  // Control
  phase_e phase;
  logic [RANK_W-1:0] round;
  logic [STEP_W-1:0] step;
  logic load;
  logic finish;

  // Greedy selection
  logic [Q-1:0] span;
  logic [Q-1:0] span_shifted;
  nodes_t leaves;
  nodes_t first_nodes;
  node_t [PARTIAL_N-1:0] partial;
  node_t winner_next;
  node_t winner;

  // Chosen elements
  logic [RANK_W-1:0] count;
  logic added;
  logic added_late;
  logic [FETCH_GROUPS-1:0][EDGE_W-1:0] group_edge;
  logic [EDGE_W-1:0] winner_edge;
  logic [P-1:0][P-1:0] basis_delta;
  logic [P-1:0][LLR_W-1:0] basis_min1;
  logic [P-1:0][EDGE_W-1:0] basis_edge;

  // Coordinate matrix
  logic [P-1:0] lead_next;
  logic [P-1:0] lead;
  logic [P-1:0][RANK_W-1:0] unit_position_next;
  logic [P-1:0][RANK_W-1:0] unit_position;
  logic [P-1:0] column;
  row_t [P-1:0] fill_rows;
  row_t [P-1:0] rows;
  row_t [P-1:0] rows_next;
  logic [P-1:0] pivoted;
  logic [P-1:0] pivoted_next;
  logic [P-1:0][P-1:0] coord;

  // Second values, one table step of ENTRY_N entries per cycle
  localparam int unsigned ENTRY_N = 1 << FETCH_SPLIT;
  localparam int unsigned PART_SIZE = 4;
  localparam int unsigned PART_N = (ENTRY_N + PART_SIZE - 1) / PART_SIZE;
  localparam int unsigned SECOND_CYCLES = FETCH_GROUPS + 2;
  logic read_step;
  logic [P-1:0] high_coord;
  logic [ENTRY_N-1:0][LLR_W-1:0] entry_min1;
  logic [ENTRY_N-1:0][LLR_W-1:0] entry_min2;
  logic [ENTRY_N-1:0][P-1:0] entry_inside;
  logic [ENTRY_N-1:0][P-1:0] entry_own;
  logic entry_valid;
  logic [P-1:0][PART_N-1:0][LLR_W-1:0] part;
  logic part_valid;
  logic [P-1:0][LLR_W-1:0] second_next;
  logic [P-1:0][LLR_W-1:0] second;
  state_t result;

  assign in_ready = (phase == PHASE_IDLE);
  assign load = in_valid && in_ready;
  assign finish = (phase == PHASE_SECOND) && (32'(step) == SECOND_CYCLES - 1)
      && (!out_valid || out_ready);

  // Step through rounds, fill, inversion and the second-value pass
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phase <= PHASE_IDLE;
      round <= '0;
      step  <= '0;
    end else if (flush) begin
      phase <= PHASE_IDLE;
      round <= '0;
      step  <= '0;
    end else begin
      case (phase)
        PHASE_IDLE: begin
          if (load) phase <= PHASE_SELECT;
          round <= '0;
          step  <= '0;
        end
        PHASE_SELECT: phase <= PHASE_CHOOSE;
        PHASE_CHOOSE: phase <= PHASE_ADD;
        PHASE_ADD: begin
          round <= round + RANK_W'(1);
          if (32'(round) + 1 < 32'(field)) phase <= PHASE_SELECT;
          else phase <= PHASE_LEAD;
        end
        PHASE_LEAD: phase <= PHASE_FILL;
        PHASE_FILL: phase <= PHASE_INVERT;
        PHASE_INVERT: begin
          step <= step + STEP_W'(1);
          if (32'(step) == INVERT_CYCLES - 1) begin
            phase <= PHASE_SECOND;
            step  <= '0;
          end
        end
        PHASE_SECOND: begin
          if (finish) phase <= PHASE_IDLE;
          else if (32'(step) < SECOND_CYCLES - 1) step <= step + STEP_W'(1);
          // Skip the groups of the table that a smaller field leaves empty at GF_PMAX 8, so that
          // a GF(64) row of degree 12 still leaves the constructor in time
          if (P > 6) begin
            for (int unsigned p = nbl_pkg::GF_PMIN; p < P; p++) begin
              if (field == nbl_pkg::FIELD_W'(p) && 32'(step) + 1 == (1 << (p - FETCH_SPLIT))) begin
                step <= STEP_W'(FETCH_GROUPS);
              end
            end
          end
        end
        default: phase <= PHASE_IDLE;
      endcase
    end
  end

  // Capture the table
  always_ff @(posedge clk) begin
    if (load) begin
      snap_min1 <= in_min1;
      snap_min2 <= in_min2;
      snap_edge <= in_edge;
      snap_syndrome <= in_syndrome;
      field <= field_p;
    end
  end

  // Form leaf keys, saturated inside the span
  always_comb begin
    for (int unsigned d = 0; d < Q; d++) begin
      node_t leaf;
      leaf.index = P'(d);
      leaf.key   = (d == 0 || span[d]) ? SAT : snap_min1[d];
      leaves[d]  = leaf;
    end
  end

  // Search the first levels of the minimum tree
  assign first_nodes = reduce(leaves, Q, FIRST_LEVELS);

  // Search the remaining levels
  always_comb begin
    nodes_t nodes;
    nodes = '0;
    for (int unsigned n = 0; n < PARTIAL_N; n++) nodes[n] = partial[n];
    winner_next = smallest(nodes, PARTIAL_N, P - FIRST_LEVELS);
  end

  always_ff @(posedge clk) begin
    if (phase == PHASE_SELECT) begin
      for (int unsigned n = 0; n < PARTIAL_N; n++) partial[n] <= first_nodes[n];
    end
  end

  always_ff @(posedge clk) begin
    if (phase == PHASE_CHOOSE) winner <= winner_next;
  end

  // Shift the span by the winning delta
  always_comb begin
    logic [Q-1:0] shifted;
    shifted = span;
    for (int unsigned b = 0; b < P; b++) begin
      logic [Q-1:0] stage;
      for (int unsigned d = 0; d < Q; d++) stage[d] = shifted[d^(1<<b)];
      if (winner.index[b]) shifted = stage;
    end
    span_shifted = shifted;
  end

  // Add the winner to the basis and its span
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      span        <= Q'(1);
      count       <= '0;
      added       <= 1'b0;
      added_late  <= 1'b0;
      basis_delta <= '0;
      basis_min1  <= '0;
      basis_edge  <= '0;
    end else if (flush || load) begin
      span        <= Q'(1);
      count       <= '0;
      added       <= 1'b0;
      added_late  <= 1'b0;
      basis_delta <= '0;
      basis_min1  <= '0;
      basis_edge  <= '0;
    end else begin
      added      <= (phase == PHASE_ADD) && (winner.key != SAT);
      added_late <= added;
      if (phase == PHASE_ADD && winner.key != SAT) begin
        span               <= span | span_shifted;
        count              <= count + RANK_W'(1);
        basis_delta[count] <= winner.index;
        basis_min1[count]  <= winner.key;
      end
      if (added_late) basis_edge[count-RANK_W'(1)] <= winner_edge;
    end
  end

  // Fetch the edge of the winner in two steps, because one table read is as deep as a round
  always_ff @(posedge clk) begin
    for (int unsigned group = 0; group < FETCH_GROUPS; group++) begin
      logic [P-1:0] index;
      index = P'(group << FETCH_SPLIT) | P'(winner.index[FETCH_SPLIT-1:0]);
      group_edge[group] <= (index == '0) ? '0 : snap_edge[index];
    end
  end

  assign winner_edge = group_edge[winner.index[P-1:FETCH_SPLIT]];

  // Mark the unit positions that lead a span element and place the others after the rank
  always_comb begin
    logic [RANK_W-1:0] position;
    position = count;
    for (int unsigned i = 0; i < P; i++) begin
      lead_next[i] = 1'b0;
      for (int unsigned d = 1 << i; d < (2 << i); d++) lead_next[i] = lead_next[i] | span[d];
      unit_position_next[i] = position;
      if (!lead_next[i]) position = position + RANK_W'(1);
    end
  end

  always_ff @(posedge clk) begin
    if (phase == PHASE_LEAD) begin
      lead <= lead_next;
      unit_position <= unit_position_next;
    end
  end

  // Complete the basis with the unit vectors that lead no span element
  always_comb begin
    for (int unsigned k = 0; k < P; k++) begin
      fill_rows[k].left  = basis_delta[k];
      fill_rows[k].right = P'(1 << k);
      for (int unsigned i = 0; i < P; i++) begin
        if (!lead[i] && unit_position[i] == RANK_W'(k)) fill_rows[k].left = P'(1 << i);
      end
    end
  end

  // Eliminate one column per cycle, the lowest unused row with that column as pivot
  always_comb begin
    logic found;
    row_t pivot_row;
    logic [P-1:0] pivot;
    logic [P-1:0] has_column;
    found = 1'b0;
    pivot = '0;
    pivot_row = '0;
    for (int unsigned k = 0; k < P; k++) begin
      has_column[k] = ((rows[k].left & column) != '0);
      if (!found && !pivoted[k] && has_column[k]) begin
        found = 1'b1;
        pivot[k] = 1'b1;
        pivot_row = rows[k];
      end
    end
    for (int unsigned k = 0; k < P; k++) begin
      rows_next[k] = (!pivot[k] && has_column[k]) ? rows[k] ^ pivot_row : rows[k];
    end
    pivoted_next = pivoted | pivot;
  end

  always_ff @(posedge clk) begin
    if (phase == PHASE_FILL) begin
      rows    <= fill_rows;
      pivoted <= '0;
      column  <= P'(1);
    end else if (phase == PHASE_INVERT) begin
      rows    <= rows_next;
      pivoted <= pivoted_next;
      column  <= column << 1;
    end
  end

  // Read the coordinates of each unit vector
  always_comb begin
    for (int unsigned i = 0; i < P; i++) begin
      coord[i] = '0;
      for (int unsigned k = 0; k < P; k++) begin
        if (rows[k].left[i]) coord[i] = coord[i] | rows[k].right;
      end
      if (i >= 32'(field)) coord[i] = '0;
    end
  end

  // Read the table a second time once the coordinates are known, because every second value
  // depends on the coordinates of every entry
  assign read_step = (phase == PHASE_SECOND) && (32'(step) < FETCH_GROUPS);

  // Sum the coordinates of the high delta bits, which the step number supplies
  always_comb begin
    high_coord = '0;
    for (int unsigned i = FETCH_SPLIT; i < P; i++) begin
      if (step[i-FETCH_SPLIT]) high_coord = high_coord ^ coord[i];
    end
  end

  // Register each entry with its coordinates and the elements that its edge owns
  always_ff @(posedge clk) begin
    if (read_step) begin
      for (int unsigned j = 0; j < ENTRY_N; j++) begin
        logic [P-1:0] index;
        logic [P-1:0] entry_coord;
        index = P'(32'(step) << FETCH_SPLIT) | P'(j);
        entry_coord = high_coord;
        for (int unsigned i = 0; i < FETCH_SPLIT; i++) begin
          if (((j >> i) & 1) == 1) entry_coord = entry_coord ^ coord[i];
        end
        entry_min1[j]   <= (index == '0) ? SAT : snap_min1[index];
        entry_min2[j]   <= (index == '0) ? SAT : snap_min2[index];
        entry_inside[j] <= (index == '0) ? '0 : entry_coord;
        for (int unsigned k = 0; k < P; k++) begin
          entry_own[j][k] <= (index != '0) && (snap_edge[index] == basis_edge[k]);
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      entry_valid <= 1'b0;
      part_valid  <= 1'b0;
    end else if (flush) begin
      entry_valid <= 1'b0;
      part_valid  <= 1'b0;
    end else begin
      entry_valid <= read_step;
      part_valid  <= entry_valid;
    end
  end

  // Reduce each group of four entries to its smallest value for each element
  always_ff @(posedge clk) begin
    if (entry_valid) begin
      for (int unsigned k = 0; k < P; k++) begin
        for (int unsigned g = 0; g < PART_N; g++) begin
          logic [PART_SIZE-1:0][LLR_W-1:0] values;
          for (int unsigned s = 0; s < PART_SIZE; s++) begin
            values[s] = SAT;
            if (PART_SIZE * g + s < ENTRY_N && entry_inside[PART_SIZE*g+s][k]) begin
              values[s] = entry_own[PART_SIZE*g+s][k] ?
                  entry_min2[PART_SIZE*g+s] : entry_min1[PART_SIZE*g+s];
            end
          end
          part[k][g] <= lower(lower(values[0], values[1]), lower(values[2], values[3]));
        end
      end
    end
  end

  // Keep the running minimum of each element
  always_comb begin
    for (int unsigned k = 0; k < P; k++) begin
      logic [LLR_W-1:0] step_least;
      step_least = part[k][0];
      for (int unsigned g = 1; g < PART_N; g++) step_least = lower(step_least, part[k][g]);
      second_next[k] = part_valid ? lower(second[k], step_least) : second[k];
    end
  end

  always_ff @(posedge clk) begin
    if (phase != PHASE_SECOND) second <= {P{SAT}};
    else second <= second_next;
  end

  // Assemble the check state
  always_comb begin
    result          = '0;
    result.syndrome = snap_syndrome;
    result.rank     = count;
    result.coord    = coord;
    result.min1     = basis_min1;
    for (int unsigned k = 0; k < P; k++) begin
      result.min2[k] = (k < 32'(count)) ? second_next[k] : '0;
    end
    result.edge_pos = basis_edge;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) out_valid <= 1'b0;
    else if (flush) out_valid <= 1'b0;
    else if (finish) out_valid <= 1'b1;
    else if (out_ready) out_valid <= 1'b0;
  end

  always_ff @(posedge clk) begin
    if (finish) out_state <= result;
  end

  // Basis deltas are independent at every step
  logic basis_independent;
  assign basis_independent = independent(basis_delta, count);

  // Coordinates of each basis delta select exactly that element
  function automatic logic coordinates_match(logic [P-1:0][P-1:0] deltas, logic [RANK_W-1:0] rank,
                                             logic [P-1:0][P-1:0] coords);
    logic [P-1:0] sum;
    logic ok;
    ok = 1'b1;
    for (int unsigned k = 0; k < P; k++) begin
      sum = '0;
      for (int unsigned i = 0; i < P; i++) begin
        if (deltas[k][i]) sum = sum ^ coords[i];
      end
      if (k < 32'(rank) && sum != P'(1 << k)) ok = 1'b0;
    end
    return ok;
  endfunction

  logic coordinates_valid;
  assign coordinates_valid = !finish || coordinates_match(basis_delta, count, coord);

`ifdef FORMAL
  always @(posedge clk) begin
    if (rst_n) begin
      assert (basis_independent);
      assert (coordinates_valid);
    end
  end
`endif

`ifndef SYNTHESIS

  // Elements are sorted and empty above the rank
  function automatic logic state_ordered(
      logic [RANK_W-1:0] rank, logic [P-1:0][LLR_W-1:0] min1, logic [P-1:0][LLR_W-1:0] min2,
      logic [P-1:0][EDGE_W-1:0] edge_pos, logic [nbl_pkg::FIELD_W-1:0] p);
    logic ok;
    ok = (32'(rank) <= 32'(p));
    for (int unsigned k = 0; k < P; k++) begin
      if (k < 32'(rank)) begin
        if (min1[k] > min2[k]) ok = 1'b0;
        if (min1[k] >= SAT) ok = 1'b0;
        if (k > 0 && min1[k-1] > min1[k]) ok = 1'b0;
      end else if (min1[k] != '0 || min2[k] != '0 || edge_pos[k] != '0) begin
        ok = 1'b0;
      end
    end
    return ok;
  endfunction

  assert property (@(posedge clk) disable iff (!rst_n) basis_independent)
  else $error("nbl_basis: basis deltas are dependent");

  assert property (@(posedge clk) disable iff (!rst_n) coordinates_valid)
  else $error("nbl_basis: coordinates do not invert the basis");

  assert property (@(posedge clk) disable iff (!rst_n) finish |-> state_ordered(
      result.rank, result.min1, result.min2, result.edge_pos, field
  ))
  else $error("nbl_basis: state out of order");

  assert property (@(posedge clk) disable iff (!rst_n) out_valid |-> state_ordered(
      out_state.rank, out_state.min1, out_state.min2, out_state.edge_pos, field
  ))
  else $error("nbl_basis: output state out of order");

  assert property (@(posedge clk) disable iff (!rst_n)
      phase != PHASE_IDLE |-> 32'(count) <= 32'(field))
  else $error("nbl_basis: rank above p");

  assert property (@(posedge clk) disable iff (!rst_n) phase == PHASE_SECOND |-> pivoted == '1)
  else $error("nbl_basis: completed basis is singular");

  // Second-value pass stays inside its phase and ends before the state leaves
  assert property (@(posedge clk) disable iff (!rst_n)
      (entry_valid || part_valid) |-> phase == PHASE_SECOND)
  else $error("nbl_basis: second-value pass outside its phase");
  assert property (@(posedge clk) disable iff (!rst_n) finish |-> !read_step && !entry_valid)
  else $error("nbl_basis: state taken before the second-value pass ended");

  assert property (@(posedge clk) disable iff (!rst_n)
      out_valid && !out_ready && !flush |=> out_valid && $stable(
      out_state
  ))
  else $error("nbl_basis: output changed while stalled");

  assert property (@(posedge clk) disable iff (!rst_n) in_valid && !in_ready && !flush |=> in_valid)
  else $error("nbl_basis: row offer withdrawn");

  // Count check rows whose messages span fewer than p dimensions
  int unsigned rank_below_p_hits = 0;
  rank_below_p :
  cover property (@(posedge clk) disable iff (!rst_n) finish && 32'(count) < 32'(field))
    rank_below_p_hits++;

  // Count GF(256) check rows of rank below 8
  int unsigned rank_below_8_hits = 0;
  rank_below_8 :
  cover property (@(posedge clk) disable iff (!rst_n)
      finish && 32'(field) == nbl_pkg::P_GF256 && 32'(count) < nbl_pkg::P_GF256)
    rank_below_8_hits++;
`endif

endmodule

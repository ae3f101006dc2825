// Base-matrix walk and edge orders

module nbl_code #(
    parameter nbl_pkg::cfg_t CFG = nbl_pkg::CFG_DEFAULT
) (
    clk,
    rst_n,
    slot_geom,
    slot_table,
    commit_valid,
    commit_slot,
    commit_busy,
    slot_ready,
    start,
    start_slot,
    start_max_iter,
    flush,
    p1_valid,
    p1_ready,
    p1_iter,
    p1_group_first,
    p1_group_last,
    p1_iter_last,
    p1_state_addr,
    p1_edge_addr,
    p1_edge_pos,
    p1_exponent,
    p1_start1,
    p1_count1,
    p1_start2,
    p1_count2,
    p2_valid,
    p2_ready,
    p2_iter,
    p2_group_first,
    p2_group_last,
    p2_iter_last,
    p2_state_addr,
    p2_edge_addr,
    p2_edge_pos,
    p2_exponent,
    p2_start1,
    p2_count1,
    p2_start2,
    p2_count2
);

  localparam int unsigned LANES = CFG.LANES;
  localparam int unsigned LANE_W = (LANES > 1) ? nbl_pkg::clog2(LANES) : 1;
  localparam int unsigned SLOTS = nbl_pkg::SLOTS;
  localparam int unsigned SLOT_W = nbl_pkg::SLOT_W;
  localparam int unsigned ITER_W = nbl_pkg::ITER_W;
  localparam int unsigned Z_W = nbl_pkg::Z_W;
  localparam int unsigned ROWS_MAX = nbl_pkg::ROWS_MAX;
  localparam int unsigned ROW_W = nbl_pkg::ROW_W;
  localparam int unsigned COLS_MAX = nbl_pkg::COLS_MAX;
  localparam int unsigned CIRC_MAX = nbl_pkg::CIRC_MAX;
  localparam int unsigned CIRC_W = nbl_pkg::CIRC_W;
  localparam int unsigned EDGE_W = nbl_pkg::EDGE_W;
  localparam int unsigned SYM_W = nbl_pkg::SYM_W;
  localparam int unsigned GROUPS_MAX = (nbl_pkg::Z_MAX + LANES - 1) / LANES;
  localparam int unsigned GCOUNT_W = nbl_pkg::clog2(GROUPS_MAX + 1);
  localparam int unsigned CS_WORDS = nbl_pkg::CHECK_ROWS_MAX / LANES;
  localparam int unsigned CS_ADDR_W = nbl_pkg::clog2(CS_WORDS);
  localparam int unsigned EDGE_WORDS = nbl_pkg::EDGES_MAX / LANES;
  localparam int unsigned EDGE_ADDR_W = nbl_pkg::clog2(EDGE_WORDS);
  localparam int unsigned DC_W = EDGE_W + 1;

  input logic clk;
  input logic rst_n;
  input nbl_pkg::geom_t [SLOTS-1:0] slot_geom;
  input nbl_pkg::table_t [SLOTS-1:0] slot_table;
  input logic commit_valid;
  input logic [SLOT_W-1:0] commit_slot;
  output logic commit_busy;
  output logic [SLOTS-1:0] slot_ready;
  input logic start;
  input logic [SLOT_W-1:0] start_slot;
  input logic [ITER_W-1:0] start_max_iter;
  input logic flush;

  output logic p1_valid;
  input logic p1_ready;
  output logic [ITER_W-1:0] p1_iter;
  output logic p1_group_first;
  output logic p1_group_last;
  output logic p1_iter_last;
  output logic [CS_ADDR_W-1:0] p1_state_addr;
  output logic [EDGE_ADDR_W-1:0] p1_edge_addr;
  output logic [EDGE_W-1:0] p1_edge_pos;
  output logic [5:0] p1_exponent;
  output logic [SYM_W-1:0] p1_start1;
  output logic [LANE_W:0] p1_count1;
  output logic [SYM_W-1:0] p1_start2;
  output logic [LANE_W:0] p1_count2;

  output logic p2_valid;
  input logic p2_ready;
  output logic [ITER_W-1:0] p2_iter;
  output logic p2_group_first;
  output logic p2_group_last;
  output logic p2_iter_last;
  output logic [CS_ADDR_W-1:0] p2_state_addr;
  output logic [EDGE_ADDR_W-1:0] p2_edge_addr;
  output logic [EDGE_W-1:0] p2_edge_pos;
  output logic [5:0] p2_exponent;
  output logic [SYM_W-1:0] p2_start1;
  output logic [LANE_W:0] p2_count1;
  output logic [SYM_W-1:0] p2_start2;
  output logic [LANE_W:0] p2_count2;

  typedef enum logic [2:0] {
    DERIVE_IDLE,
    DERIVE_COUNT,
    DERIVE_FILL,
    DERIVE_MATCH,
    DERIVE_ORDER_FIRST,
    DERIVE_ORDER_SECOND,
    DERIVE_WAIT
  } derive_e;

  typedef enum logic [2:0] {
    OP_COUNT,
    OP_FILL,
    OP_MATCH,
    OP_ORDER_FIRST,
    OP_ORDER_SECOND
  } op_e;

  // Derived per slot
  logic [ROWS_MAX-1:0][CIRC_W-1:0] lay_start[SLOTS];
  logic [ROWS_MAX-1:0][DC_W-1:0] lay_dc[SLOTS];
  logic [CIRC_MAX-1:0][EDGE_W-1:0] order1[SLOTS];
  logic [CIRC_MAX-1:0][EDGE_W-1:0] order2[SLOTS];

  // Derivation control
  derive_e derive_state;
  derive_e derive_next;
  logic [SLOTS-1:0] commit_pending;
  logic [SLOT_W-1:0] derive_slot;
  logic [CIRC_W-1:0] derive_entries;
  logic [3:0] derive_rows;
  logic [Z_W-1:0] derive_z;
  logic [Z_W:0] derive_last_base;
  logic [Z_W:0] derive_last_length;
  logic [ROW_W-1:0] derive_layer;
  logic [ROW_W-1:0] derive_next_layer;
  logic [CIRC_W-1:0] derive_count;
  logic [EDGE_W-1:0] derive_index;
  logic derive_issue;
  logic derive_phase_end;
  logic [CIRC_W-1:0] issue_position;
  logic [DC_W-1:0] issue_dc;
  logic [SLOT_W-1:0] pick_slot;
  logic pick_any;
  logic [GCOUNT_W-1:0] pick_groups;

  // Derivation pipeline: issue, table read, action, match result
  logic r1_valid;
  op_e r1_op;
  logic r1_end;
  logic [CIRC_W-1:0] r1_position;
  logic [CIRC_W-1:0] r1_layer_start;
  logic [EDGE_W-1:0] r1_index;
  logic r2_valid;
  op_e r2_op;
  logic r2_end;
  logic [CIRC_W-1:0] r2_position;
  logic [CIRC_W-1:0] r2_layer_start;
  logic [EDGE_W-1:0] r2_index;
  // The exponent of an entry plays no part in the orders
  /* verilator lint_off UNUSEDSIGNAL */
  nbl_pkg::entry_t r2_entry;
  /* verilator lint_on UNUSEDSIGNAL */
  logic r3_valid;
  logic r3_end;
  logic r3_present;
  logic [CIRC_W-1:0] r3_position;
  logic [CIRC_W-1:0] r3_feed_position;
  logic [Z_W-1:0] r3_last_offset;
  logic [Z_W-1:0] r3_shift;

  // Scratch shared by all derivations
  logic [COLS_MAX-1:0] present;
  logic [Z_W-1:0] col_offset[COLS_MAX];
  logic [EDGE_W-1:0] col_index[COLS_MAX];
  logic [CIRC_MAX-1:0] feeds;
  logic [CIRC_MAX-1:0] fed;
  logic [ROW_W-1:0] count_row;
  logic [EDGE_W:0] order1_fill;
  logic [EDGE_W:0] order2_fill;
  logic [Z_W+1:0] fill_sum;
  logic [Z_W:0] match_forward;
  logic [Z_W:0] match_backward;
  logic match_hit;
  logic pipe_empty;

  // Job selection
  logic [SLOT_W-1:0] job_slot;
  logic [ITER_W-1:0] job_max_iter;
  logic [Z_W-1:0] job_z;
  logic [3:0] job_rows;
  logic [GCOUNT_W-1:0] job_groups;
  logic [LANE_W:0] job_last_active;
  nbl_pkg::table_t job_table;
  logic [ROWS_MAX-1:0][CIRC_W-1:0] job_lay_start;
  logic [ROWS_MAX-1:0][DC_W-1:0] job_lay_dc;
  logic [CIRC_MAX-1:0][EDGE_W-1:0] job_order1;
  logic [CIRC_MAX-1:0][EDGE_W-1:0] job_order2;

  // Queue commits and pick the lowest pending slot
  always_comb begin
    pick_any  = 1'b0;
    pick_slot = '0;
    for (int slot = SLOTS - 1; slot >= 0; slot--) begin
      if (commit_pending[slot]) begin
        pick_any  = 1'b1;
        pick_slot = SLOT_W'(slot);
      end
    end
  end

  assign pick_groups = GCOUNT_W'((32'(slot_geom[pick_slot].z) + LANES - 1) >> LANE_W);
  assign commit_busy = (derive_state != DERIVE_IDLE) || (commit_pending != '0);

  always_comb begin
    for (int slot = 0; slot < SLOTS; slot++) begin
      slot_ready[slot] = !commit_pending[slot]
          && !((derive_state != DERIVE_IDLE) && (derive_slot == SLOT_W'(slot)));
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      commit_pending <= '0;
    end else begin
      if ((derive_state == DERIVE_IDLE) && pick_any) commit_pending[pick_slot] <= 1'b0;
      if (commit_valid) commit_pending[commit_slot] <= 1'b1;
    end
  end

  // Sequence the derivation phases
  assign issue_dc = (derive_state == DERIVE_MATCH) ? lay_dc[derive_slot][derive_next_layer]
      : lay_dc[derive_slot][derive_layer];
  assign derive_next_layer = (4'(derive_layer) == derive_rows - 4'd1) ? '0 : derive_layer + 1'b1;
  assign derive_issue = (derive_state == DERIVE_COUNT) || (derive_state == DERIVE_FILL)
      || (derive_state == DERIVE_MATCH) || (derive_state == DERIVE_ORDER_FIRST)
      || (derive_state == DERIVE_ORDER_SECOND);
  assign derive_phase_end = (derive_state == DERIVE_COUNT) ? (derive_count == derive_entries - 1'b1)
      : (DC_W'(derive_index) == issue_dc - 1'b1);
  assign pipe_empty = !r1_valid && !r2_valid && !r3_valid;

  always_comb begin
    case (derive_state)
      DERIVE_MATCH:
      issue_position = lay_start[derive_slot][derive_next_layer] + CIRC_W'(derive_index);
      DERIVE_COUNT: issue_position = derive_count;
      default: issue_position = lay_start[derive_slot][derive_layer] + CIRC_W'(derive_index);
    endcase
  end

  always_comb begin
    derive_next = derive_state;
    case (derive_state)
      DERIVE_IDLE: if (pick_any) derive_next = DERIVE_COUNT;
      DERIVE_COUNT: if (derive_phase_end) derive_next = DERIVE_WAIT;
      DERIVE_FILL: if (derive_phase_end) derive_next = DERIVE_WAIT;
      DERIVE_MATCH: if (derive_phase_end) derive_next = DERIVE_WAIT;
      DERIVE_ORDER_FIRST: if (derive_phase_end) derive_next = DERIVE_ORDER_SECOND;
      DERIVE_ORDER_SECOND: if (derive_phase_end) derive_next = DERIVE_WAIT;
      default: derive_next = DERIVE_WAIT;
    endcase
  end

  // Pass through a wait state between phases so every action has landed
  op_e wait_after;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      derive_state <= DERIVE_IDLE;
      derive_slot <= '0;
      derive_entries <= '0;
      derive_rows <= '0;
      derive_z <= '0;
      derive_last_base <= '0;
      derive_last_length <= '0;
      derive_layer <= '0;
      derive_count <= '0;
      derive_index <= '0;
      wait_after <= OP_COUNT;
    end else begin
      case (derive_state)
        DERIVE_IDLE: begin
          if (pick_any) begin
            derive_slot <= pick_slot;
            derive_entries <= slot_geom[pick_slot].entries;
            derive_rows <= slot_geom[pick_slot].rows;
            derive_z <= slot_geom[pick_slot].z;
            derive_last_base <= (Z_W + 1)'((32'(pick_groups) - 1) << LANE_W);
            derive_last_length <= (Z_W + 1)'(slot_geom[pick_slot].z)
                - (Z_W + 1)'((32'(pick_groups) - 1) << LANE_W);
            derive_count <= '0;
            derive_index <= '0;
            derive_layer <= '0;
            derive_state <= (slot_geom[pick_slot].entries == '0) ? DERIVE_IDLE : DERIVE_COUNT;
          end
        end
        DERIVE_WAIT: begin
          if (pipe_empty) begin
            derive_index <= '0;
            case (wait_after)
              OP_COUNT: derive_state <= DERIVE_FILL;
              OP_FILL:  derive_state <= DERIVE_MATCH;
              OP_MATCH: begin
                if (4'(derive_layer) == derive_rows - 4'd1) begin
                  derive_layer <= '0;
                  derive_state <= DERIVE_ORDER_FIRST;
                end else begin
                  derive_layer <= derive_layer + 1'b1;
                  derive_state <= DERIVE_FILL;
                end
              end
              default: begin
                if (4'(derive_layer) == derive_rows - 4'd1) begin
                  derive_state <= DERIVE_IDLE;
                end else begin
                  derive_layer <= derive_layer + 1'b1;
                  derive_state <= DERIVE_ORDER_FIRST;
                end
              end
            endcase
          end
        end
        default: begin
          derive_state <= derive_next;
          if (derive_state == DERIVE_COUNT) derive_count <= derive_count + 1'b1;
          if (derive_phase_end) derive_index <= '0;
          else derive_index <= derive_index + 1'b1;
          case (derive_state)
            DERIVE_COUNT: wait_after <= OP_COUNT;
            DERIVE_FILL: wait_after <= OP_FILL;
            DERIVE_MATCH: wait_after <= OP_MATCH;
            default: wait_after <= OP_ORDER_SECOND;
          endcase
        end
      endcase
    end
  end

  // Issue one table position per cycle
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      r1_valid <= 1'b0;
      r2_valid <= 1'b0;
      r3_valid <= 1'b0;
    end else begin
      r1_valid <= derive_issue;
      r2_valid <= r1_valid;
      r3_valid <= r2_valid && (r2_op == OP_MATCH);
    end
  end

  always_ff @(posedge clk) begin
    case (derive_state)
      DERIVE_COUNT: r1_op <= OP_COUNT;
      DERIVE_FILL: r1_op <= OP_FILL;
      DERIVE_MATCH: r1_op <= OP_MATCH;
      DERIVE_ORDER_FIRST: r1_op <= OP_ORDER_FIRST;
      default: r1_op <= OP_ORDER_SECOND;
    endcase
    r1_end <= derive_phase_end;
    r1_position <= issue_position;
    r1_layer_start <= lay_start[derive_slot][derive_layer];
    r1_index <= derive_index;
    r2_op <= r1_op;
    r2_end <= r1_end;
    r2_position <= r1_position;
    r2_layer_start <= r1_layer_start;
    r2_index <= r1_index;
    r2_entry <= slot_table[derive_slot][r1_position];
  end

  // Count entries per row
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) count_row <= '0;
    else if (r2_valid && (r2_op == OP_COUNT)) count_row <= r2_entry.row;
  end

  always_ff @(posedge clk) begin
    if (r2_valid && (r2_op == OP_COUNT)) begin
      if ((r2_position == '0) || (r2_entry.row != count_row)) begin
        lay_start[derive_slot][r2_entry.row] <= r2_position;
        lay_dc[derive_slot][r2_entry.row] <= DC_W'(1);
      end else begin
        lay_dc[derive_slot][r2_entry.row] <= lay_dc[derive_slot][r2_entry.row] + 1'b1;
      end
    end
  end

  // Record the columns of layer L with the offset of their last group
  assign fill_sum = (Z_W + 2)'(derive_last_base) + (Z_W + 2)'(r2_entry.shift);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      present <= '0;
    end else begin
      if (r2_valid && (r2_op == OP_FILL)) present[r2_entry.column] <= 1'b1;
      if (r3_valid && r3_end) present <= '0;
    end
  end

  always_ff @(posedge clk) begin
    if (r2_valid && (r2_op == OP_FILL)) begin
      col_offset[r2_entry.column] <= (fill_sum >= (Z_W + 2)'(derive_z))
          ? Z_W'(fill_sum - (Z_W + 2)'(derive_z)) : Z_W'(fill_sum);
      col_index[r2_entry.column] <= r2_index;
    end
  end

  // Match the columns of layer L+1 against them
  always_ff @(posedge clk) begin
    r3_end <= r2_end;
    r3_present <= present[r2_entry.column];
    r3_position <= r2_position;
    r3_feed_position <= r2_layer_start + CIRC_W'(col_index[r2_entry.column]);
    r3_last_offset <= col_offset[r2_entry.column];
    r3_shift <= r2_entry.shift;
  end

  // Find whether the last group of L and group 0 of L+1 share a symbol
  assign match_forward = (r3_shift >= r3_last_offset) ? (Z_W + 1)'(r3_shift - r3_last_offset)
      : (Z_W + 1)'(r3_shift) + (Z_W + 1)'(derive_z) - (Z_W + 1)'(r3_last_offset);
  assign match_backward = (r3_last_offset >= r3_shift) ? (Z_W + 1)'(r3_last_offset - r3_shift)
      : (Z_W + 1)'(r3_last_offset) + (Z_W + 1)'(derive_z) - (Z_W + 1)'(r3_shift);
  assign match_hit = r3_present && ((match_forward < derive_last_length)
      || (match_backward < (Z_W + 1)'(LANES)));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      feeds <= '0;
      fed   <= '0;
    end else begin
      if (r2_valid && (r2_op == OP_COUNT)) feeds[r2_position] <= 1'b0;
      if (r3_valid) begin
        fed[r3_position] <= match_hit;
        if (match_hit) feeds[r3_feed_position] <= 1'b1;
      end
    end
  end

  // Write both orders: phase 2 feeding columns first, phase 1 fed columns last
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      order1_fill <= '0;
      order2_fill <= '0;
    end else if (r2_valid && (r2_op == OP_ORDER_FIRST) && (r2_index == '0)) begin
      order1_fill <= (EDGE_W + 1)'(!fed[r2_position]);
      order2_fill <= (EDGE_W + 1)'(feeds[r2_position]);
    end else if (r2_valid && (r2_op == OP_ORDER_FIRST)) begin
      order1_fill <= order1_fill + (EDGE_W + 1)'(!fed[r2_position]);
      order2_fill <= order2_fill + (EDGE_W + 1)'(feeds[r2_position]);
    end else if (r2_valid && (r2_op == OP_ORDER_SECOND)) begin
      order1_fill <= order1_fill + (EDGE_W + 1)'(fed[r2_position]);
      order2_fill <= order2_fill + (EDGE_W + 1)'(!feeds[r2_position]);
    end
  end

  logic [EDGE_W-1:0] order1_at;
  logic [EDGE_W-1:0] order2_at;
  logic order1_take;
  logic order2_take;

  always_comb begin
    order1_at   = (r2_index == '0 && r2_op == OP_ORDER_FIRST) ? '0 : EDGE_W'(order1_fill);
    order2_at   = (r2_index == '0 && r2_op == OP_ORDER_FIRST) ? '0 : EDGE_W'(order2_fill);
    order1_take = (r2_op == OP_ORDER_FIRST) ? !fed[r2_position] : fed[r2_position];
    order2_take = (r2_op == OP_ORDER_FIRST) ? feeds[r2_position] : !feeds[r2_position];
  end

  always_ff @(posedge clk) begin
    if (r2_valid && ((r2_op == OP_ORDER_FIRST) || (r2_op == OP_ORDER_SECOND))) begin
      if (order1_take) order1[derive_slot][r2_layer_start+CIRC_W'(order1_at)] <= r2_index;
      if (order2_take) order2[derive_slot][r2_layer_start+CIRC_W'(order2_at)] <= r2_index;
    end
  end

  // Latch the job's slot and geometry
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      job_slot <= '0;
      job_max_iter <= '0;
      job_z <= '0;
      job_rows <= '0;
      job_groups <= '0;
      job_last_active <= '0;
    end else if (start) begin
      job_slot <= start_slot;
      job_max_iter <= start_max_iter;
      job_z <= slot_geom[start_slot].z;
      job_rows <= slot_geom[start_slot].rows;
      job_groups <= GCOUNT_W'((32'(slot_geom[start_slot].z) + LANES - 1) >> LANE_W);
      job_last_active <= (LANE_W + 1)'(32'(slot_geom[start_slot].z)
          - (((32'(slot_geom[start_slot].z) + LANES - 1) >> LANE_W) - 1) * LANES);
    end
  end

  assign job_table = slot_table[job_slot];
  assign job_lay_start = lay_start[job_slot];
  assign job_lay_dc = lay_dc[job_slot];
  assign job_order1 = order1[job_slot];
  assign job_order2 = order2[job_slot];

  // Walk both streams
  nbl_code_walk #(
      .CFG(CFG)
  ) u_walk1 (
      .clk            (clk),
      .rst_n          (rst_n),
      .start          (start),
      .flush          (flush),
      .max_iter       (start ? start_max_iter : job_max_iter),
      .z              (job_z),
      .rows           (job_rows),
      .groups         (job_groups),
      .last_active    (job_last_active),
      .lay_start      (job_lay_start),
      .lay_dc         (job_lay_dc),
      .order          (job_order1),
      .table_entries  (job_table),
      .out_valid      (p1_valid),
      .out_ready      (p1_ready),
      .out_iter       (p1_iter),
      .out_group_first(p1_group_first),
      .out_group_last (p1_group_last),
      .out_iter_last  (p1_iter_last),
      .out_state_addr (p1_state_addr),
      .out_edge_addr  (p1_edge_addr),
      .out_edge_pos   (p1_edge_pos),
      .out_exponent   (p1_exponent),
      .out_start1     (p1_start1),
      .out_count1     (p1_count1),
      .out_start2     (p1_start2),
      .out_count2     (p1_count2)
  );

  nbl_code_walk #(
      .CFG(CFG)
  ) u_walk2 (
      .clk            (clk),
      .rst_n          (rst_n),
      .start          (start),
      .flush          (flush),
      .max_iter       (start ? start_max_iter : job_max_iter),
      .z              (job_z),
      .rows           (job_rows),
      .groups         (job_groups),
      .last_active    (job_last_active),
      .lay_start      (job_lay_start),
      .lay_dc         (job_lay_dc),
      .order          (job_order2),
      .table_entries  (job_table),
      .out_valid      (p2_valid),
      .out_ready      (p2_ready),
      .out_iter       (p2_iter),
      .out_group_first(p2_group_first),
      .out_group_last (p2_group_last),
      .out_iter_last  (p2_iter_last),
      .out_state_addr (p2_state_addr),
      .out_edge_addr  (p2_edge_addr),
      .out_edge_pos   (p2_edge_pos),
      .out_exponent   (p2_exponent),
      .out_start1     (p2_start1),
      .out_count1     (p2_count1),
      .out_start2     (p2_start2),
      .out_count2     (p2_count2)
  );

`ifndef SYNTHESIS
  logic job_active;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) job_active <= 1'b0;
    else if (start) job_active <= 1'b1;
    else if (flush) job_active <= 1'b0;
  end

  // Never replace the code of the running job
  assert property (@(posedge clk) disable iff (!rst_n)
      commit_valid && job_active |-> commit_slot != job_slot)
  else $error("nbl_code: commit into slot %0d while a job decodes with it", commit_slot);

  // Start only on a derived slot
  assert property (@(posedge clk) disable iff (!rst_n) start |-> slot_ready[start_slot])
  else $error("nbl_code: job started on slot %0d while its orders are derived", start_slot);

  // Keep the table sorted by row
  assert property (@(posedge clk) disable iff (!rst_n)
      r2_valid && (r2_op == OP_COUNT) && (r2_position != '0) |-> r2_entry.row >= count_row)
  else $error("nbl_code: slot %0d table not sorted by row", derive_slot);

  // Never overrun a row while writing an order
  assert property (@(posedge clk) disable iff (!rst_n)
      r2_valid && (r2_op == OP_ORDER_SECOND) && r2_end |-> 32'(order1_fill) + 32'(order1_take)
      == 32'(r2_index) + 1 && 32'(order2_fill) + 32'(order2_take) == 32'(r2_index) + 1)
  else $error("nbl_code: order of layer %0d incomplete", derive_layer);

  // Start the next derivation step only on a drained pipeline
  assert property (@(posedge clk) disable iff (!rst_n)
      (derive_state == DERIVE_WAIT) && pipe_empty |-> !r1_valid && !r2_valid && !r3_valid)
  else $error("nbl_code: derivation step started with entries in flight");

  // Count block columns found in consecutive layers
  int unsigned column_in_consecutive_layers_hits = 0;
  column_in_consecutive_layers :
  cover property (@(posedge clk) disable iff (!rst_n) r3_valid && r3_present)
    column_in_consecutive_layers_hits++;
`endif

endmodule

// Base-matrix walk and edge orders

module nbl_code #(
    parameter nbl_pkg::cfg_t CFG = nbl_pkg::CFG_DEFAULT
) (
    clk,
    rst_n,
    slot_geom,
    commit_valid,
    commit_slot,
    commit_busy,
    slot_ready,
    start,
    start_slot,
    start_max_iter,
    flush,
    table_req_valid,
    table_req_slot,
    table_req_index,
    table_rsp_valid,
    table_rsp_entry,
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
  localparam int unsigned ACTIVE_W = LANE_W + 1;
  localparam int unsigned SLOTS = nbl_pkg::SLOTS;
  localparam int unsigned BUILT_SLOTS = CFG.SLOTS;
  localparam int unsigned ENTRIES = CFG.SLOT_ENTRIES;
  localparam int unsigned SLOT_W = nbl_pkg::SLOT_W;
  localparam int unsigned ITER_W = nbl_pkg::ITER_W;
  localparam int unsigned Z_W = nbl_pkg::Z_W;
  localparam int unsigned ROWS_MAX = nbl_pkg::ROWS_MAX;
  localparam int unsigned ROW_W = nbl_pkg::ROW_W;
  localparam int unsigned ROW_COUNT_W = nbl_pkg::ROW_COUNT_W;
  localparam int unsigned COLS_MAX = nbl_pkg::COLS_MAX;
  localparam int unsigned CIRC_W = nbl_pkg::CIRC_W;
  localparam int unsigned EXP_W = nbl_pkg::EXP_W;
  localparam int unsigned EDGE_W = nbl_pkg::EDGE_W;
  localparam int unsigned SYM_W = nbl_pkg::SYM_W;
  localparam int unsigned GROUPS_MAX = (nbl_pkg::Z_MAX + LANES - 1) / LANES;
  localparam int unsigned GCOUNT_W = nbl_pkg::clog2(GROUPS_MAX + 1);
  localparam int unsigned CS_WORDS = nbl_pkg::CHECK_ROWS_MAX / LANES;
  localparam int unsigned CS_ADDR_W = nbl_pkg::clog2(CS_WORDS);
  localparam int unsigned EDGE_WORDS = nbl_pkg::EDGES_MAX / LANES;
  localparam int unsigned EDGE_ADDR_W = nbl_pkg::clog2(EDGE_WORDS);
  localparam int unsigned DC_W = EDGE_W + 1;
  localparam int unsigned DERIVE_W = 3;
  localparam int unsigned OP_W = 2;
  localparam int unsigned READERS = 3;
  localparam int unsigned BUILT_SLOT_W = (BUILT_SLOTS > 1) ? nbl_pkg::clog2(BUILT_SLOTS) : 1;
  localparam int unsigned POS_W = (ENTRIES > 1) ? nbl_pkg::clog2(ENTRIES) : 1;

  input logic clk;
  input logic rst_n;
  input nbl_pkg::geom_t [SLOTS-1:0] slot_geom;
  input logic commit_valid;
  input logic [SLOT_W-1:0] commit_slot;
  output logic commit_busy;
  output logic [SLOTS-1:0] slot_ready;
  input logic start;
  input logic [SLOT_W-1:0] start_slot;
  input logic [ITER_W-1:0] start_max_iter;
  input logic flush;

  output logic table_req_valid;
  output logic [SLOT_W-1:0] table_req_slot;
  output logic [CIRC_W-1:0] table_req_index;
  input logic table_rsp_valid;
  input nbl_pkg::entry_t table_rsp_entry;

  output logic p1_valid;
  input logic p1_ready;
  output logic [ITER_W-1:0] p1_iter;
  output logic p1_group_first;
  output logic p1_group_last;
  output logic p1_iter_last;
  output logic [CS_ADDR_W-1:0] p1_state_addr;
  output logic [EDGE_ADDR_W-1:0] p1_edge_addr;
  output logic [EDGE_W-1:0] p1_edge_pos;
  output logic [EXP_W-1:0] p1_exponent;
  output logic [SYM_W-1:0] p1_start1;
  output logic [ACTIVE_W-1:0] p1_count1;
  output logic [SYM_W-1:0] p1_start2;
  output logic [ACTIVE_W-1:0] p1_count2;

  output logic p2_valid;
  input logic p2_ready;
  output logic [ITER_W-1:0] p2_iter;
  output logic p2_group_first;
  output logic p2_group_last;
  output logic p2_iter_last;
  output logic [CS_ADDR_W-1:0] p2_state_addr;
  output logic [EDGE_ADDR_W-1:0] p2_edge_addr;
  output logic [EDGE_W-1:0] p2_edge_pos;
  output logic [EXP_W-1:0] p2_exponent;
  output logic [SYM_W-1:0] p2_start1;
  output logic [ACTIVE_W-1:0] p2_count1;
  output logic [SYM_W-1:0] p2_start2;
  output logic [ACTIVE_W-1:0] p2_count2;

  typedef enum logic [DERIVE_W-1:0] {
    DERIVE_IDLE,
    DERIVE_COUNT,
    DERIVE_FILL,
    DERIVE_MATCH,
    DERIVE_WAIT
  } derive_e;

  typedef enum logic [OP_W-1:0] {
    OP_COUNT,
    OP_FILL,
    OP_MATCH
  } op_e;

  // Derived per slot: the layer table and the order bits of each entry
  logic [ROWS_MAX-1:0][CIRC_W-1:0] lay_start[BUILT_SLOTS];
  logic [ROWS_MAX-1:0][DC_W-1:0] lay_dc[BUILT_SLOTS];
  logic [ENTRIES-1:0] fed[BUILT_SLOTS];
  logic [ENTRIES-1:0] feeds[BUILT_SLOTS];

  // Derivation control
  derive_e derive_state;
  logic [SLOTS-1:0] commit_pending;
  logic [SLOT_W-1:0] derive_slot;
  logic [CIRC_W-1:0] derive_entries;
  logic [ROW_COUNT_W-1:0] derive_rows;
  logic [Z_W-1:0] derive_z;
  logic [Z_W:0] derive_last_base;
  logic [Z_W:0] derive_last_length;
  logic [ROW_W-1:0] derive_layer;
  logic [ROW_W-1:0] derive_next_layer;
  logic [CIRC_W-1:0] derive_count;
  logic [EDGE_W-1:0] derive_index;
  logic derive_issue;
  logic derive_go;
  logic derive_phase_end;
  logic [CIRC_W-1:0] issue_position;
  logic [DC_W-1:0] issue_dc;
  logic [SLOT_W-1:0] pick_slot;
  logic pick_any;
  logic [GCOUNT_W-1:0] pick_groups;

  // Derivation pipeline: request, port address, entry, match result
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
  logic [POS_W-1:0] r3_position;
  logic [POS_W-1:0] r3_feed_position;
  logic [Z_W-1:0] r3_last_offset;
  logic [Z_W-1:0] r3_shift;

  // Scratch shared by all derivations
  logic [COLS_MAX-1:0] present;
  logic [Z_W-1:0] col_offset[COLS_MAX];
  logic [EDGE_W-1:0] col_index[COLS_MAX];
  logic [ROW_W-1:0] count_row;
  logic [Z_W+1:0] fill_sum;
  logic [Z_W:0] match_forward;
  logic [Z_W:0] match_backward;
  logic match_hit;
  logic pipe_empty;

  // Slot indices inside the built slots
  logic [BUILT_SLOT_W-1:0] derive_built;
  logic [BUILT_SLOT_W-1:0] job_built;

  // Job selection
  logic [SLOT_W-1:0] job_slot;
  logic [ITER_W-1:0] job_max_iter;
  logic [Z_W-1:0] job_z;
  logic [ROW_COUNT_W-1:0] job_rows;
  logic [GCOUNT_W-1:0] job_groups;
  logic [ACTIVE_W-1:0] job_last_active;
  logic [ROWS_MAX-1:0][CIRC_W-1:0] job_lay_start;
  logic [ROWS_MAX-1:0][DC_W-1:0] job_lay_dc;
  logic [ENTRIES-1:0] job_late1;
  logic [ENTRIES-1:0] job_late2;

  // Code port requests of the streams
  logic w1_req_valid;
  logic w1_req_grant;
  logic [CIRC_W-1:0] w1_req_index;
  logic w2_req_valid;
  logic w2_req_grant;
  logic [CIRC_W-1:0] w2_req_index;

  // Queue commits and pick the lowest pending slot
  always_comb begin
    pick_any  = 1'b0;
    pick_slot = '0;
    for (int slot = BUILT_SLOTS - 1; slot >= 0; slot--) begin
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
      slot_ready[slot] = (slot < BUILT_SLOTS) && !commit_pending[slot]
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

  // Share the code port: stream 1, then stream 2, then the derivation
  assign w1_req_grant = w1_req_valid;
  assign w2_req_grant = w2_req_valid && !w1_req_valid;
  assign derive_go = derive_issue && !w1_req_valid && !w2_req_valid;
  assign table_req_valid = w1_req_valid || w2_req_valid || derive_issue;
  assign table_req_slot = (w1_req_valid || w2_req_valid) ? job_slot : derive_slot;
  assign table_req_index = w1_req_valid ? w1_req_index
      : (w2_req_valid ? w2_req_index : issue_position);

  // Sequence the derivation phases
  assign derive_built = BUILT_SLOT_W'(derive_slot);
  assign issue_dc = (derive_state == DERIVE_MATCH) ? lay_dc[derive_built][derive_next_layer]
      : lay_dc[derive_built][derive_layer];
  assign derive_next_layer = (ROW_COUNT_W'(derive_layer) == derive_rows - 1'b1) ? '0 : derive_layer + 1'b1;
  assign derive_issue = (derive_state == DERIVE_COUNT) || (derive_state == DERIVE_FILL)
      || (derive_state == DERIVE_MATCH);
  assign derive_phase_end = (derive_state == DERIVE_COUNT) ? (derive_count == derive_entries - 1'b1)
      : (DC_W'(derive_index) == issue_dc - 1'b1);
  assign pipe_empty = !r1_valid && !r2_valid && !r3_valid;

  always_comb begin
    case (derive_state)
      DERIVE_MATCH:
      issue_position = lay_start[derive_built][derive_next_layer] + CIRC_W'(derive_index);
      DERIVE_COUNT: issue_position = derive_count;
      default: issue_position = lay_start[derive_built][derive_layer] + CIRC_W'(derive_index);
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
              default: begin
                if (ROW_COUNT_W'(derive_layer) == derive_rows - 1'b1) begin
                  derive_layer <= '0;
                  derive_state <= DERIVE_IDLE;
                end else begin
                  derive_layer <= derive_layer + 1'b1;
                  derive_state <= DERIVE_FILL;
                end
              end
            endcase
          end
        end
        default: begin
          if (derive_go) begin
            if (derive_phase_end) derive_state <= DERIVE_WAIT;
            if (derive_state == DERIVE_COUNT) derive_count <= derive_count + 1'b1;
            if (derive_phase_end) derive_index <= '0;
            else derive_index <= derive_index + 1'b1;
            case (derive_state)
              DERIVE_COUNT: wait_after <= OP_COUNT;
              DERIVE_FILL: wait_after <= OP_FILL;
              default: wait_after <= OP_MATCH;
            endcase
          end
        end
      endcase
    end
  end

  // Issue one table position per granted cycle
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      r1_valid <= 1'b0;
      r2_valid <= 1'b0;
      r3_valid <= 1'b0;
    end else begin
      r1_valid <= derive_go;
      r2_valid <= r1_valid;
      r3_valid <= r2_valid && (r2_op == OP_MATCH);
    end
  end

  always_ff @(posedge clk) begin
    case (derive_state)
      DERIVE_COUNT: r1_op <= OP_COUNT;
      DERIVE_FILL: r1_op <= OP_FILL;
      default: r1_op <= OP_MATCH;
    endcase
    r1_end <= derive_phase_end;
    r1_position <= issue_position;
    r1_layer_start <= lay_start[derive_built][derive_layer];
    r1_index <= derive_index;
    r2_op <= r1_op;
    r2_end <= r1_end;
    r2_position <= r1_position;
    r2_layer_start <= r1_layer_start;
    r2_index <= r1_index;
  end

  // Take the entry from the code port, two cycles after its request
  assign r2_entry = table_rsp_entry;

  // Count entries per row
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) count_row <= '0;
    else if (r2_valid && (r2_op == OP_COUNT)) count_row <= r2_entry.row;
  end

  always_ff @(posedge clk) begin
    if (r2_valid && (r2_op == OP_COUNT)) begin
      if ((r2_position == '0) || (r2_entry.row != count_row)) begin
        lay_start[derive_built][r2_entry.row] <= r2_position;
        lay_dc[derive_built][r2_entry.row] <= DC_W'(1);
      end else begin
        lay_dc[derive_built][r2_entry.row] <= lay_dc[derive_built][r2_entry.row] + 1'b1;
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
    r3_position <= POS_W'(r2_position);
    r3_feed_position <= POS_W'(r2_layer_start + CIRC_W'(col_index[r2_entry.column]));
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

  // Mark the fed entries of L+1 and the feeding entries of L. Stream 1 puts fed entries last,
  // stream 2 puts feeding entries first, and each part keeps table order.
  always_ff @(posedge clk) begin
    if (r2_valid && (r2_op == OP_COUNT)) feeds[derive_built][POS_W'(r2_position)] <= 1'b0;
    if (r3_valid) begin
      fed[derive_built][r3_position] <= match_hit;
      if (match_hit) feeds[derive_built][r3_feed_position] <= 1'b1;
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
      job_last_active <= ACTIVE_W'(32'(slot_geom[start_slot].z)
          - (((32'(slot_geom[start_slot].z) + LANES - 1) >> LANE_W) - 1) * LANES);
    end
  end

  assign job_built = BUILT_SLOT_W'(job_slot);
  assign job_lay_start = lay_start[job_built];
  assign job_lay_dc = lay_dc[job_built];
  assign job_late1 = fed[job_built];
  assign job_late2 = ~feeds[job_built];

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
      .late           (job_late1),
      .req_valid      (w1_req_valid),
      .req_grant      (w1_req_grant),
      .req_index      (w1_req_index),
      .rsp_valid      (table_rsp_valid),
      .rsp_entry      (table_rsp_entry),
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
      .late           (job_late2),
      .req_valid      (w2_req_valid),
      .req_grant      (w2_req_grant),
      .req_index      (w2_req_index),
      .rsp_valid      (table_rsp_valid),
      .rsp_entry      (table_rsp_entry),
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
  logic [ROW_W-1:0] r1_row;
  logic [ROW_W-1:0] r2_row;
  logic [READERS-1:0] grant1;
  logic [READERS-1:0] grant2;
  int unsigned derive_wait;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) job_active <= 1'b0;
    else if (start) job_active <= 1'b1;
    else if (flush) job_active <= 1'b0;
  end

  // Track the row that a fill or match request expects, and how long a derivation request waits
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      derive_wait <= 0;
      grant1 <= '0;
      grant2 <= '0;
    end else begin
      r1_row <= (derive_state == DERIVE_MATCH) ? derive_next_layer : derive_layer;
      r2_row <= r1_row;
      grant1 <= {w1_req_grant, w2_req_grant, derive_go};
      grant2 <= grant1;
      derive_wait <= (derive_issue && !derive_go) ? derive_wait + 1 : 0;
    end
  end

  // Never replace the code of the running job
  assert property (@(posedge clk) disable iff (!rst_n)
      commit_valid && job_active |-> commit_slot != job_slot)
  else $error("nbl_code: commit into slot %0d while a job decodes with it", commit_slot);
  assert property (@(posedge clk) disable iff (!rst_n)
      (derive_state != DERIVE_IDLE) && job_active |-> derive_slot != job_slot)
  else $error("nbl_code: orders of slot %0d derived while a job walks them", derive_slot);
  assert property (@(posedge clk) disable iff (!rst_n) commit_valid |-> 32'(commit_slot) < BUILT_SLOTS)
  else $error("nbl_code: commit into slot %0d, which is not built", commit_slot);

  // Start only on a derived slot
  assert property (@(posedge clk) disable iff (!rst_n) start |-> slot_ready[start_slot])
  else $error("nbl_code: job started on slot %0d while its orders are derived", start_slot);

  // Grant one request a cycle and never starve the derivation past both streams' credits
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      {w1_req_grant, w2_req_grant, derive_go}
  ))
  else $error("nbl_code: two code port requests granted at once");
  assert property (@(posedge clk) disable iff (!rst_n)
      table_req_valid |-> (w1_req_grant || w2_req_grant || derive_go))
  else $error("nbl_code: code port request without a grant");
  assert property (@(posedge clk) disable iff (!rst_n) derive_wait <= 4)
  else $error("nbl_code: derivation waited %0d cycles for the code port", derive_wait);

  // Keep a derivation request until it is granted
  assert property (@(posedge clk) disable iff (!rst_n)
      derive_issue && !derive_go |=> derive_issue && $stable(
      issue_position
  ) && $stable(
      derive_slot
  ))
  else $error("nbl_code: derivation request dropped before its grant");

  // Take only the responses of derivation requests, with the row they asked for
  assert property (@(posedge clk) disable iff (!rst_n) r2_valid |-> table_rsp_valid)
  else $error("nbl_code: derivation response missing");
  assert property (@(posedge clk) disable iff (!rst_n)
      r2_valid && (r2_op != OP_COUNT) |-> r2_entry.row == r2_row)
  else $error("nbl_code: entry of row %0d given to a request for row %0d", r2_entry.row, r2_row);
  assert property (@(posedge clk) disable iff (!rst_n) r2_valid == grant2[0])
  else $error("nbl_code: derivation took a response of a stream");
  assert property (@(posedge clk) disable iff (!rst_n) table_rsp_valid == (grant2 != '0))
  else $error("nbl_code: code port response without a grant");

  // Keep the table sorted by row
  assert property (@(posedge clk) disable iff (!rst_n)
      r2_valid && (r2_op == OP_COUNT) && (r2_position != '0) |-> r2_entry.row >= count_row)
  else $error("nbl_code: slot %0d table not sorted by row", derive_slot);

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

// Code slots and commit

module nbl_host_slots #(
    parameter nbl_pkg::cfg_t CFG = nbl_pkg::CFG_DEFAULT
) (
    input  logic                                                      clk,
    input  logic                                                      rst_n,
    input  logic                                                      code_geom_we,
    input  logic                                                      code_entries_we,
    input  logic                                                      code_index_we,
    input  logic                                                      code_data_we,
    input  logic                                                      code_commit_we,
    // Unlisted register bits are ignored
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic            [ nbl_pkg::REG_W-1:0]                     code_wdata,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic            [nbl_pkg::RING_W-1:0]                     sq_tail,
    input  logic            [nbl_pkg::RING_W-1:0]                     sq_head,
    input  logic                                                      fetch_idle,
    input  logic            [ nbl_pkg::SLOTS-1:0]                     slot_in_use,
    output logic                                                      commit_hold,
    output logic                                                      load_busy,
    output logic                                                      load_event,
    output logic            [ nbl_pkg::REG_W-1:0]                     load_status_word,
    output logic            [ nbl_pkg::REG_W-1:0]                     code_geom_word,
    output logic            [ nbl_pkg::REG_W-1:0]                     code_entries_word,
    output logic            [ nbl_pkg::REG_W-1:0]                     code_index_word,
    output logic            [ nbl_pkg::REG_W-1:0]                     code_data_word,
    output logic            [ nbl_pkg::SLOTS-1:0][nbl_pkg::REG_W-1:0] slot_geom_word,
    output nbl_pkg::geom_t  [ nbl_pkg::SLOTS-1:0]                     slot_geom,
    output logic                                                      table_wr_valid,
    output logic            [nbl_pkg::SLOT_W-1:0]                     table_wr_slot,
    output logic            [nbl_pkg::CIRC_W-1:0]                     table_wr_index,
    output nbl_pkg::entry_t                                           table_wr_entry,
    output logic                                                      commit_valid,
    output logic            [nbl_pkg::SLOT_W-1:0]                     commit_slot,
    input  logic                                                      commit_busy
);

  import nbl_pkg::SLOTS;
  import nbl_pkg::SLOT_W;
  import nbl_pkg::Z_W;
  import nbl_pkg::ROW_W;
  import nbl_pkg::ROWS_MAX;
  import nbl_pkg::ROW_COUNT_W;
  import nbl_pkg::COL_W;
  import nbl_pkg::COLS_MAX;
  import nbl_pkg::COL_COUNT_W;
  import nbl_pkg::CIRC_W;
  import nbl_pkg::EXP_W;
  import nbl_pkg::FIELD_W;
  import nbl_pkg::N_MAX;
  import nbl_pkg::CHECK_ROWS_MAX;
  import nbl_pkg::EDGES_MAX;
  import nbl_pkg::REG_W;
  import nbl_pkg::RING_W;
  import nbl_pkg::entry_t;

  localparam int unsigned LANES = CFG.LANES;
  localparam int unsigned BUILT_SLOTS = CFG.SLOTS;
  localparam int unsigned ENTRIES = CFG.SLOT_ENTRIES;
  localparam int unsigned GROUP_W = Z_W + 1;
  // Products of the register fields, wide enough for any value written
  localparam int unsigned LENGTH_W = COL_COUNT_W + Z_W;
  localparam int unsigned CHECK_W = ROW_COUNT_W + GROUP_W;
  localparam int unsigned EDGE_COUNT_W = CIRC_W + GROUP_W;
  localparam int unsigned STATE_W = 4;
  localparam int unsigned RESULT_W = 2;
  localparam int unsigned REASON_W = 4;

  // Register fields, as bit positions of the register words
  localparam int unsigned GEOM_P_LSB = 0;
  localparam int unsigned GEOM_P_W = 4;
  localparam int unsigned GEOM_Z_LSB = 8;
  localparam int unsigned GEOM_ROWS_LSB = 16;
  localparam int unsigned GEOM_COLS_LSB = 24;
  localparam int unsigned GEOM_VALID_BIT = 31;
  localparam int unsigned DATA_SHIFT_LSB = 0;
  localparam int unsigned DATA_EXP_LSB = 8;
  localparam int unsigned DATA_EXP_W = 8;
  localparam int unsigned DATA_EXP_SATURATED = 63;
  localparam int unsigned DATA_COL_LSB = 16;
  localparam int unsigned DATA_ROW_LSB = 24;
  localparam int unsigned LOAD_STATE_LSB = 0;
  localparam int unsigned LOAD_REASON_LSB = 4;
  localparam int unsigned LOAD_SLOT_LSB = 8;
  localparam int unsigned LOAD_INDEX_LSB = 16;

  typedef enum logic [STATE_W-1:0] {
    LOAD_IDLE,
    LOAD_WAIT,
    LOAD_CHECK,
    LOAD_SIZE,
    LOAD_LIMIT,
    LOAD_SCAN,
    LOAD_FINISH,
    LOAD_COPY,
    LOAD_ACTIVATE,
    LOAD_SETTLE,
    LOAD_CORE
  } load_state_e;

  typedef enum logic [RESULT_W-1:0] {
    RESULT_IDLE = 2'd0,
    RESULT_BUSY = 2'd1,
    RESULT_OK = 2'd2,
    RESULT_BAD_CODE = 2'd3
  } result_e;

  typedef enum logic [REASON_W-1:0] {
    REASON_NONE = 4'd0,
    REASON_SLOT_IN_USE = 4'd1,
    REASON_FIELD = 4'd2,
    REASON_CIRCULANT = 4'd3,
    REASON_SHAPE = 4'd4,
    REASON_LENGTH = 4'd5,
    REASON_ENTRIES = 4'd6,
    REASON_CHECK_ROWS = 4'd7,
    REASON_EDGES = 4'd8,
    REASON_RANGE = 4'd9,
    REASON_ORDER = 4'd10,
    REASON_DUPLICATE = 4'd11,
    REASON_PARITY = 4'd12,
    REASON_DIAGONAL = 4'd13,
    REASON_SLOT = 4'd14
  } reason_e;

  // Geometry as written to CODE_GEOM, with every bit of P
  typedef struct packed {
    logic [GEOM_P_W-1:0]    p;
    logic [Z_W-1:0]         z;
    logic [ROW_COUNT_W-1:0] rows;
    logic [COL_COUNT_W-1:0] cols;
    logic [CIRC_W-1:0]      entries;
  } code_geom_t;

  // Shadow table
  code_geom_t                     shadow_geom;
  entry_t      [     ENTRIES-1:0] shadow_table;
  logic        [      CIRC_W-1:0] code_index;
  logic        [       EXP_W-1:0] data_exponent;

  // Commit
  load_state_e                    state;
  result_e                        result;
  reason_e                        reason;
  logic        [      CIRC_W-1:0] fail_index;
  logic        [      SLOT_W-1:0] target_slot;
  logic        [      RING_W-1:0] sampled_tail;
  logic                           target_in_use;

  // Geometry checks
  logic        [     GROUP_W-1:0] z_rounded;
  logic        [ COL_COUNT_W-1:0] info_cols;
  logic        [       EXP_W-1:0] field_top;
  logic        [    LENGTH_W-1:0] code_length;
  logic        [     CHECK_W-1:0] check_rows;
  logic        [EDGE_COUNT_W-1:0] edge_count;
  reason_e                        geometry_reason;

  // Entry scan
  logic        [      CIRC_W-1:0] scan_index;
  logic                           scan_valid;
  logic        [      CIRC_W-1:0] scan_at;
  entry_t                         scan_entry;
  logic        [       ROW_W-1:0] previous_row;
  logic        [    COLS_MAX-1:0] column_seen;
  logic        [    COLS_MAX-1:0] row_columns;
  logic        [    ROWS_MAX-1:0] diagonal_seen;
  logic        [    ROWS_MAX-1:0] diagonal_missing;
  logic        [ COL_COUNT_W-1:0] parity_index;
  logic                           in_parity;
  reason_e                        entry_reason;
  logic        [       ROW_W-1:0] missing_row;

  // Store an exponent wider than the build holds as 63, which every field refuses as out of range
  if (EXP_W < DATA_EXP_W) begin : gen_exponent_saturate
    assign data_exponent = (code_wdata[DATA_EXP_LSB+EXP_W+:DATA_EXP_W-EXP_W] != '0) ?
        EXP_W'(DATA_EXP_SATURATED) : code_wdata[DATA_EXP_LSB+:EXP_W];
  end else begin : gen_exponent_held
    assign data_exponent = code_wdata[DATA_EXP_LSB+:EXP_W];
  end

  // Decode register writes into the shadow table
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shadow_geom  <= '0;
      shadow_table <= '0;
      code_index   <= '0;
    end else begin
      if (code_geom_we) begin
        shadow_geom.p <= code_wdata[GEOM_P_LSB+:GEOM_P_W];
        shadow_geom.z <= code_wdata[GEOM_Z_LSB+:Z_W];
        shadow_geom.rows <= code_wdata[GEOM_ROWS_LSB+:ROW_COUNT_W];
        shadow_geom.cols <= code_wdata[GEOM_COLS_LSB+:COL_COUNT_W];
      end
      if (code_entries_we) shadow_geom.entries <= code_wdata[CIRC_W-1:0];
      if (code_index_we) code_index <= code_wdata[CIRC_W-1:0];
      if (code_data_we) code_index <= code_index + 1'b1;
      for (int unsigned i = 0; i < ENTRIES; i++) begin
        if (code_data_we && code_index == CIRC_W'(i)) begin
          shadow_table[i] <= '{
              row: code_wdata[DATA_ROW_LSB+:ROW_W],
              column: code_wdata[DATA_COL_LSB+:COL_W],
              exponent: data_exponent,
              shift: code_wdata[DATA_SHIFT_LSB+:Z_W]
          };
        end
      end
    end
  end

  // Hold fetching at the sampled index and while the slot switches
  assign commit_hold = (state == LOAD_WAIT && sq_head == sampled_tail) ||
      (state != LOAD_IDLE && state != LOAD_WAIT);
  assign load_busy = (state != LOAD_IDLE);

  // Derive geometry limits
  assign info_cols = shadow_geom.cols - COL_COUNT_W'(shadow_geom.rows);
  assign field_top = EXP_W'((1 << shadow_geom.p) - 1);

  always_comb begin
    geometry_reason = REASON_NONE;
    if (shadow_geom.p < GEOM_P_W'(nbl_pkg::GF_PMIN) || 32'(shadow_geom.p) > CFG.GF_PMAX)
      geometry_reason = REASON_FIELD;
    else if (32'(shadow_geom.z) < LANES) geometry_reason = REASON_CIRCULANT;
    else if (shadow_geom.rows == '0 || shadow_geom.rows > ROW_COUNT_W'(ROWS_MAX) ||
             shadow_geom.cols > COL_COUNT_W'(COLS_MAX) || COL_COUNT_W'(shadow_geom.rows) >= shadow_geom.cols)
      geometry_reason = REASON_SHAPE;
    else if (code_length > LENGTH_W'(N_MAX)) geometry_reason = REASON_LENGTH;
    else if (shadow_geom.entries == '0 || shadow_geom.entries > CIRC_W'(ENTRIES))
      geometry_reason = REASON_ENTRIES;
    else if (check_rows > CHECK_W'(CHECK_ROWS_MAX)) geometry_reason = REASON_CHECK_ROWS;
    else if (edge_count > EDGE_COUNT_W'(EDGES_MAX)) geometry_reason = REASON_EDGES;
  end

  // Check one entry against the geometry and the entries before it
  assign in_parity = {1'b0, scan_entry.column} >= info_cols;
  assign parity_index = {1'b0, scan_entry.column} - info_cols;
  assign row_columns = (scan_entry.row == previous_row) ? column_seen : '0;

  always_comb begin
    entry_reason = REASON_NONE;
    if ({1'b0, scan_entry.row} >= shadow_geom.rows || {1'b0, scan_entry.column} >= shadow_geom.cols ||
        scan_entry.shift >= shadow_geom.z || scan_entry.exponent >= field_top)
      entry_reason = REASON_RANGE;
    else if (scan_entry.row < previous_row) entry_reason = REASON_ORDER;
    else if (row_columns[scan_entry.column]) entry_reason = REASON_DUPLICATE;
    else if (in_parity && (COL_COUNT_W'(scan_entry.row) < parity_index ||
                           (COL_COUNT_W'(scan_entry.row) == parity_index && scan_entry.shift != '0)))
      entry_reason = REASON_PARITY;
  end

  // Find the first block row without its diagonal entry
  always_comb begin
    diagonal_missing = '0;
    for (int unsigned i = 0; i < ROWS_MAX; i++) begin
      if (i < 32'(shadow_geom.rows)) diagonal_missing[i] = !diagonal_seen[i];
    end
    missing_row = '0;
    for (int i = ROWS_MAX - 1; i >= 0; i--) begin
      if (diagonal_missing[i]) missing_row = ROW_W'(i);
    end
  end

  // Sequence the commit
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state <= LOAD_IDLE;
      result <= RESULT_IDLE;
      reason <= REASON_NONE;
      fail_index <= '0;
      target_slot <= '0;
      sampled_tail <= '0;
      target_in_use <= 1'b0;
      z_rounded <= '0;
      code_length <= '0;
      check_rows <= '0;
      edge_count <= '0;
      scan_index <= '0;
      scan_valid <= 1'b0;
      scan_at <= '0;
      scan_entry <= '0;
      previous_row <= '0;
      column_seen <= '0;
      diagonal_seen <= '0;
      load_event <= 1'b0;
      commit_valid <= 1'b0;
      slot_geom <= '0;
    end else begin
      load_event   <= 1'b0;
      commit_valid <= 1'b0;

      unique case (state)
        LOAD_IDLE: begin
          if (code_commit_we) begin
            target_slot <= code_wdata[SLOT_W-1:0];
            sampled_tail <= sq_tail;
            target_in_use <= slot_in_use[code_wdata[SLOT_W-1:0]];
            result <= RESULT_BUSY;
            reason <= REASON_NONE;
            fail_index <= '0;
            state <= LOAD_WAIT;
          end
        end

        // Wait until every descriptor before the sampled index is in the table. Remember every job on
        // the slot seen meanwhile, so that one that completes before the fetch point still refuses.
        LOAD_WAIT: begin
          if (slot_in_use[target_slot]) target_in_use <= 1'b1;
          if (fetch_idle && sq_head == sampled_tail) state <= LOAD_CHECK;
        end

        LOAD_CHECK: begin
          if (32'(target_slot) >= BUILT_SLOTS) begin
            reason <= REASON_SLOT;
            result <= RESULT_BAD_CODE;
            load_event <= 1'b1;
            state <= LOAD_IDLE;
          end else if (target_in_use) begin
            reason <= REASON_SLOT_IN_USE;
            result <= RESULT_BAD_CODE;
            load_event <= 1'b1;
            state <= LOAD_IDLE;
          end else begin
            z_rounded <= (GROUP_W'(shadow_geom.z) + GROUP_W'(LANES - 1)) & ~GROUP_W'(LANES - 1);
            state <= LOAD_SIZE;
          end
        end

        LOAD_SIZE: begin
          code_length <= LENGTH_W'(shadow_geom.cols) * LENGTH_W'(shadow_geom.z);
          check_rows <= CHECK_W'(shadow_geom.rows) * CHECK_W'(z_rounded);
          edge_count <= EDGE_COUNT_W'(shadow_geom.entries) * EDGE_COUNT_W'(z_rounded);
          state <= LOAD_LIMIT;
        end

        LOAD_LIMIT: begin
          if (geometry_reason != REASON_NONE) begin
            reason <= geometry_reason;
            result <= RESULT_BAD_CODE;
            load_event <= 1'b1;
            state <= LOAD_IDLE;
          end else begin
            scan_index <= '0;
            scan_valid <= 1'b0;
            previous_row <= '0;
            column_seen <= '0;
            diagonal_seen <= '0;
            state <= LOAD_SCAN;
          end
        end

        // Read one entry a cycle and check the one read before
        LOAD_SCAN: begin
          if (scan_index < shadow_geom.entries) begin
            scan_entry <= shadow_table[scan_index];
            scan_at <= scan_index;
            scan_valid <= 1'b1;
            scan_index <= scan_index + 1'b1;
          end else begin
            scan_valid <= 1'b0;
          end

          if (scan_valid && entry_reason != REASON_NONE) begin
            reason <= entry_reason;
            fail_index <= scan_at;
            result <= RESULT_BAD_CODE;
            load_event <= 1'b1;
            state <= LOAD_IDLE;
          end else if (scan_valid) begin
            previous_row <= scan_entry.row;
            column_seen  <= row_columns | (COLS_MAX'(1) << scan_entry.column);
            if (in_parity && COL_COUNT_W'(scan_entry.row) == parity_index)
              diagonal_seen[scan_entry.row] <= 1'b1;
          end else if (scan_index >= shadow_geom.entries) begin
            state <= LOAD_FINISH;
          end
        end

        LOAD_FINISH: begin
          if (diagonal_missing != '0) begin
            reason <= REASON_DIAGONAL;
            fail_index <= CIRC_W'(missing_row);
            result <= RESULT_BAD_CODE;
            load_event <= 1'b1;
            state <= LOAD_IDLE;
          end else begin
            scan_index <= '0;
            scan_valid <= 1'b0;
            state <= LOAD_COPY;
          end
        end

        // Copy one entry a cycle into the slot
        LOAD_COPY: begin
          if (scan_index < shadow_geom.entries) begin
            scan_entry <= shadow_table[scan_index];
            scan_at <= scan_index;
            scan_valid <= 1'b1;
            scan_index <= scan_index + 1'b1;
          end else begin
            scan_valid <= 1'b0;
            if (!scan_valid) state <= LOAD_ACTIVATE;
          end
        end

        // Switch the slot in one step
        LOAD_ACTIVATE: begin
          for (int unsigned slot = 0; slot < BUILT_SLOTS; slot++) begin
            if (target_slot == SLOT_W'(slot)) begin
              slot_geom[slot] <= '{
                  valid: 1'b1,
                  p: shadow_geom.p[FIELD_W-1:0],
                  z: shadow_geom.z,
                  rows: shadow_geom.rows,
                  cols: shadow_geom.cols,
                  entries: shadow_geom.entries
              };
            end
          end
          commit_valid <= 1'b1;
          state <= LOAD_SETTLE;
        end

        LOAD_SETTLE: state <= LOAD_CORE;

        // Wait for the core to derive the edge orders
        LOAD_CORE: begin
          if (!commit_busy) begin
            result <= RESULT_OK;
            load_event <= 1'b1;
            state <= LOAD_IDLE;
          end
        end

        default: state <= LOAD_IDLE;
      endcase
    end
  end

  assign commit_slot = target_slot;

  // Write the copied entries into the slot storage
  assign table_wr_valid = (state == LOAD_COPY) && scan_valid;
  assign table_wr_slot = target_slot;
  assign table_wr_index = scan_at;
  assign table_wr_entry = scan_entry;

  // Format read-back words
  function automatic logic [REG_W-1:0] geom_word(logic [GEOM_P_W-1:0] p, logic [Z_W-1:0] z,
                                                 logic [ROW_COUNT_W-1:0] rows,
                                                 logic [COL_COUNT_W-1:0] cols);
    logic [REG_W-1:0] word;
    word = '0;
    word[GEOM_P_LSB+:GEOM_P_W] = p;
    word[GEOM_Z_LSB+:Z_W] = z;
    word[GEOM_ROWS_LSB+:ROW_COUNT_W] = rows;
    word[GEOM_COLS_LSB+:COL_COUNT_W] = cols;
    return word;
  endfunction

  always_comb begin
    code_data_word = '0;
    if (code_index < CIRC_W'(ENTRIES)) begin
      code_data_word[DATA_SHIFT_LSB+:Z_W] = shadow_table[code_index].shift;
      code_data_word[DATA_EXP_LSB+:EXP_W] = shadow_table[code_index].exponent;
      code_data_word[DATA_COL_LSB+:COL_W] = shadow_table[code_index].column;
      code_data_word[DATA_ROW_LSB+:ROW_W] = shadow_table[code_index].row;
    end
  end

  always_comb begin
    load_status_word = '0;
    load_status_word[LOAD_STATE_LSB+:RESULT_W] = result;
    load_status_word[LOAD_REASON_LSB+:REASON_W] = reason;
    load_status_word[LOAD_SLOT_LSB+:SLOT_W] = target_slot;
    load_status_word[LOAD_INDEX_LSB+:CIRC_W] = fail_index;
  end

  assign code_geom_word = geom_word(
      shadow_geom.p, shadow_geom.z, shadow_geom.rows, shadow_geom.cols
  );
  assign code_entries_word = REG_W'(shadow_geom.entries);
  assign code_index_word = REG_W'(code_index);

  always_comb begin
    for (int unsigned s = 0; s < SLOTS; s++) begin
      slot_geom_word[s] = geom_word(GEOM_P_W'(slot_geom[s].p), slot_geom[s].z, slot_geom[s].rows,
                                    slot_geom[s].cols);
      slot_geom_word[s][GEOM_VALID_BIT] = slot_geom[s].valid;
    end
  end

`ifndef SYNTHESIS
  // Refuse shadow writes while a commit is in progress
  assert property (@(posedge clk) disable iff (!rst_n) load_busy |-> !(code_geom_we || code_entries_we ||
                                                                        code_index_we || code_data_we ||
                                                                        code_commit_we))
  else $error("nbl_host_slots: shadow written during a commit");
  assert property (@(posedge clk) disable iff (!rst_n) code_data_we |-> code_index < CIRC_W'(ENTRIES))
  else $error("nbl_host_slots: shadow entry index out of range");

  // Count at the check every job on the slot still in the table
  assert property (@(posedge clk) disable iff (!rst_n) state == LOAD_CHECK && slot_in_use[target_slot] |-> target_in_use)
  else $error("nbl_host_slots: job on slot %0d missed by the commit", target_slot);

  // Switch a slot only when no job in the table uses it
  assert property (@(posedge clk) disable iff (!rst_n) state == LOAD_ACTIVATE |-> !slot_in_use[target_slot] && fetch_idle)
  else $error("nbl_host_slots: slot switched while a job uses it");
  assert property (@(posedge clk) disable iff (!rst_n)
      state == LOAD_ACTIVATE |-> shadow_geom.entries <= CIRC_W'(ENTRIES) && 32'(target_slot) < BUILT_SLOTS)
  else $error("nbl_host_slots: slot switched with too many entries or outside the build");
  assert property (@(posedge clk) disable iff (!rst_n) state == LOAD_ACTIVATE |->
      shadow_geom.p >= GEOM_P_W'(nbl_pkg::GF_PMIN) && 32'(shadow_geom.p) <= CFG.GF_PMAX)
  else $error("nbl_host_slots: slot switched to field exponent %0d", shadow_geom.p);

  // Write a slot only while no job in the table names it
  assert property (@(posedge clk) disable iff (!rst_n) table_wr_valid |-> !slot_in_use[table_wr_slot] && fetch_idle)
  else $error("nbl_host_slots: slot %0d written while a job uses it", table_wr_slot);
  assert property (@(posedge clk) disable iff (!rst_n) table_wr_valid |-> commit_hold)
  else $error("nbl_host_slots: slot written while fetching runs");

  // Keep slots that are not built empty
  assert property (@(posedge clk) disable iff (!rst_n) 32'(commit_slot) >= BUILT_SLOTS |-> !commit_valid)
  else $error("nbl_host_slots: commit into a slot that is not built");

  // Report busy exactly while the commit runs
  assert property (@(posedge clk) disable iff (!rst_n) load_busy == (result == RESULT_BUSY))
  else $error("nbl_host_slots: load status disagrees with the commit state");
  assert property (@(posedge clk) disable iff (!rst_n) commit_valid |-> $past(
      state
  ) == LOAD_ACTIVATE)
  else $error("nbl_host_slots: commit pulse outside activation");

  // Count slot reloads while jobs on other slots are queued
  int unsigned reload_with_jobs_queued_hits = 0;
  reload_with_jobs_queued :
  cover property (@(posedge clk) disable iff (!rst_n) state == LOAD_ACTIVATE && slot_in_use != '0)
    reload_with_jobs_queued_hits++;
`endif

endmodule

// Slot issue: phase decisions, APP reads and the way to the lanes

module nbl_ctrl_issue #(
    parameter nbl_pkg::cfg_t CFG = nbl_pkg::CFG_DEFAULT,
    parameter int unsigned PERM_RD_LAT = 2,
    parameter int unsigned PERM_SIDE_W = 32,
    parameter int unsigned INFLIGHT = 8,
    parameter int unsigned CNU_CHECKS = 2
) (
    clk,
    rst_n,
    slot_cycle,
    running,
    decoding,
    flush,
    w1_valid,
    w1_iter,
    w1_group_first,
    w1_group_last,
    w1_state_addr,
    w1_edge_addr,
    w1_edge_pos,
    w1_exponent,
    w1_start1,
    w1_count1,
    w1_start2,
    w1_count2,
    w2_valid,
    w2_iter,
    w2_group_first,
    w2_group_last,
    w2_state_addr,
    w2_edge_addr,
    w2_edge_pos,
    w2_exponent,
    w2_start1,
    w2_count1,
    w2_start2,
    w2_count2,
    look_valid,
    look_group_first,
    look_blocked,
    flight1_count,
    flight2_count,
    cnu_out_valid,
    issue1,
    issue2,
    app_rd_valid,
    app_rd_start,
    app_rd_count,
    run1_capture,
    app_wr_valid,
    perm_rd_valid,
    perm_rd_rot1,
    perm_rd_rot2,
    perm_rd_split,
    perm_rd_exponent,
    perm_rd_side,
    perm_rd_out_valid,
    perm_rd_out_side,
    vnu_busy,
    vnu_p1_valid,
    vnu_p2_valid,
    vnu_exponent,
    vnu_edge,
    vnu_first,
    vnu_new_direct,
    cnu_out_ready,
    state_hold,
    state_written,
    state_written_addr,
    state_en,
    state_we,
    state_addr,
    state_from_cnu,
    edge_write,
    edge_write_addr,
    edge_write_data,
    edge_en,
    edge_we,
    edge_addr,
    edge_wdata
);

  localparam int unsigned P = CFG.GF_PMAX;
  localparam int unsigned LANES = CFG.LANES;
  localparam int unsigned LANE_W = (LANES > 1) ? nbl_pkg::clog2(LANES) : 1;
  localparam int unsigned ITER_W = nbl_pkg::ITER_W;
  localparam int unsigned EDGE_W = nbl_pkg::EDGE_W;
  localparam int unsigned SYM_W = nbl_pkg::SYM_W;
  localparam int unsigned SLOT_CYCLE_W = nbl_pkg::SLOT_CYCLE_W;
  localparam int unsigned CS_WORDS = nbl_pkg::CHECK_ROWS_MAX / LANES;
  localparam int unsigned CS_ADDR_W = nbl_pkg::clog2(CS_WORDS);
  localparam int unsigned EDGE_WORDS = nbl_pkg::EDGES_MAX / LANES;
  localparam int unsigned EDGE_ADDR_W = nbl_pkg::clog2(EDGE_WORDS);
  localparam int unsigned COUNT_W = LANE_W + 1;
  localparam int unsigned DELAY = PERM_RD_LAT + 2;
  localparam int unsigned CHECK_W = nbl_pkg::clog2(CNU_CHECKS + 1);
  localparam int unsigned FIFO_COUNT_W = $clog2(INFLIGHT + 1);

  input logic clk;
  input logic rst_n;
  input logic [SLOT_CYCLE_W-1:0] slot_cycle;
  input logic running;
  input logic decoding;
  input logic flush;

  input logic w1_valid;
  input logic [ITER_W-1:0] w1_iter;
  input logic w1_group_first;
  input logic w1_group_last;
  input logic [CS_ADDR_W-1:0] w1_state_addr;
  input logic [EDGE_ADDR_W-1:0] w1_edge_addr;
  input logic [EDGE_W-1:0] w1_edge_pos;
  input logic [P-1:0] w1_exponent;
  input logic [SYM_W-1:0] w1_start1;
  input logic [COUNT_W-1:0] w1_count1;
  input logic [SYM_W-1:0] w1_start2;
  input logic [COUNT_W-1:0] w1_count2;

  input logic w2_valid;
  input logic [ITER_W-1:0] w2_iter;
  input logic w2_group_first;
  input logic w2_group_last;
  input logic [CS_ADDR_W-1:0] w2_state_addr;
  input logic [EDGE_ADDR_W-1:0] w2_edge_addr;
  input logic [EDGE_W-1:0] w2_edge_pos;
  input logic [P-1:0] w2_exponent;
  input logic [SYM_W-1:0] w2_start1;
  input logic [COUNT_W-1:0] w2_count1;
  input logic [SYM_W-1:0] w2_start2;
  input logic [COUNT_W-1:0] w2_count2;

  input logic look_valid;
  input logic look_group_first;
  input logic look_blocked;
  input logic [FIFO_COUNT_W-1:0] flight1_count;
  input logic [FIFO_COUNT_W-1:0] flight2_count;
  input logic [LANES-1:0] cnu_out_valid;
  output logic issue1;
  output logic issue2;

  output logic app_rd_valid;
  output logic [SYM_W-1:0] app_rd_start;
  output logic [COUNT_W-1:0] app_rd_count;
  output logic run1_capture;
  input logic app_wr_valid;

  output logic perm_rd_valid;
  output logic [LANE_W-1:0] perm_rd_rot1;
  output logic [LANE_W-1:0] perm_rd_rot2;
  output logic [COUNT_W-1:0] perm_rd_split;
  output logic [P-1:0] perm_rd_exponent;
  output logic [PERM_SIDE_W-1:0] perm_rd_side;
  input logic perm_rd_out_valid;
  input logic [PERM_SIDE_W-1:0] perm_rd_out_side;

  output logic vnu_busy;
  output logic [LANES-1:0] vnu_p1_valid;
  output logic [LANES-1:0] vnu_p2_valid;
  output logic [P-1:0] vnu_exponent;
  output logic [EDGE_W-1:0] vnu_edge;
  output logic vnu_first;
  output logic vnu_new_direct;
  output logic [LANES-1:0] cnu_out_ready;

  output logic state_hold;
  output logic state_written;
  output logic [CS_ADDR_W-1:0] state_written_addr;
  output logic state_en;
  output logic state_we;
  output logic [CS_ADDR_W-1:0] state_addr;
  output logic state_from_cnu;
  input logic edge_write;
  input logic [EDGE_ADDR_W-1:0] edge_write_addr;
  input logic [LANES-1:0][P-1:0] edge_write_data;
  output logic edge_en;
  output logic edge_we;
  output logic [EDGE_ADDR_W-1:0] edge_addr;
  output logic [LANES-1:0][P-1:0] edge_wdata;

  // Window on its way from issue to the VNU input
  typedef struct packed {
    logic valid;
    logic phase2;
    logic first;
    logic group_first;
    logic group_last;
    logic [EDGE_W-1:0] edge_pos;
    logic [P-1:0] exponent;
    logic [COUNT_W-1:0] active;
    logic [EDGE_ADDR_W-1:0] edge_addr;
    logic [CS_ADDR_W-1:0] state_addr;
  } delay_t;

  logic go1;
  logic go2;
  logic [CHECK_W-1:0] cnu_checks;
  logic state_claimed;

  // Issued windows
  logic cur1_valid;
  logic [SYM_W-1:0] cur1_start2;
  logic [COUNT_W-1:0] cur1_count2;
  logic [LANE_W-1:0] cur1_rot1;
  logic [COUNT_W-1:0] cur1_count1;
  logic [P-1:0] cur1_exponent;
  logic cur2_valid;
  logic [SYM_W-1:0] cur2_start2;
  logic [COUNT_W-1:0] cur2_count2;
  logic [LANE_W-1:0] cur2_rot1;
  logic [COUNT_W-1:0] cur2_count1;
  logic [P-1:0] cur2_exponent;
  delay_t delay_in;
  delay_t delay_line[DELAY];
  // Each tap uses only the fields of its own step
  /* verilator lint_off UNUSEDSIGNAL */
  delay_t ram_read;
  delay_t vnu_in;
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic logic [LANES-1:0] lane_mask(logic [COUNT_W-1:0] active);
    logic [LANES-1:0] mask;
    for (int unsigned lane = 0; lane < LANES; lane++) mask[lane] = (COUNT_W'(lane) < active);
    return mask;
  endfunction

  // Decide phase 1 in cycle 3
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      go1 <= 1'b0;
    end else if (slot_cycle == SLOT_CYCLE_W'(3)) begin
      go1 <= running && look_valid && w1_valid && !look_blocked
          && !(look_group_first && (cnu_checks >= CHECK_W'(CNU_CHECKS)))
          && (flight1_count < FIFO_COUNT_W'(INFLIGHT));
    end else begin
      go1 <= 1'b0;
    end
  end

  // Mark a phase-2 group start on its way to the VNU input. The CNUs hand over its state only
  // there, DELAY cycles after the issue, and show that state to the decisions until then.
  always_comb begin
    state_claimed = 1'b0;
    for (int unsigned stage = 0; stage < DELAY; stage++) begin
      if (delay_line[stage].valid && delay_line[stage].phase2 && delay_line[stage].group_first)
        state_claimed = 1'b1;
    end
  end

  // Decide phase 2 in cycle 1: a new group needs its own check state in every active lane
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      go2 <= 1'b0;
    end else if (slot_cycle == SLOT_CYCLE_W'(1)) begin
      go2 <= running && w2_valid &&
          (!w2_group_first || (!state_claimed &&
          ((cnu_out_valid | ~lane_mask(w2_count1 + w2_count2)) == '1))) &&
          (flight2_count < FIFO_COUNT_W'(INFLIGHT));
    end else begin
      go2 <= 1'b0;
    end
  end

  assign issue1 = go1 && (slot_cycle == SLOT_CYCLE_W'(0)) && running;
  assign issue2 = go2 && (slot_cycle == SLOT_CYCLE_W'(2)) && running;

  // Count the rows that the CNUs hold and no phase-2 group start has claimed. A group starts only
  // while fewer than two are unclaimed, because the VNU output cannot wait and a CNU with both
  // trellis buffers taken would stall it. A claimed row leaves its CNU DELAY cycles after the
  // claim, well before the first vector of a group issued later reaches the CNU.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) cnu_checks <= '0;
    else if (flush) cnu_checks <= '0;
    else
      cnu_checks <= cnu_checks + CHECK_W'(issue1 && w1_group_first) - CHECK_W'(issue2 && w2_group_first);
  end

  // Hold the issued windows for their second read and the permutation input
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cur1_valid <= 1'b0;
      cur2_valid <= 1'b0;
    end else begin
      if (slot_cycle == SLOT_CYCLE_W'(0)) cur1_valid <= issue1;
      if (slot_cycle == SLOT_CYCLE_W'(2)) cur2_valid <= issue2;
      if (!decoding) begin
        cur1_valid <= 1'b0;
        cur2_valid <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (issue1) begin
      cur1_start2 <= w1_start2;
      cur1_count2 <= w1_count2;
      cur1_rot1 <= w1_start1[LANE_W-1:0];
      cur1_count1 <= w1_count1;
      cur1_exponent <= w1_exponent;
    end
    if (issue2) begin
      cur2_start2 <= w2_start2;
      cur2_count2 <= w2_count2;
      cur2_rot1 <= w2_start1[LANE_W-1:0];
      cur2_count1 <= w2_count1;
      cur2_exponent <= w2_exponent;
    end
  end

  // Read run 1 in cycles 0 and 2, run 2 in cycles 1 and 3
  always_comb begin
    app_rd_valid = 1'b0;
    app_rd_start = w1_start1;
    app_rd_count = w1_count1;
    case (slot_cycle)
      SLOT_CYCLE_W'(0): begin
        app_rd_valid = issue1;
      end
      SLOT_CYCLE_W'(1): begin
        app_rd_valid = cur1_valid && (cur1_count2 != '0);
        app_rd_start = cur1_start2;
        app_rd_count = cur1_count2;
      end
      SLOT_CYCLE_W'(2): begin
        app_rd_valid = issue2;
        app_rd_start = w2_start1;
        app_rd_count = w2_count1;
      end
      default: begin
        app_rd_valid = cur2_valid && (cur2_count2 != '0);
        app_rd_start = cur2_start2;
        app_rd_count = cur2_count2;
      end
    endcase
  end

  assign run1_capture = slot_cycle[0];

  // Start the permutation two cycles after each issue
  always_comb begin
    perm_rd_side = '0;
    if (slot_cycle == SLOT_CYCLE_W'(0)) begin
      perm_rd_valid = cur2_valid;
      perm_rd_rot1 = cur2_rot1;
      perm_rd_rot2 = cur2_start2[LANE_W-1:0];
      perm_rd_split = cur2_count1;
      perm_rd_exponent = cur2_exponent;
      perm_rd_side[PERM_SIDE_W-1] = 1'b1;
    end else begin
      perm_rd_valid = cur1_valid && (slot_cycle == SLOT_CYCLE_W'(2));
      perm_rd_rot1 = cur1_rot1;
      perm_rd_rot2 = cur1_start2[LANE_W-1:0];
      perm_rd_split = cur1_count1;
      perm_rd_exponent = cur1_exponent;
    end
  end

  // Delay each window to its RAM reads and its VNU input
  always_comb begin
    delay_in = '0;
    if (issue1) begin
      delay_in.valid = 1'b1;
      delay_in.first = (w1_iter == ITER_W'(1));
      delay_in.group_first = w1_group_first;
      delay_in.group_last = w1_group_last;
      delay_in.edge_pos = w1_edge_pos;
      delay_in.exponent = w1_exponent;
      delay_in.active = w1_count1 + w1_count2;
      delay_in.edge_addr = w1_edge_addr;
      delay_in.state_addr = w1_state_addr;
    end else if (issue2) begin
      delay_in.valid = 1'b1;
      delay_in.phase2 = 1'b1;
      delay_in.first = (w2_iter == ITER_W'(1));
      delay_in.group_first = w2_group_first;
      delay_in.group_last = w2_group_last;
      delay_in.edge_pos = w2_edge_pos;
      delay_in.exponent = w2_exponent;
      delay_in.active = w2_count1 + w2_count2;
      delay_in.edge_addr = w2_edge_addr;
      delay_in.state_addr = w2_state_addr;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int unsigned stage = 0; stage < DELAY; stage++) delay_line[stage] <= '0;
    end else begin
      delay_line[0] <= delay_in;
      for (int unsigned stage = 1; stage < DELAY; stage++) delay_line[stage] <= delay_line[stage-1];
    end
  end

  assign ram_read = delay_line[DELAY-2];
  assign vnu_in   = delay_line[DELAY-1];

  // Drive the VNU inputs as the permutation output appears
  always_comb begin
    vnu_p1_valid  = '0;
    vnu_p2_valid  = '0;
    cnu_out_ready = '0;
    if (vnu_in.valid && !vnu_in.phase2) vnu_p1_valid = lane_mask(vnu_in.active);
    if (vnu_in.valid && vnu_in.phase2) vnu_p2_valid = lane_mask(vnu_in.active);
    if (vnu_in.valid && vnu_in.phase2 && vnu_in.group_first)
      cnu_out_ready = lane_mask(vnu_in.active);
  end

  assign vnu_busy = vnu_in.valid;
  assign vnu_exponent = vnu_in.exponent;
  assign vnu_edge = vnu_in.edge_pos;
  assign vnu_first = vnu_in.first;
  assign vnu_new_direct = vnu_in.group_first;
  assign state_hold = vnu_in.valid && vnu_in.phase2 && vnu_in.group_first;

  // Mark variables and check-state words between their read and their write
  assign state_written = vnu_in.valid && vnu_in.phase2 && vnu_in.group_last;
  assign state_written_addr = vnu_in.state_addr;

  // Read state and edge words one cycle ahead of every vector, so no copy of the old state is held.
  // The new state is written with the group's last phase-2 vector and is not gated by the verdict:
  // an abandoned iteration's state is never read, as every job starts with a first iteration.
  always_comb begin
    state_en = 1'b0;
    state_we = 1'b0;
    state_addr = ram_read.state_addr;
    state_from_cnu = vnu_in.group_first;
    if (ram_read.valid) begin
      state_en = 1'b1;
    end else if (state_written) begin
      state_en   = 1'b1;
      state_we   = 1'b1;
      state_addr = vnu_in.state_addr;
    end
  end

  always_comb begin
    edge_en = ram_read.valid || edge_write;
    edge_we = !ram_read.valid && edge_write;
    edge_addr = ram_read.valid ? ram_read.edge_addr : edge_write_addr;
    edge_wdata = edge_write_data;
  end

`ifndef SYNTHESIS
  // Keep the permutation in step with the schedule
  assert property (@(posedge clk) disable iff (!rst_n)
      perm_rd_out_valid == vnu_in.valid && (!vnu_in.valid || perm_rd_out_side[PERM_SIDE_W-1] == vnu_in.phase2))
  else $error("nbl_ctrl_issue: permutation output out of step with the slot schedule");

  // Never hold more check nodes than the CNUs can, and claim only a row that they hold
  assert property (@(posedge clk) disable iff (!rst_n) 32'(cnu_checks) <= CNU_CHECKS);
  assert property (@(posedge clk) disable iff (!rst_n) issue2 && w2_group_first |-> cnu_checks != '0)
  else $error("nbl_ctrl_issue: phase 2 of a group issued with no row held by the CNUs");

  // Keep RAM accesses apart
  assert property (@(posedge clk) disable iff (!rst_n) !(ram_read.valid && state_written))
  else $error("nbl_ctrl_issue: check-state read and write in one cycle");
  assert property (@(posedge clk) disable iff (!rst_n) !(ram_read.valid && edge_write))
  else $error("nbl_ctrl_issue: edge read and write in one cycle");

  // Enter the lanes DELAY cycles after the issue in cycle 0 (phase 1) or cycle 2 (phase 2), which is
  // cycles 0 and 2 again at the read latency of the default build
  assert property (@(posedge clk) disable iff (!rst_n) vnu_in.valid |->
      slot_cycle == (vnu_in.phase2 ? SLOT_CYCLE_W'(DELAY + 2) : SLOT_CYCLE_W'(DELAY)))
  else $error("nbl_ctrl_issue: vector enters the lanes in slot cycle %0d", slot_cycle);

  // Count APP writes in the cycle in which a phase-2 vector reads the check-state and edge RAMs
  int unsigned app_write_at_phase2_read_hits = 0;
  app_write_at_phase2_read :
  cover property (@(posedge clk) disable iff (!rst_n) app_wr_valid && ram_read.valid && ram_read.phase2)
    app_write_at_phase2_read_hits++;

  // Count check-state and edge writes between two reads of those RAMs
  int unsigned one_port_write_between_reads_hits = 0;
  one_port_write_between_reads :
  cover property (@(posedge clk) disable iff (!rst_n) (state_written || edge_write) && $past(
      ram_read.valid
  ) && delay_line[DELAY-3].valid)
    one_port_write_between_reads_hits++;

  // Count phase-1 group starts held only because the check nodes hold two rows
  int unsigned phase1_held_by_check_nodes_hits = 0;
  phase1_held_by_check_nodes :
  cover property (@(posedge clk) disable iff (!rst_n)
      slot_cycle == SLOT_CYCLE_W'(3) && running && look_valid && w1_valid && !look_blocked
      && look_group_first && cnu_checks >= CHECK_W'(CNU_CHECKS))
    phase1_held_by_check_nodes_hits++;
`endif

endmodule

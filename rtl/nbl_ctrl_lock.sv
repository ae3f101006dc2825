// Pending marks on APP variables and check-state words

module nbl_ctrl_lock #(
    parameter nbl_pkg::cfg_t CFG = nbl_pkg::CFG_DEFAULT
) (
    clk,
    rst_n,
    clear_all,
    slot_cycle,
    w1_valid,
    w1_group_first,
    w1_state_addr,
    w1_start1,
    w1_count1,
    w1_start2,
    w1_count2,
    issue,
    wr_valid,
    wr_start,
    wr_count,
    state_written,
    state_written_addr,
    look_valid,
    look_group_first,
    look_blocked
);

  localparam int unsigned LANES = CFG.LANES;
  localparam int unsigned LANE_W = (LANES > 1) ? nbl_pkg::clog2(LANES) : 1;
  localparam int unsigned SYM_W = nbl_pkg::SYM_W;
  localparam int unsigned COUNT_W = LANE_W + 1;
  localparam int unsigned APP_WORDS = (nbl_pkg::N_MAX + LANES - 1) / LANES;
  localparam int unsigned APP_ADDR_W = nbl_pkg::clog2(APP_WORDS);
  localparam int unsigned CS_WORDS = nbl_pkg::CHECK_ROWS_MAX / LANES;
  localparam int unsigned CS_ADDR_W = nbl_pkg::clog2(CS_WORDS);
  localparam int unsigned SLOT_CYCLE_W = nbl_pkg::SLOT_CYCLE_W;

  input logic clk;
  input logic rst_n;
  input logic clear_all;
  input logic [SLOT_CYCLE_W-1:0] slot_cycle;
  input logic w1_valid;
  input logic w1_group_first;
  input logic [CS_ADDR_W-1:0] w1_state_addr;
  input logic [SYM_W-1:0] w1_start1;
  input logic [COUNT_W-1:0] w1_count1;
  input logic [SYM_W-1:0] w1_start2;
  input logic [COUNT_W-1:0] w1_count2;
  input logic issue;
  input logic wr_valid;
  input logic [SYM_W-1:0] wr_start;
  input logic [COUNT_W-1:0] wr_count;
  input logic state_written;
  input logic [CS_ADDR_W-1:0] state_written_addr;
  output logic look_valid;
  output logic look_group_first;
  output logic look_blocked;

  // One mark per APP word of each bank, one per check-state word
  logic [APP_WORDS-1:0] app_pending[LANES];
  logic [CS_WORDS-1:0] state_pending;

  logic [CS_ADDR_W-1:0] look_state_addr;
  logic [LANES-1:0] look_in1;
  logic [LANES-1:0] look_in2;
  logic [LANES-1:0][APP_ADDR_W-1:0] look_addr1;
  logic [LANES-1:0][APP_ADDR_W-1:0] look_addr2;
  logic [LANES-1:0] run_in1;
  logic [LANES-1:0] run_in2;
  logic [LANES-1:0][APP_ADDR_W-1:0] run_addr1;
  logic [LANES-1:0][APP_ADDR_W-1:0] run_addr2;
  logic look_app_hit;
  logic [LANES-1:0] clear_banks;
  logic [LANES-1:0][APP_ADDR_W-1:0] clear_addr;

  // Bank membership and address of a run
  function automatic logic in_run(logic [LANE_W-1:0] bank, logic [LANE_W-1:0] run_rot,
                                  logic [COUNT_W-1:0] run_count);
    logic [LANE_W-1:0] distance;
    distance = bank - run_rot;
    return ({1'b0, distance} < run_count);
  endfunction

  function automatic logic [APP_ADDR_W-1:0] bank_addr(logic [LANE_W-1:0] bank,
                                                      logic [SYM_W-1:0] run_start);
    return APP_ADDR_W'(run_start[SYM_W-1:LANE_W]) + APP_ADDR_W'(bank < run_start[LANE_W-1:0]);
  endfunction

  // Spread the next phase-1 window over the banks in cycle 2
  always_comb begin
    for (int unsigned bank = 0; bank < LANES; bank++) begin
      run_in1[bank]   = in_run(LANE_W'(bank), w1_start1[LANE_W-1:0], w1_count1);
      run_in2[bank]   = in_run(LANE_W'(bank), w1_start2[LANE_W-1:0], w1_count2);
      run_addr1[bank] = bank_addr(LANE_W'(bank), w1_start1);
      run_addr2[bank] = bank_addr(LANE_W'(bank), w1_start2);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      look_valid <= 1'b0;
    end else if (slot_cycle == SLOT_CYCLE_W'(2)) begin
      look_valid <= w1_valid;
    end else if (slot_cycle == SLOT_CYCLE_W'(0)) begin
      look_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (slot_cycle == SLOT_CYCLE_W'(2)) begin
      look_group_first <= w1_group_first;
      look_state_addr <= w1_state_addr;
      look_in1 <= run_in1;
      look_in2 <= run_in2;
      look_addr1 <= run_addr1;
      look_addr2 <= run_addr2;
    end
  end

  // Test the window against the marks; a mark cleared in this cycle still blocks
  always_comb begin
    look_app_hit = 1'b0;
    for (int unsigned bank = 0; bank < LANES; bank++) begin
      if (look_in1[bank] && app_pending[bank][look_addr1[bank]]) look_app_hit = 1'b1;
      if (look_in2[bank] && app_pending[bank][look_addr2[bank]]) look_app_hit = 1'b1;
    end
  end

  assign look_blocked = look_app_hit || (look_group_first && state_pending[look_state_addr]);

  // Clear the marks of the banks written
  always_comb begin
    for (int unsigned bank = 0; bank < LANES; bank++) begin
      clear_banks[bank] = wr_valid && in_run(LANE_W'(bank), wr_start[LANE_W-1:0], wr_count);
      clear_addr[bank]  = bank_addr(LANE_W'(bank), wr_start);
    end
  end

  // Mark at the phase-1 read, clear at the phase-2 write
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int unsigned bank = 0; bank < LANES; bank++) app_pending[bank] <= '0;
      state_pending <= '0;
    end else if (clear_all) begin
      for (int unsigned bank = 0; bank < LANES; bank++) app_pending[bank] <= '0;
      state_pending <= '0;
    end else begin
      for (int unsigned bank = 0; bank < LANES; bank++) begin
        if (clear_banks[bank]) app_pending[bank][clear_addr[bank]] <= 1'b0;
        if (issue && look_in1[bank]) app_pending[bank][look_addr1[bank]] <= 1'b1;
        if (issue && look_in2[bank]) app_pending[bank][look_addr2[bank]] <= 1'b1;
      end
      if (state_written) state_pending[state_written_addr] <= 1'b0;
      if (issue && look_group_first) state_pending[look_state_addr] <= 1'b1;
    end
  end

`ifndef SYNTHESIS
  logic [LANES-1:0] clear_unmarked;
  logic issue_app_hit;
  logic issue_state_hit;

  always_comb begin
    issue_app_hit = 1'b0;
    for (int unsigned bank = 0; bank < LANES; bank++) begin
      if (look_in1[bank] && app_pending[bank][look_addr1[bank]]) issue_app_hit = 1'b1;
      if (look_in2[bank] && app_pending[bank][look_addr2[bank]]) issue_app_hit = 1'b1;
      clear_unmarked[bank] = clear_banks[bank] && !app_pending[bank][clear_addr[bank]];
    end
    issue_state_hit = look_group_first && state_pending[look_state_addr];
  end

  // Read no pending variable or check-state word in phase 1
  assert property (@(posedge clk) disable iff (!rst_n) issue |-> !issue_app_hit)
  else $error("nbl_ctrl_lock: phase-1 read of a pending APP variable");
  assert property (@(posedge clk) !rst_n || !(issue && issue_app_hit));
  assert property (@(posedge clk) disable iff (!rst_n) issue |-> !issue_state_hit)
  else $error("nbl_ctrl_lock: phase-1 read of pending check-state word %0d", look_state_addr);
  assert property (@(posedge clk) !rst_n || !(issue && issue_state_hit));

  // Issue only the window that was looked at
  assert property (@(posedge clk) disable iff (!rst_n) issue |-> look_valid && w1_valid
      && look_in1 == run_in1 && look_in2 == run_in2)
  else $error("nbl_ctrl_lock: window changed between look-ahead and issue");

  // Write only variables that a phase-1 read marked
  assert property (@(posedge clk) disable iff (!rst_n) clear_unmarked == '0)
  else $error("nbl_ctrl_lock: write to unmarked variables in banks %b", clear_unmarked);
  assert property (@(posedge clk) disable iff (!rst_n)
      state_written |-> state_pending[state_written_addr])
  else $error("nbl_ctrl_lock: check-state word %0d written without a mark", state_written_addr);
`endif

endmodule

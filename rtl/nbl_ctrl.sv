// Decode control: slot schedule, interlocks and termination

module nbl_ctrl #(
    parameter nbl_pkg::cfg_t CFG = nbl_pkg::CFG_DEFAULT,
    parameter int unsigned PERM_RD_LAT = 2,
    parameter int unsigned PERM_SIDE_W = 32,
    parameter int unsigned INFLIGHT = 8,
    parameter int unsigned CNU_CHECKS = 2
) (
    clk,
    rst_n,
    job_valid,
    job_ready,
    job,
    slot_ready,
    field_p,
    field_next,
    decoding,
    code_start,
    code_flush,
    w1_valid,
    w1_ready,
    w1_iter,
    w1_group_first,
    w1_group_last,
    w1_iter_last,
    w1_state_addr,
    w1_edge_addr,
    w1_edge_pos,
    w1_exponent,
    w1_start1,
    w1_count1,
    w1_start2,
    w1_count2,
    w2_valid,
    w2_ready,
    w2_iter,
    w2_group_first,
    w2_group_last,
    w2_iter_last,
    w2_state_addr,
    w2_edge_addr,
    w2_edge_pos,
    w2_exponent,
    w2_start1,
    w2_count1,
    w2_start2,
    w2_count2,
    init_valid,
    init_ready,
    init_last,
    out_ready,
    done_valid,
    done_ready,
    done_status,
    done_iterations,
    app_rd_valid,
    app_rd_start,
    app_rd_count,
    run1_capture,
    app_wr_valid,
    app_wr_start,
    app_wr_count,
    app_wr_second,
    run2_hold,
    perm_rd_valid,
    perm_rd_rot1,
    perm_rd_rot2,
    perm_rd_split,
    perm_rd_exponent,
    perm_rd_side,
    perm_rd_out_valid,
    perm_rd_out_side,
    perm_wr_valid,
    perm_wr_rot1,
    perm_wr_rot2,
    perm_wr_split,
    perm_wr_exponent,
    perm_wr_side,
    perm_wr_out_valid,
    perm_wr_out_side,
    vnu_p1_valid,
    vnu_p2_valid,
    vnu_exponent,
    vnu_edge,
    vnu_first,
    vnu_new_direct,
    vnu_p1_out_valid,
    vnu_p1_app_dec,
    vnu_p2_out_valid,
    vnu_p2_flip,
    vnu_p2_y_new,
    cnu_flush,
    cnu_in_valid,
    cnu_in_ready,
    cnu_in_edge,
    cnu_in_last,
    cnu_out_valid,
    cnu_out_ready,
    state_hold,
    state_en,
    state_we,
    state_addr,
    state_from_cnu,
    edge_en,
    edge_we,
    edge_addr,
    edge_wdata
);

  localparam int unsigned P = CFG.GF_PMAX;
  localparam int unsigned LANES = CFG.LANES;
  localparam int unsigned LANE_W = (LANES > 1) ? nbl_pkg::clog2(LANES) : 1;
  localparam int unsigned SLOTS = nbl_pkg::SLOTS;
  localparam int unsigned FIELD_W = nbl_pkg::FIELD_W;
  localparam int unsigned ITER_W = nbl_pkg::ITER_W;
  localparam int unsigned EDGE_W = nbl_pkg::EDGE_W;
  localparam int unsigned SYM_W = nbl_pkg::SYM_W;
  localparam int unsigned SLOT_CYCLE_W = nbl_pkg::SLOT_CYCLE_W;
  localparam int unsigned CS_WORDS = nbl_pkg::CHECK_ROWS_MAX / LANES;
  localparam int unsigned CS_ADDR_W = nbl_pkg::clog2(CS_WORDS);
  localparam int unsigned EDGE_WORDS = nbl_pkg::EDGES_MAX / LANES;
  localparam int unsigned EDGE_ADDR_W = nbl_pkg::clog2(EDGE_WORDS);
  localparam int unsigned COUNT_W = LANE_W + 1;
  localparam int unsigned FIFO_COUNT_W = $clog2(INFLIGHT + 1);
  // Edge reads fall in cycles of parity PERM_RD_LAT + 1, so writes take the other parity
  localparam logic EDGE_WRITE_PARITY = 1'(PERM_RD_LAT % 2);

  input logic clk;
  input logic rst_n;

  input logic job_valid;
  output logic job_ready;
  // Only the decode fields of the job matter here
  /* verilator lint_off UNUSEDSIGNAL */
  input nbl_pkg::job_t job;
  /* verilator lint_on UNUSEDSIGNAL */
  input logic [SLOTS-1:0] slot_ready;
  output logic [FIELD_W-1:0] field_p;
  output logic [FIELD_W-1:0] field_next;
  output logic decoding;
  output logic code_start;
  output logic code_flush;

  input logic w1_valid;
  output logic w1_ready;
  input logic [ITER_W-1:0] w1_iter;
  input logic w1_group_first;
  input logic w1_group_last;
  input logic w1_iter_last;
  input logic [CS_ADDR_W-1:0] w1_state_addr;
  input logic [EDGE_ADDR_W-1:0] w1_edge_addr;
  input logic [EDGE_W-1:0] w1_edge_pos;
  // Exponents arrive as loaded, and every one that passed the commit check fits in P bits
  /* verilator lint_off UNUSEDSIGNAL */
  input logic [nbl_pkg::EXP_W-1:0] w1_exponent;
  /* verilator lint_on UNUSEDSIGNAL */
  input logic [SYM_W-1:0] w1_start1;
  input logic [COUNT_W-1:0] w1_count1;
  input logic [SYM_W-1:0] w1_start2;
  input logic [COUNT_W-1:0] w1_count2;

  input logic w2_valid;
  output logic w2_ready;
  input logic [ITER_W-1:0] w2_iter;
  input logic w2_group_first;
  input logic w2_group_last;
  input logic w2_iter_last;
  input logic [CS_ADDR_W-1:0] w2_state_addr;
  input logic [EDGE_ADDR_W-1:0] w2_edge_addr;
  input logic [EDGE_W-1:0] w2_edge_pos;
  /* verilator lint_off UNUSEDSIGNAL */
  input logic [nbl_pkg::EXP_W-1:0] w2_exponent;
  /* verilator lint_on UNUSEDSIGNAL */
  input logic [SYM_W-1:0] w2_start1;
  input logic [COUNT_W-1:0] w2_count1;
  input logic [SYM_W-1:0] w2_start2;
  input logic [COUNT_W-1:0] w2_count2;

  input logic init_valid;
  output logic init_ready;
  input logic init_last;
  output logic out_ready;
  output logic done_valid;
  input logic done_ready;
  output nbl_pkg::status_e done_status;
  output logic [ITER_W-1:0] done_iterations;

  output logic app_rd_valid;
  output logic [SYM_W-1:0] app_rd_start;
  output logic [COUNT_W-1:0] app_rd_count;
  output logic run1_capture;
  output logic app_wr_valid;
  output logic [SYM_W-1:0] app_wr_start;
  output logic [COUNT_W-1:0] app_wr_count;
  output logic app_wr_second;
  output logic run2_hold;

  output logic perm_rd_valid;
  output logic [LANE_W-1:0] perm_rd_rot1;
  output logic [LANE_W-1:0] perm_rd_rot2;
  output logic [COUNT_W-1:0] perm_rd_split;
  output logic [P-1:0] perm_rd_exponent;
  output logic [PERM_SIDE_W-1:0] perm_rd_side;
  input logic perm_rd_out_valid;
  input logic [PERM_SIDE_W-1:0] perm_rd_out_side;
  output logic perm_wr_valid;
  output logic [LANE_W-1:0] perm_wr_rot1;
  output logic [LANE_W-1:0] perm_wr_rot2;
  output logic [COUNT_W-1:0] perm_wr_split;
  output logic [P-1:0] perm_wr_exponent;
  output logic [PERM_SIDE_W-1:0] perm_wr_side;
  input logic perm_wr_out_valid;
  input logic [PERM_SIDE_W-1:0] perm_wr_out_side;

  output logic [LANES-1:0] vnu_p1_valid;
  output logic [LANES-1:0] vnu_p2_valid;
  output logic [P-1:0] vnu_exponent;
  output logic [EDGE_W-1:0] vnu_edge;
  output logic vnu_first;
  output logic vnu_new_direct;
  input logic [LANES-1:0] vnu_p1_out_valid;
  input logic [LANES-1:0][P-1:0] vnu_p1_app_dec;
  input logic [LANES-1:0] vnu_p2_out_valid;
  input logic [LANES-1:0] vnu_p2_flip;
  input logic [LANES-1:0][P-1:0] vnu_p2_y_new;

  output logic cnu_flush;
  output logic [LANES-1:0] cnu_in_valid;
  input logic [LANES-1:0] cnu_in_ready;
  output logic [EDGE_W-1:0] cnu_in_edge;
  output logic cnu_in_last;
  input logic [LANES-1:0] cnu_out_valid;
  output logic [LANES-1:0] cnu_out_ready;

  output logic state_hold;
  output logic state_en;
  output logic state_we;
  output logic [CS_ADDR_W-1:0] state_addr;
  output logic state_from_cnu;
  output logic edge_en;
  output logic edge_we;
  output logic [EDGE_ADDR_W-1:0] edge_addr;
  output logic [LANES-1:0][P-1:0] edge_wdata;

  typedef enum logic [2:0] {
    CTRL_IDLE,
    CTRL_INIT,
    CTRL_RUN,
    CTRL_DRAIN,
    CTRL_DONE
  } ctrl_e;

  ctrl_e ctrl_state;
  logic awake;
  logic [SLOT_CYCLE_W-1:0] slot_cycle;
  logic job_et;
  logic [ITER_W-1:0] job_max_iter;
  logic running;
  logic stopping;
  logic job_fire;
  logic init_fire;

  // Interlocks and issue
  logic look_valid;
  logic look_group_first;
  logic look_blocked;
  logic state_written;
  logic [CS_ADDR_W-1:0] state_written_addr;
  logic issue1;
  logic issue2;
  logic vnu_busy;

  // Windows in flight and verdict
  logic [FIFO_COUNT_W-1:0] flight1_count;
  logic [FIFO_COUNT_W-1:0] flight2_count;
  logic flight_busy;
  logic pop1;
  logic pop2;
  logic write_allowed;
  logic [SYM_W-1:0] write_start1;
  logic [COUNT_W-1:0] write_count1;
  logic [SYM_W-1:0] write_start2;
  logic [COUNT_W-1:0] write_count2;
  logic [P-1:0] write_exponent;
  logic [EDGE_ADDR_W-1:0] write_edge_addr;

  // Write path
  logic write_idle;
  logic edge_write;
  logic [EDGE_ADDR_W-1:0] edge_write_addr;
  logic [LANES-1:0][P-1:0] edge_write_data;
  logic drained;

  assign running  = (ctrl_state == CTRL_RUN) && !stopping;
  assign decoding = (ctrl_state == CTRL_RUN) || (ctrl_state == CTRL_DRAIN);

  // Accept nothing until the first clock after reset
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) awake <= 1'b0;
    else awake <= 1'b1;
  end

  // Accept a job, its init rows and the done handshake
  assign job_ready = awake && (ctrl_state == CTRL_IDLE) && slot_ready[job.slot];
  assign job_fire = job_valid && job_ready;
  assign init_ready = (ctrl_state == CTRL_INIT);
  assign init_fire = init_valid && init_ready;
  assign out_ready = awake && ((ctrl_state == CTRL_IDLE) || (ctrl_state == CTRL_INIT)
      || (ctrl_state == CTRL_DONE)) && !init_fire;
  assign done_valid = (ctrl_state == CTRL_DONE);

  // The lanes and nbl_perm load their copies of the field from the input of its register
  assign field_next = (ctrl_state == CTRL_IDLE && job_fire) ? job.p : field_p;
  assign code_start = job_fire;
  assign drained = !flight_busy && write_idle;
  assign code_flush = (ctrl_state == CTRL_DRAIN) && drained;
  assign cnu_flush = code_flush;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctrl_state <= CTRL_IDLE;
      job_et <= 1'b0;
      job_max_iter <= '0;
      field_p <= FIELD_W'(nbl_pkg::P_MAX);
    end else begin
      case (ctrl_state)
        CTRL_IDLE: begin
          if (job_fire) begin
            job_et <= job.et;
            job_max_iter <= job.max_iter;
            field_p <= job.p;
            ctrl_state <= CTRL_INIT;
          end
        end
        CTRL_INIT: begin
          if (init_fire && init_last) ctrl_state <= (job_max_iter == '0) ? CTRL_DONE : CTRL_RUN;
        end
        CTRL_RUN: begin
          if (stopping) ctrl_state <= CTRL_DRAIN;
        end
        CTRL_DRAIN: begin
          if (drained) ctrl_state <= CTRL_DONE;
        end
        default: begin
          if (done_ready) ctrl_state <= CTRL_IDLE;
        end
      endcase
    end
  end

  // Count the cycles of the slot
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) slot_cycle <= '0;
    else if (ctrl_state != CTRL_RUN && ctrl_state != CTRL_DRAIN) slot_cycle <= '0;
    else slot_cycle <= slot_cycle + 1'b1;
  end

  // Mark variables and check-state words between their read and their write
  nbl_ctrl_lock #(
      .CFG(CFG)
  ) u_lock (
      .clk               (clk),
      .rst_n             (rst_n),
      .clear_all         (code_flush),
      .slot_cycle        (slot_cycle),
      .w1_valid          (w1_valid),
      .w1_group_first    (w1_group_first),
      .w1_state_addr     (w1_state_addr),
      .w1_start1         (w1_start1),
      .w1_count1         (w1_count1),
      .w1_start2         (w1_start2),
      .w1_count2         (w1_count2),
      .issue             (issue1),
      .wr_valid          (app_wr_valid),
      .wr_start          (app_wr_start),
      .wr_count          (app_wr_count),
      .state_written     (state_written),
      .state_written_addr(state_written_addr),
      .look_valid        (look_valid),
      .look_group_first  (look_group_first),
      .look_blocked      (look_blocked)
  );

  // Decide and issue both phases, read the APP and lead each window to the lanes
  nbl_ctrl_issue #(
      .CFG        (CFG),
      .PERM_RD_LAT(PERM_RD_LAT),
      .PERM_SIDE_W(PERM_SIDE_W),
      .INFLIGHT   (INFLIGHT),
      .CNU_CHECKS (CNU_CHECKS)
  ) u_issue (
      .clk               (clk),
      .rst_n             (rst_n),
      .slot_cycle        (slot_cycle),
      .running           (running),
      .decoding          (decoding),
      .flush             (code_flush),
      .w1_valid          (w1_valid),
      .w1_iter           (w1_iter),
      .w1_group_first    (w1_group_first),
      .w1_group_last     (w1_group_last),
      .w1_state_addr     (w1_state_addr),
      .w1_edge_addr      (w1_edge_addr),
      .w1_edge_pos       (w1_edge_pos),
      .w1_exponent       (w1_exponent[P-1:0]),
      .w1_start1         (w1_start1),
      .w1_count1         (w1_count1),
      .w1_start2         (w1_start2),
      .w1_count2         (w1_count2),
      .w2_valid          (w2_valid),
      .w2_iter           (w2_iter),
      .w2_group_first    (w2_group_first),
      .w2_group_last     (w2_group_last),
      .w2_state_addr     (w2_state_addr),
      .w2_edge_addr      (w2_edge_addr),
      .w2_edge_pos       (w2_edge_pos),
      .w2_exponent       (w2_exponent[P-1:0]),
      .w2_start1         (w2_start1),
      .w2_count1         (w2_count1),
      .w2_start2         (w2_start2),
      .w2_count2         (w2_count2),
      .look_valid        (look_valid),
      .look_group_first  (look_group_first),
      .look_blocked      (look_blocked),
      .flight1_count     (flight1_count),
      .flight2_count     (flight2_count),
      .cnu_out_valid     (cnu_out_valid),
      .issue1            (issue1),
      .issue2            (issue2),
      .app_rd_valid      (app_rd_valid),
      .app_rd_start      (app_rd_start),
      .app_rd_count      (app_rd_count),
      .run1_capture      (run1_capture),
      .app_wr_valid      (app_wr_valid),
      .perm_rd_valid     (perm_rd_valid),
      .perm_rd_rot1      (perm_rd_rot1),
      .perm_rd_rot2      (perm_rd_rot2),
      .perm_rd_split     (perm_rd_split),
      .perm_rd_exponent  (perm_rd_exponent),
      .perm_rd_side      (perm_rd_side),
      .perm_rd_out_valid (perm_rd_out_valid),
      .perm_rd_out_side  (perm_rd_out_side),
      .vnu_busy          (vnu_busy),
      .vnu_p1_valid      (vnu_p1_valid),
      .vnu_p2_valid      (vnu_p2_valid),
      .vnu_exponent      (vnu_exponent),
      .vnu_edge          (vnu_edge),
      .vnu_first         (vnu_first),
      .vnu_new_direct    (vnu_new_direct),
      .cnu_out_ready     (cnu_out_ready),
      .state_hold        (state_hold),
      .state_written     (state_written),
      .state_written_addr(state_written_addr),
      .state_en          (state_en),
      .state_we          (state_we),
      .state_addr        (state_addr),
      .state_from_cnu    (state_from_cnu),
      .edge_write        (edge_write),
      .edge_write_addr   (edge_write_addr),
      .edge_write_data   (edge_write_data),
      .edge_en           (edge_en),
      .edge_we           (edge_we),
      .edge_addr         (edge_addr),
      .edge_wdata        (edge_wdata)
  );

  assign w1_ready = issue1;
  assign w2_ready = issue2;

  // Track the windows through the lanes, feed the CNUs and judge each iteration
  assign pop1 = vnu_p1_out_valid[0];
  assign pop2 = vnu_p2_out_valid[0];

  nbl_ctrl_verdict #(
      .CFG     (CFG),
      .INFLIGHT(INFLIGHT)
  ) u_verdict (
      .clk             (clk),
      .rst_n           (rst_n),
      .field_p         (field_p),
      .job_fire        (job_fire),
      .job_et          (job_et),
      .job_max_iter    (job_max_iter),
      .running         (running),
      .issue1          (issue1),
      .w1_iter         (w1_iter),
      .w1_iter_last    (w1_iter_last),
      .w1_group_first  (w1_group_first),
      .w1_group_last   (w1_group_last),
      .w1_edge_pos     (w1_edge_pos),
      .issue2          (issue2),
      .w2_iter         (w2_iter),
      .w2_iter_last    (w2_iter_last),
      .w2_edge_addr    (w2_edge_addr),
      .w2_exponent     (w2_exponent[P-1:0]),
      .w2_start1       (w2_start1),
      .w2_count1       (w2_count1),
      .w2_start2       (w2_start2),
      .w2_count2       (w2_count2),
      .flight1_count   (flight1_count),
      .flight2_count   (flight2_count),
      .busy            (flight_busy),
      .pop1            (pop1),
      .vnu_p1_out_valid(vnu_p1_out_valid),
      .vnu_p1_app_dec  (vnu_p1_app_dec),
      .pop2            (pop2),
      .vnu_p2_out_valid(vnu_p2_out_valid),
      .vnu_p2_flip     (vnu_p2_flip),
      .cnu_in_valid    (cnu_in_valid),
      .cnu_in_edge     (cnu_in_edge),
      .cnu_in_last     (cnu_in_last),
      .write_allowed   (write_allowed),
      .write_start1    (write_start1),
      .write_count1    (write_count1),
      .write_start2    (write_start2),
      .write_count2    (write_count2),
      .write_exponent  (write_exponent),
      .write_edge_addr (write_edge_addr),
      .stopping        (stopping),
      .done_status     (done_status),
      .done_iterations (done_iterations)
  );

  // Write the new vectors and edge decisions
  nbl_ctrl_write #(
      .CFG              (CFG),
      .PERM_SIDE_W      (PERM_SIDE_W),
      .EDGE_WRITE_PARITY(EDGE_WRITE_PARITY)
  ) u_write (
      .clk              (clk),
      .rst_n            (rst_n),
      .slot_parity      (slot_cycle[0]),
      .in_valid         (pop2),
      .in_write         (write_allowed),
      .in_start1        (write_start1),
      .in_count1        (write_count1),
      .in_start2        (write_start2),
      .in_count2        (write_count2),
      .in_exponent      (write_exponent),
      .in_edge_addr     (write_edge_addr),
      .in_y_new         (vnu_p2_y_new),
      .perm_wr_valid    (perm_wr_valid),
      .perm_wr_rot1     (perm_wr_rot1),
      .perm_wr_rot2     (perm_wr_rot2),
      .perm_wr_split    (perm_wr_split),
      .perm_wr_exponent (perm_wr_exponent),
      .perm_wr_side     (perm_wr_side),
      .perm_wr_out_valid(perm_wr_out_valid),
      .perm_wr_out_side (perm_wr_out_side),
      .app_wr_valid     (app_wr_valid),
      .app_wr_start     (app_wr_start),
      .app_wr_count     (app_wr_count),
      .app_wr_second    (app_wr_second),
      .run2_hold        (run2_hold),
      .edge_write       (edge_write),
      .edge_write_addr  (edge_write_addr),
      .edge_write_data  (edge_write_data),
      .idle             (write_idle)
  );

`ifndef SYNTHESIS
  // Each bank serves at most two runs of one stream in a half-slot, and two writes in a slot
  localparam int unsigned BANK_USES = 2;
  localparam int unsigned BANK_COUNT_W = $clog2(BANK_USES + 1);

  logic [LANES-1:0][BANK_COUNT_W-1:0] bank_reads;
  logic [LANES-1:0][BANK_COUNT_W-1:0] bank_writes;
  logic [LANES-1:0] read_banks;
  logic [LANES-1:0] write_banks;

  function automatic logic in_run(logic [LANE_W-1:0] bank, logic [LANE_W-1:0] run_rot,
                                  logic [COUNT_W-1:0] run_count);
    logic [LANE_W-1:0] distance;
    distance = bank - run_rot;
    return ({1'b0, distance} < run_count);
  endfunction

  always_comb begin
    for (int unsigned bank = 0; bank < LANES; bank++) begin
      read_banks[bank] = app_rd_valid &&
          in_run(LANE_W'(bank), app_rd_start[LANE_W-1:0], app_rd_count);
      write_banks[bank] = app_wr_valid &&
          in_run(LANE_W'(bank), app_wr_start[LANE_W-1:0], app_wr_count);
    end
  end

  // Count bank reads per stream half-slot and bank writes per slot
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bank_reads  <= '0;
      bank_writes <= '0;
    end else begin
      for (int unsigned bank = 0; bank < LANES; bank++) begin
        if (slot_cycle[0]) bank_reads[bank] <= '0;
        else bank_reads[bank] <= bank_reads[bank] + BANK_COUNT_W'(read_banks[bank]);
        if (slot_cycle == SLOT_CYCLE_W'(3)) bank_writes[bank] <= '0;
        else bank_writes[bank] <= bank_writes[bank] + BANK_COUNT_W'(write_banks[bank]);
      end
    end
  end

  always_comb begin
    for (int unsigned bank = 0; bank < LANES; bank++) begin
      assert (!rst_n || !decoding || (32'(bank_reads[bank]) + 32'(read_banks[bank]) <= BANK_USES))
      else $error("nbl_ctrl: bank %0d read more than twice by one stream in a slot", bank);
      assert (!rst_n || !decoding || (32'(bank_writes[bank]) + 32'(write_banks[bank]) <= BANK_USES))
      else $error("nbl_ctrl: bank %0d written more than twice in a slot", bank);
    end
  end

  // Never drop a vector at a CNU
  assert property (@(posedge clk) disable iff (!rst_n) (cnu_in_valid & ~cnu_in_ready) == '0)
  else $error("nbl_ctrl: CNU lanes %b not ready for a vector", cnu_in_valid & ~cnu_in_ready);
  assert property (@(posedge clk) disable iff (!rst_n) (cnu_out_ready & ~cnu_out_valid) == '0)
  else $error("nbl_ctrl: CNU lanes %b have no state for phase 2", cnu_out_ready & ~cnu_out_valid);

  // Accept nothing in reset
  assert property (@(posedge clk) !rst_n |-> !job_ready && !init_ready && !out_ready && !done_valid)
  else $error("nbl_ctrl: a port accepts a transfer in reset");

  // Hold handshakes stable
  assert property (@(posedge clk) disable iff (!rst_n)
      done_valid && !done_ready |=> done_valid && $stable(
      done_status
  ) && $stable(
      done_iterations
  ))
  else $error("nbl_ctrl: done changed while stalled");
  assert property (@(posedge clk) disable iff (!rst_n) out_ready |-> !decoding);

  // Report only OK or MAX_ITER
  assert property (@(posedge clk) disable iff (!rst_n)
      done_valid |-> done_status == nbl_pkg::STATUS_OK || done_status == nbl_pkg::STATUS_MAX_ITER);

  // Issue no iteration past max_iter
  assert property (@(posedge clk) disable iff (!rst_n) issue1 |-> w1_iter <= job_max_iter)
  else $error("nbl_ctrl: phase 1 of iteration %0d issued past max_iter", w1_iter);
  assert property (@(posedge clk) disable iff (!rst_n) issue2 |-> w2_iter <= job_max_iter)
  else $error("nbl_ctrl: phase 2 of iteration %0d issued past max_iter", w2_iter);

  // Keep decode vectors out of the lanes and the write path outside decoding, so an init never meets them
  assert property (@(posedge clk) disable iff (!rst_n)
      !decoding |-> !flight_busy && write_idle && !vnu_busy)
  else $error("nbl_ctrl: decode work in flight in state %s", ctrl_state.name());

  // Count jobs accepted after a decode that ran to max_iter and drained its write path
  logic drain_waited;
  logic max_iter_drained;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drain_waited <= 1'b0;
      max_iter_drained <= 1'b0;
    end else begin
      if (job_fire) drain_waited <= 1'b0;
      else if (ctrl_state == CTRL_DRAIN && !drained) drain_waited <= 1'b1;
      if (job_fire) max_iter_drained <= 1'b0;
      else if (done_valid && done_ready)
        max_iter_drained <= drain_waited && (done_iterations == job_max_iter);
    end
  end

  int unsigned init_after_max_iter_drain_hits = 0;
  init_after_max_iter_drain :
  cover property (@(posedge clk) disable iff (!rst_n) job_fire && max_iter_drained)
    init_after_max_iter_drain_hits++;
`endif

endmodule

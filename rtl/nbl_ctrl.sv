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

  localparam int unsigned LANES = CFG.LANES;
  localparam int unsigned LANE_W = (LANES > 1) ? nbl_pkg::clog2(LANES) : 1;
  localparam int unsigned SLOTS = nbl_pkg::SLOTS;
  localparam int unsigned ITER_W = nbl_pkg::ITER_W;
  localparam int unsigned EDGE_W = nbl_pkg::EDGE_W;
  localparam int unsigned SYM_W = nbl_pkg::SYM_W;
  localparam int unsigned CS_WORDS = nbl_pkg::CHECK_ROWS_MAX / LANES;
  localparam int unsigned CS_ADDR_W = nbl_pkg::clog2(CS_WORDS);
  localparam int unsigned EDGE_WORDS = nbl_pkg::EDGES_MAX / LANES;
  localparam int unsigned EDGE_ADDR_W = nbl_pkg::clog2(EDGE_WORDS);
  localparam int unsigned COUNT_W = LANE_W + 1;
  localparam int unsigned DELAY = PERM_RD_LAT + 2;
  localparam int unsigned CHECK_W = nbl_pkg::clog2(CNU_CHECKS + 1);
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
  output logic [2:0] field_p;
  output logic [2:0] field_next;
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
  input logic [5:0] w1_exponent;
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
  input logic [5:0] w2_exponent;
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
  output logic [5:0] perm_rd_exponent;
  output logic [PERM_SIDE_W-1:0] perm_rd_side;
  input logic perm_rd_out_valid;
  input logic [PERM_SIDE_W-1:0] perm_rd_out_side;
  output logic perm_wr_valid;
  output logic [LANE_W-1:0] perm_wr_rot1;
  output logic [LANE_W-1:0] perm_wr_rot2;
  output logic [COUNT_W-1:0] perm_wr_split;
  output logic [5:0] perm_wr_exponent;
  output logic [PERM_SIDE_W-1:0] perm_wr_side;
  input logic perm_wr_out_valid;
  input logic [PERM_SIDE_W-1:0] perm_wr_out_side;

  output logic [LANES-1:0] vnu_p1_valid;
  output logic [LANES-1:0] vnu_p2_valid;
  output logic [5:0] vnu_exponent;
  output logic [EDGE_W-1:0] vnu_edge;
  output logic vnu_first;
  output logic vnu_new_direct;
  input logic [LANES-1:0] vnu_p1_out_valid;
  input logic [LANES-1:0][5:0] vnu_p1_app_dec;
  input logic [LANES-1:0] vnu_p2_out_valid;
  input logic [LANES-1:0] vnu_p2_flip;
  input logic [LANES-1:0][5:0] vnu_p2_y_new;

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
  output logic [LANES-1:0][5:0] edge_wdata;

  typedef enum logic [2:0] {
    CTRL_IDLE,
    CTRL_INIT,
    CTRL_RUN,
    CTRL_DRAIN,
    CTRL_DONE
  } ctrl_e;

  // Window on its way from issue to the VNU input
  typedef struct packed {
    logic valid;
    logic phase2;
    logic first;
    logic group_first;
    logic group_last;
    logic [EDGE_W-1:0] edge_pos;
    logic [5:0] exponent;
    logic [COUNT_W-1:0] active;
    logic [EDGE_ADDR_W-1:0] edge_addr;
    logic [CS_ADDR_W-1:0] state_addr;
  } delay_t;

  // Phase-1 window between issue and the VNU output
  typedef struct packed {
    logic [ITER_W-1:0] iter;
    logic iter_last;
    logic group_first;
    logic group_last;
    logic [EDGE_W-1:0] edge_pos;
  } flight1_t;

  // Phase-2 window between issue and the VNU output
  typedef struct packed {
    logic [ITER_W-1:0] iter;
    logic iter_last;
    logic [EDGE_ADDR_W-1:0] edge_addr;
    logic [5:0] exponent;
    logic [SYM_W-1:0] start1;
    logic [COUNT_W-1:0] count1;
    logic [SYM_W-1:0] start2;
    logic [COUNT_W-1:0] count2;
  } flight2_t;

  ctrl_e ctrl_state;
  logic awake;
  logic [1:0] slot_cycle;
  logic job_et;
  logic [ITER_W-1:0] job_max_iter;
  logic running;
  logic stopping;
  logic job_fire;
  logic init_fire;

  // Interlocks
  logic [CHECK_W-1:0] cnu_checks;
  logic look_valid;
  logic look_group_first;
  logic look_blocked;
  logic state_written;
  logic go1;
  logic go2;
  logic issue1;
  logic issue2;

  // Issued windows
  logic cur1_valid;
  logic [SYM_W-1:0] cur1_start2;
  logic [COUNT_W-1:0] cur1_count2;
  logic [LANE_W-1:0] cur1_rot1;
  logic [COUNT_W-1:0] cur1_count1;
  logic [5:0] cur1_exponent;
  logic cur2_valid;
  logic [SYM_W-1:0] cur2_start2;
  logic [COUNT_W-1:0] cur2_count2;
  logic [LANE_W-1:0] cur2_rot1;
  logic [COUNT_W-1:0] cur2_count1;
  logic [5:0] cur2_exponent;
  delay_t delay_in;
  delay_t delay_line[DELAY];
  // Each tap uses only the fields of its own step
  /* verilator lint_off UNUSEDSIGNAL */
  delay_t ram_read;
  delay_t vnu_in;
  /* verilator lint_on UNUSEDSIGNAL */

  // In flight through the VNU
  flight1_t flight1_in;
  flight1_t flight1_out;
  flight2_t flight2_in;
  flight2_t flight2_out;
  logic [FIFO_COUNT_W-1:0] flight1_count;
  logic [FIFO_COUNT_W-1:0] flight2_count;
  logic flight1_ready;
  logic flight2_ready;
  logic flight1_valid;
  logic flight2_valid;
  logic pop1;
  logic pop2;
  logic [COUNT_W-1:0] pop1_active;
  logic [COUNT_W-1:0] pop2_active;

  // Syndrome, flips and verdict
  logic [LANES-1:0][5:0] syndrome;
  logic [LANES-1:0][5:0] syndrome_next;
  logic row_failed;
  logic [1:0] unsatisfied;
  logic [1:0] flipped;
  logic write_allowed;
  logic flip_now;
  logic verdict_clean;
  logic verdict_stop;
  logic [ITER_W-1:0] allow_iter;

  // Write path
  logic write_idle;
  logic edge_write;
  logic [EDGE_ADDR_W-1:0] edge_write_addr;
  logic [LANES-1:0][5:0] edge_write_data;
  logic drained;

  function automatic logic [LANES-1:0] lane_mask(logic [COUNT_W-1:0] active);
    logic [LANES-1:0] mask;
    for (int unsigned lane = 0; lane < LANES; lane++) mask[lane] = (COUNT_W'(lane) < active);
    return mask;
  endfunction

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
  assign drained = !flight1_valid && !flight2_valid && write_idle;
  assign code_flush = (ctrl_state == CTRL_DRAIN) && drained;
  assign cnu_flush = code_flush;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctrl_state <= CTRL_IDLE;
      job_et <= 1'b0;
      job_max_iter <= '0;
      field_p <= 3'd6;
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
  assign state_written = vnu_in.valid && vnu_in.phase2 && vnu_in.group_last;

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
      .state_written_addr(vnu_in.state_addr),
      .look_valid        (look_valid),
      .look_group_first  (look_group_first),
      .look_blocked      (look_blocked)
  );

  // Decide phase 1 in cycle 3
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      go1 <= 1'b0;
    end else if (slot_cycle == 2'd3) begin
      go1 <= running && look_valid && w1_valid && !look_blocked
          && !(look_group_first && (cnu_checks >= CHECK_W'(CNU_CHECKS)))
          && (flight1_count < FIFO_COUNT_W'(INFLIGHT));
    end else begin
      go1 <= 1'b0;
    end
  end

  // Decide phase 2 in cycle 1: a new group needs its check state from every active lane
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      go2 <= 1'b0;
    end else if (slot_cycle == 2'd1) begin
      go2 <= running && w2_valid &&
          (!w2_group_first || ((cnu_out_valid | ~lane_mask(w2_count1 + w2_count2)) == '1)) &&
          (flight2_count < FIFO_COUNT_W'(INFLIGHT));
    end else begin
      go2 <= 1'b0;
    end
  end

  assign issue1   = go1 && (slot_cycle == 2'd0) && running;
  assign issue2   = go2 && (slot_cycle == 2'd2) && running;
  assign w1_ready = issue1;
  assign w2_ready = issue2;

  // Count check nodes held by the CNUs. A group starts only while they hold fewer than two,
  // because the VNU output cannot wait and a CNU with both trellis buffers taken would stall it.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) cnu_checks <= '0;
    else if (code_flush) cnu_checks <= '0;
    else
      cnu_checks <= cnu_checks + CHECK_W'(issue1 && w1_group_first) - CHECK_W'(issue2 && w2_group_first);
  end

  // Hold the issued windows for their second read and the permutation input
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cur1_valid <= 1'b0;
      cur2_valid <= 1'b0;
    end else begin
      if (slot_cycle == 2'd0) cur1_valid <= issue1;
      if (slot_cycle == 2'd2) cur2_valid <= issue2;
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
      2'd0: begin
        app_rd_valid = issue1;
      end
      2'd1: begin
        app_rd_valid = cur1_valid && (cur1_count2 != '0);
        app_rd_start = cur1_start2;
        app_rd_count = cur1_count2;
      end
      2'd2: begin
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
    if (slot_cycle == 2'd0) begin
      perm_rd_valid = cur2_valid;
      perm_rd_rot1 = cur2_rot1;
      perm_rd_rot2 = cur2_start2[LANE_W-1:0];
      perm_rd_split = cur2_count1;
      perm_rd_exponent = cur2_exponent;
      perm_rd_side[PERM_SIDE_W-1] = 1'b1;
    end else begin
      perm_rd_valid = cur1_valid && (slot_cycle == 2'd2);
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

  assign vnu_exponent = vnu_in.exponent;
  assign vnu_edge = vnu_in.edge_pos;
  assign vnu_first = vnu_in.first;
  assign vnu_new_direct = vnu_in.group_first;
  assign state_hold = vnu_in.valid && vnu_in.phase2 && vnu_in.group_first;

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

  // Track windows until the VNU returns them
  always_comb begin
    flight1_in.iter = w1_iter;
    flight1_in.iter_last = w1_iter_last;
    flight1_in.group_first = w1_group_first;
    flight1_in.group_last = w1_group_last;
    flight1_in.edge_pos = w1_edge_pos;
    flight2_in.iter = w2_iter;
    flight2_in.iter_last = w2_iter_last;
    flight2_in.edge_addr = w2_edge_addr;
    flight2_in.exponent = w2_exponent;
    flight2_in.start1 = w2_start1;
    flight2_in.count1 = w2_count1;
    flight2_in.start2 = w2_start2;
    flight2_in.count2 = w2_count2;
  end

  assign pop1 = vnu_p1_out_valid[0];
  assign pop2 = vnu_p2_out_valid[0];

  nbl_fifo #(
      .DEPTH(INFLIGHT),
      .WIDTH($bits(flight1_t))
  ) u_flight1 (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (1'b0),
      .in_valid (issue1),
      .in_ready (flight1_ready),
      .in_data  (flight1_in),
      .out_valid(flight1_valid),
      .out_ready(pop1),
      .out_data (flight1_out),
      .count    (flight1_count)
  );

  nbl_fifo #(
      .DEPTH(INFLIGHT),
      .WIDTH($bits(flight2_t))
  ) u_flight2 (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (1'b0),
      .in_valid (issue2),
      .in_ready (flight2_ready),
      .in_data  (flight2_in),
      .out_valid(flight2_valid),
      .out_ready(pop2),
      .out_data (flight2_out),
      .count    (flight2_count)
  );

  // Feed the CNUs and accumulate each row's syndrome on the decisions read
  assign pop1_active  = COUNT_W'($countones(vnu_p1_out_valid));
  assign cnu_in_valid = (ctrl_state == CTRL_RUN && !stopping) ? vnu_p1_out_valid : '0;
  assign cnu_in_edge  = flight1_out.edge_pos;
  assign cnu_in_last  = flight1_out.group_last;

  always_comb begin
    row_failed = 1'b0;
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      syndrome_next[lane] = (flight1_out.group_first ? 6'd0 : syndrome[lane]) ^
          nbl_pkg::to_poly(field_p, vnu_p1_app_dec[lane]);
      if (vnu_p1_out_valid[lane] && (syndrome_next[lane] != '0)) row_failed = 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (pop1) syndrome <= syndrome_next;
  end

  // Gate the writes of an iteration on the verdict of the one before
  assign pop2_active = COUNT_W'($countones(vnu_p2_out_valid));
  assign write_allowed = (flight2_out.iter <= allow_iter);
  assign flip_now = |(vnu_p2_flip & vnu_p2_out_valid);
  assign verdict_clean = !unsatisfied[flight2_out.iter[0]] && !flipped[flight2_out.iter[0]] && !flip_now;
  assign verdict_stop = (job_et && verdict_clean) || (flight2_out.iter == job_max_iter);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      unsatisfied <= '0;
      flipped <= '0;
      allow_iter <= '0;
      stopping <= 1'b0;
      done_status <= nbl_pkg::STATUS_OK;
      done_iterations <= '0;
    end else if (job_fire) begin
      unsatisfied <= '0;
      flipped <= '0;
      allow_iter <= ITER_W'(1);
      stopping <= 1'b0;
      done_status <= nbl_pkg::STATUS_MAX_ITER;
      done_iterations <= '0;
    end else begin
      if (pop1 && flight1_out.group_last && row_failed) unsatisfied[flight1_out.iter[0]] <= 1'b1;
      if (pop2 && flip_now) flipped[flight2_out.iter[0]] <= 1'b1;
      if (pop2 && write_allowed && flight2_out.iter_last && !stopping) begin
        unsatisfied[flight2_out.iter[0]] <= 1'b0;
        flipped[flight2_out.iter[0]] <= 1'b0;
        if (verdict_stop) begin
          stopping <= 1'b1;
          done_status <= verdict_clean ? nbl_pkg::STATUS_OK : nbl_pkg::STATUS_MAX_ITER;
          done_iterations <= flight2_out.iter;
        end else begin
          allow_iter <= flight2_out.iter + 1'b1;
        end
      end
    end
  end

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
      .in_start1        (flight2_out.start1),
      .in_count1        (flight2_out.count1),
      .in_start2        (flight2_out.start2),
      .in_count2        (flight2_out.count2),
      .in_exponent      (flight2_out.exponent),
      .in_edge_addr     (flight2_out.edge_addr),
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
  logic [LANES-1:0][1:0] bank_reads;
  logic [LANES-1:0][1:0] bank_writes;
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
        else bank_reads[bank] <= bank_reads[bank] + 2'(read_banks[bank]);
        if (slot_cycle == 2'd3) bank_writes[bank] <= '0;
        else bank_writes[bank] <= bank_writes[bank] + 2'(write_banks[bank]);
      end
    end
  end

  always_comb begin
    for (int unsigned bank = 0; bank < LANES; bank++) begin
      assert (!rst_n || !decoding || (32'(bank_reads[bank]) + 32'(read_banks[bank]) <= 2))
      else $error("nbl_ctrl: bank %0d read more than twice by one stream in a slot", bank);
      assert (!rst_n || !decoding || (32'(bank_writes[bank]) + 32'(write_banks[bank]) <= 2))
      else $error("nbl_ctrl: bank %0d written more than twice in a slot", bank);
    end
  end

  // Write no iteration before the verdict on the one before
  assert property (@(posedge clk) disable iff (!rst_n) pop2 && !stopping |-> write_allowed)
  else $error("nbl_ctrl: iteration %0d reached its write before the verdict", flight2_out.iter);
  assert property (@(posedge clk) !rst_n || !(pop2 && !stopping && !write_allowed));

  // Judge an iteration only after its last check row was evaluated
  logic [ITER_W-1:0] checked_iter;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) checked_iter <= '0;
    else if (job_fire) checked_iter <= '0;
    else if (pop1 && flight1_out.iter_last) checked_iter <= flight1_out.iter;
  end

  assert property (@(posedge clk) disable iff (!rst_n)
      pop2 && write_allowed && flight2_out.iter_last && !stopping |-> checked_iter >= flight2_out.iter)
  else
    $error("nbl_ctrl: verdict on iteration %0d before its syndrome was complete", flight2_out.iter);
  // Keep the permutation in step with the schedule
  assert property (@(posedge clk) disable iff (!rst_n)
      perm_rd_out_valid == vnu_in.valid && (!vnu_in.valid || perm_rd_out_side[PERM_SIDE_W-1] == vnu_in.phase2))
  else $error("nbl_ctrl: permutation output out of step with the slot schedule");

  // Keep VNU outputs paired with their windows
  assert property (@(posedge clk) disable iff (!rst_n) pop1 |-> flight1_valid
      && vnu_p1_out_valid == lane_mask(
      pop1_active
  ))
  else $error("nbl_ctrl: phase-1 VNU output without a window");
  assert property (@(posedge clk) disable iff (!rst_n) pop2 |-> flight2_valid
      && pop2_active == flight2_out.count1 + flight2_out.count2
      && vnu_p2_out_valid == lane_mask(
      pop2_active
  ))
  else $error("nbl_ctrl: phase-2 VNU output without a window");
  assert property (@(posedge clk) disable iff (!rst_n) issue1 |-> flight1_ready);
  assert property (@(posedge clk) disable iff (!rst_n) issue2 |-> flight2_ready);

  // Never drop a vector at a CNU
  assert property (@(posedge clk) disable iff (!rst_n) (cnu_in_valid & ~cnu_in_ready) == '0)
  else $error("nbl_ctrl: CNU lanes %b not ready for a vector", cnu_in_valid & ~cnu_in_ready);
  assert property (@(posedge clk) disable iff (!rst_n) (cnu_out_ready & ~cnu_out_valid) == '0)
  else $error("nbl_ctrl: CNU lanes %b have no state for phase 2", cnu_out_ready & ~cnu_out_valid);
  assert property (@(posedge clk) disable iff (!rst_n) 32'(cnu_checks) <= CNU_CHECKS);

  // Keep RAM accesses apart
  assert property (@(posedge clk) disable iff (!rst_n) !(ram_read.valid && state_written))
  else $error("nbl_ctrl: check-state read and write in one cycle");
  assert property (@(posedge clk) disable iff (!rst_n) !(ram_read.valid && edge_write))
  else $error("nbl_ctrl: edge read and write in one cycle");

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

  // Enter phase-1 vectors in cycle 0 and phase-2 vectors in cycle 2 of the slot
  assert property (@(posedge clk) disable iff (!rst_n)
      vnu_in.valid |-> slot_cycle == (vnu_in.phase2 ? 2'd2 : 2'd0))
  else $error("nbl_ctrl: vector enters the lanes in slot cycle %0d", slot_cycle);

  // Issue no iteration past max_iter
  assert property (@(posedge clk) disable iff (!rst_n) issue1 |-> w1_iter <= job_max_iter)
  else $error("nbl_ctrl: phase 1 of iteration %0d issued past max_iter", w1_iter);
  assert property (@(posedge clk) disable iff (!rst_n) issue2 |-> w2_iter <= job_max_iter)
  else $error("nbl_ctrl: phase 2 of iteration %0d issued past max_iter", w2_iter);

  // Keep decode vectors out of the lanes and the write path outside decoding, so an init never meets them
  assert property (@(posedge clk) disable iff (!rst_n)
      !decoding |-> !flight1_valid && !flight2_valid && write_idle && !vnu_in.valid)
  else $error("nbl_ctrl: decode work in flight in state %s", ctrl_state.name());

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
      slot_cycle == 2'd3 && running && look_valid && w1_valid && !look_blocked && look_group_first
      && cnu_checks >= CHECK_W'(CNU_CHECKS))
    phase1_held_by_check_nodes_hits++;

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

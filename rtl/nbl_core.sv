// Decode core

module nbl_core #(
    parameter nbl_pkg::cfg_t CFG = nbl_pkg::CFG_DEFAULT
) (
    clk,
    rst_n,
    slot_geom,
    table_req_valid,
    table_req_slot,
    table_req_index,
    table_rsp_valid,
    table_rsp_entry,
    commit_valid,
    commit_slot,
    commit_busy,
    job_valid,
    job_ready,
    job,
    chan_valid,
    chan_sym,
    chan_value,
    chan_last,
    done_valid,
    done_ready,
    done_status,
    done_iterations,
    out_valid,
    out_ready,
    out_row,
    out_rsp_valid,
    out_poly,
    out_changed
);

  localparam int unsigned P = CFG.GF_PMAX;
  localparam int unsigned Q = 1 << P;
  localparam int unsigned NM = CFG.NM;
  localparam int unsigned LANES = CFG.LANES;
  `include "nbl_types.svh"

  // Refuse a compile whose package widths differ from the core's
  localparam int unsigned ENVELOPE = nbl_pkg::envelope_of(P);
  if (nbl_pkg::P_MAX != ENVELOPE) begin : gen_field_check
    $error(
        "nbl_core: GF_PMAX %0d needs the field envelope %0d, the compile has %0d (set NBL_GF_PMAX)",
        P,
        ENVELOPE,
        nbl_pkg::P_MAX
    );
  end

  localparam int unsigned SLOTS = nbl_pkg::SLOTS;
  localparam int unsigned SLOT_W = nbl_pkg::SLOT_W;
  localparam int unsigned FIELD_W = nbl_pkg::FIELD_W;
  localparam int unsigned SYM_W = nbl_pkg::SYM_W;
  localparam int unsigned ITER_W = nbl_pkg::ITER_W;
  localparam int unsigned EDGE_W = nbl_pkg::EDGE_W;
  localparam int unsigned COUNT_W = LANE_W + 1;
  localparam int unsigned APP_WORDS = (nbl_pkg::N_MAX + LANES - 1) / LANES;
  localparam int unsigned APP_ADDR_W = nbl_pkg::clog2(APP_WORDS);
  localparam int unsigned CS_WORDS = nbl_pkg::CHECK_ROWS_MAX / LANES;
  localparam int unsigned CS_ADDR_W = nbl_pkg::clog2(CS_WORDS);
  localparam int unsigned EDGE_WORDS = nbl_pkg::EDGES_MAX / LANES;
  localparam int unsigned EDGE_ADDR_W = nbl_pkg::clog2(EDGE_WORDS);
  localparam int unsigned STATE_W = $bits(state_t);

  // Keep equal to the read latency of nbl_perm. The check-state and edge reads are timed to land
  // with the permutation output, and nbl_ctrl asserts that they do.
  localparam int unsigned PERM_RD_LAT = 2;
  localparam int unsigned PERM_SIDE_W = 2 + 2 * (SYM_W + COUNT_W);
  localparam int unsigned CHAN_SYMS = (LANES >= 8) ? 2 : 1;
  localparam int unsigned CHAN_SHIFT = (CHAN_SYMS == 2) ? 1 : 0;
  localparam int unsigned VNU_SIDE_W = SYM_W + 1;

  input logic clk;
  input logic rst_n;
  input nbl_pkg::geom_t [SLOTS-1:0] slot_geom;
  output logic table_req_valid;
  output logic [SLOT_W-1:0] table_req_slot;
  output logic [nbl_pkg::CIRC_W-1:0] table_req_index;
  input logic table_rsp_valid;
  input nbl_pkg::entry_t table_rsp_entry;
  input logic commit_valid;
  input logic [SLOT_W-1:0] commit_slot;
  output logic commit_busy;
  input logic job_valid;
  output logic job_ready;
  input nbl_pkg::job_t job;
  input logic chan_valid;
  input logic [SYM_W-1:0] chan_sym;
  input full_t [CHAN_SYMS-1:0] chan_value;
  input logic chan_last;
  output logic done_valid;
  input logic done_ready;
  output nbl_pkg::status_e done_status;
  output logic [ITER_W-1:0] done_iterations;
  input logic out_valid;
  output logic out_ready;
  input logic [SYM_W-1:0] out_row;
  output logic out_rsp_valid;
  output logic [LANES-1:0][nbl_pkg::P_MAX-1:0] out_poly;
  output logic [LANES-1:0] out_changed;

  // Code walk
  logic [SLOTS-1:0] slot_ready;
  logic code_start;
  logic code_flush;
  logic w1_valid;
  logic w1_ready;
  logic [ITER_W-1:0] w1_iter;
  logic w1_group_first;
  logic w1_group_last;
  logic w1_iter_last;
  logic [CS_ADDR_W-1:0] w1_state_addr;
  logic [EDGE_ADDR_W-1:0] w1_edge_addr;
  logic [EDGE_W-1:0] w1_edge_pos;
  logic [nbl_pkg::EXP_W-1:0] w1_exponent;
  logic [SYM_W-1:0] w1_start1;
  logic [COUNT_W-1:0] w1_count1;
  logic [SYM_W-1:0] w1_start2;
  logic [COUNT_W-1:0] w1_count2;
  logic w2_valid;
  logic w2_ready;
  logic [ITER_W-1:0] w2_iter;
  logic w2_group_first;
  logic w2_group_last;
  logic w2_iter_last;
  logic [CS_ADDR_W-1:0] w2_state_addr;
  logic [EDGE_ADDR_W-1:0] w2_edge_addr;
  logic [EDGE_W-1:0] w2_edge_pos;
  logic [nbl_pkg::EXP_W-1:0] w2_exponent;
  logic [SYM_W-1:0] w2_start1;
  logic [COUNT_W-1:0] w2_count1;
  logic [SYM_W-1:0] w2_start2;
  logic [COUNT_W-1:0] w2_count2;

  // Control
  logic [FIELD_W-1:0] field_p;
  logic [FIELD_W-1:0] field_next;
  logic decoding;
  logic ctrl_rd_valid;
  logic [SYM_W-1:0] ctrl_rd_start;
  logic [COUNT_W-1:0] ctrl_rd_count;
  logic run1_capture;
  logic ctrl_wr_valid;
  logic [SYM_W-1:0] ctrl_wr_start;
  logic [COUNT_W-1:0] ctrl_wr_count;
  logic ctrl_wr_second;
  logic run2_hold;
  logic state_hold;
  logic state_en;
  logic state_we;
  logic [CS_ADDR_W-1:0] state_addr;
  logic state_from_cnu;
  logic edge_en;
  logic edge_we;
  logic [EDGE_ADDR_W-1:0] edge_addr;
  logic [LANES-1:0][P-1:0] edge_wdata;

  // APP memory
  logic app_rd_valid;
  logic [SYM_W-1:0] app_rd_start;
  logic [COUNT_W-1:0] app_rd_count;
  logic [LANES-1:0] app_rd_bank_valid;
  vec_t [LANES-1:0] app_rd_bank_data;
  logic app_wr_valid;
  logic [SYM_W-1:0] app_wr_start;
  logic [COUNT_W-1:0] app_wr_count;
  vec_t [LANES-1:0] app_wr_bank_data;
  vec_t [LANES-1:0] run1_data;
  vec_t [LANES-1:0] run2_data;

  // Permutation
  logic perm_rd_valid;
  logic [LANE_W-1:0] perm_rd_rot1;
  logic [LANE_W-1:0] perm_rd_rot2;
  logic [COUNT_W-1:0] perm_rd_split;
  logic [P-1:0] perm_rd_exponent;
  logic [PERM_SIDE_W-1:0] perm_rd_side;
  logic perm_rd_out_valid;
  vec_t [LANES-1:0] perm_rd_lane;
  logic [PERM_SIDE_W-1:0] perm_rd_out_side;
  logic perm_wr_valid;
  logic [LANE_W-1:0] perm_wr_rot1;
  logic [LANE_W-1:0] perm_wr_rot2;
  logic [COUNT_W-1:0] perm_wr_split;
  logic [P-1:0] perm_wr_exponent;
  logic [PERM_SIDE_W-1:0] perm_wr_side;
  logic perm_wr_out_valid;
  vec_t [LANES-1:0] perm_wr_run1;
  vec_t [LANES-1:0] perm_wr_run2;
  logic [PERM_SIDE_W-1:0] perm_wr_out_side;

  // Lanes
  logic [LANES-1:0] vnu_p1_valid;
  logic [LANES-1:0] vnu_p2_valid;
  logic [P-1:0] vnu_exponent;
  logic [EDGE_W-1:0] vnu_edge;
  logic vnu_first;
  logic vnu_new_direct;
  logic [LANES-1:0] vnu_init_valid;
  logic [LANES-1:0][VNU_SIDE_W-1:0] vnu_init_side;
  logic [LANES-1:0] vnu_p1_out_valid;
  logic [LANES-1:0] vnu_p2_out_valid;
  logic [LANES-1:0] vnu_init_out_valid;
  vec_t [LANES-1:0] vnu_out_vec;
  logic [LANES-1:0][P-1:0] vnu_out_y;
  logic [LANES-1:0][P-1:0] vnu_out_dec;
  logic [LANES-1:0][P-1:0] vnu_out_app_dec;
  logic [LANES-1:0] vnu_out_flip;
  logic [LANES-1:0][VNU_SIDE_W-1:0] vnu_out_side;
  logic cnu_flush;
  logic [LANES-1:0] cnu_in_valid;
  logic [LANES-1:0] cnu_in_ready;
  logic [EDGE_W-1:0] cnu_in_edge;
  logic cnu_in_last;
  logic [LANES-1:0] cnu_out_valid;
  logic [LANES-1:0] cnu_out_ready;
  state_t [LANES-1:0] cnu_out_state;

  // Check states and edge decisions
  state_t [LANES-1:0] state_rdata;
  state_t [LANES-1:0] state_wdata;
  state_t [LANES-1:0] state_new;
  state_t [LANES-1:0] state_held;
  logic [LANES-1:0][P-1:0] edge_rdata;

  // Init and output paths
  logic init_valid;
  logic init_ready;
  logic [SYM_W-1:0] init_row;
  vec_t [LANES-1:0] init_vec;
  logic [LANES-1:0][P-1:0] init_chdec;
  logic init_last;
  logic init_fire;
  logic out_fire;
  logic out_read;
  logic chdec_en;
  logic [APP_ADDR_W-1:0] chdec_addr;
  logic [LANES-1:0][P-1:0] chdec_rdata;
  logic [FIELD_W-1:0] out_field_p;

  assign out_fire = out_valid && out_ready;

  // Send each channel vector to the lane of its symbol, tagged with its row
  for (genvar lane = 0; lane < LANES; lane++) begin : gen_chan
    assign vnu_init_valid[lane] = chan_valid &&
        ((chan_sym[LANE_W-1:0] >> CHAN_SHIFT) == LANE_W'(lane >> CHAN_SHIFT));
    assign vnu_init_side[lane] = {chan_sym >> LANE_W, chan_last};
  end

  // Write a row as its last lane delivers, when the other lanes still hold theirs
  assign init_valid = vnu_init_out_valid[LANES-1];
  assign {init_row, init_last} = vnu_out_side[LANES-1];
  assign init_vec = vnu_out_vec;
  assign init_chdec = vnu_out_dec;
  assign init_fire = init_valid && init_ready;

  nbl_code #(
      .CFG(CFG)
  ) u_code (
      .clk            (clk),
      .rst_n          (rst_n),
      .slot_geom      (slot_geom),
      .commit_valid   (commit_valid),
      .commit_slot    (commit_slot),
      .commit_busy    (commit_busy),
      .slot_ready     (slot_ready),
      .start          (code_start),
      .start_slot     (job.slot),
      .start_max_iter (job.max_iter),
      .flush          (code_flush),
      .table_req_valid(table_req_valid),
      .table_req_slot (table_req_slot),
      .table_req_index(table_req_index),
      .table_rsp_valid(table_rsp_valid),
      .table_rsp_entry(table_rsp_entry),
      .p1_valid       (w1_valid),
      .p1_ready       (w1_ready),
      .p1_iter        (w1_iter),
      .p1_group_first (w1_group_first),
      .p1_group_last  (w1_group_last),
      .p1_iter_last   (w1_iter_last),
      .p1_state_addr  (w1_state_addr),
      .p1_edge_addr   (w1_edge_addr),
      .p1_edge_pos    (w1_edge_pos),
      .p1_exponent    (w1_exponent),
      .p1_start1      (w1_start1),
      .p1_count1      (w1_count1),
      .p1_start2      (w1_start2),
      .p1_count2      (w1_count2),
      .p2_valid       (w2_valid),
      .p2_ready       (w2_ready),
      .p2_iter        (w2_iter),
      .p2_group_first (w2_group_first),
      .p2_group_last  (w2_group_last),
      .p2_iter_last   (w2_iter_last),
      .p2_state_addr  (w2_state_addr),
      .p2_edge_addr   (w2_edge_addr),
      .p2_edge_pos    (w2_edge_pos),
      .p2_exponent    (w2_exponent),
      .p2_start1      (w2_start1),
      .p2_count1      (w2_count1),
      .p2_start2      (w2_start2),
      .p2_count2      (w2_count2)
  );

  nbl_ctrl #(
      .CFG        (CFG),
      .PERM_RD_LAT(PERM_RD_LAT),
      .PERM_SIDE_W(PERM_SIDE_W)
  ) u_ctrl (
      .clk              (clk),
      .rst_n            (rst_n),
      .job_valid        (job_valid),
      .job_ready        (job_ready),
      .job              (job),
      .slot_ready       (slot_ready),
      .field_p          (field_p),
      .field_next       (field_next),
      .decoding         (decoding),
      .code_start       (code_start),
      .code_flush       (code_flush),
      .w1_valid         (w1_valid),
      .w1_ready         (w1_ready),
      .w1_iter          (w1_iter),
      .w1_group_first   (w1_group_first),
      .w1_group_last    (w1_group_last),
      .w1_iter_last     (w1_iter_last),
      .w1_state_addr    (w1_state_addr),
      .w1_edge_addr     (w1_edge_addr),
      .w1_edge_pos      (w1_edge_pos),
      .w1_exponent      (w1_exponent),
      .w1_start1        (w1_start1),
      .w1_count1        (w1_count1),
      .w1_start2        (w1_start2),
      .w1_count2        (w1_count2),
      .w2_valid         (w2_valid),
      .w2_ready         (w2_ready),
      .w2_iter          (w2_iter),
      .w2_group_first   (w2_group_first),
      .w2_group_last    (w2_group_last),
      .w2_iter_last     (w2_iter_last),
      .w2_state_addr    (w2_state_addr),
      .w2_edge_addr     (w2_edge_addr),
      .w2_edge_pos      (w2_edge_pos),
      .w2_exponent      (w2_exponent),
      .w2_start1        (w2_start1),
      .w2_count1        (w2_count1),
      .w2_start2        (w2_start2),
      .w2_count2        (w2_count2),
      .init_valid       (init_valid),
      .init_ready       (init_ready),
      .init_last        (init_last),
      .out_ready        (out_ready),
      .done_valid       (done_valid),
      .done_ready       (done_ready),
      .done_status      (done_status),
      .done_iterations  (done_iterations),
      .app_rd_valid     (ctrl_rd_valid),
      .app_rd_start     (ctrl_rd_start),
      .app_rd_count     (ctrl_rd_count),
      .run1_capture     (run1_capture),
      .app_wr_valid     (ctrl_wr_valid),
      .app_wr_start     (ctrl_wr_start),
      .app_wr_count     (ctrl_wr_count),
      .app_wr_second    (ctrl_wr_second),
      .run2_hold        (run2_hold),
      .perm_rd_valid    (perm_rd_valid),
      .perm_rd_rot1     (perm_rd_rot1),
      .perm_rd_rot2     (perm_rd_rot2),
      .perm_rd_split    (perm_rd_split),
      .perm_rd_exponent (perm_rd_exponent),
      .perm_rd_side     (perm_rd_side),
      .perm_rd_out_valid(perm_rd_out_valid),
      .perm_rd_out_side (perm_rd_out_side),
      .perm_wr_valid    (perm_wr_valid),
      .perm_wr_rot1     (perm_wr_rot1),
      .perm_wr_rot2     (perm_wr_rot2),
      .perm_wr_split    (perm_wr_split),
      .perm_wr_exponent (perm_wr_exponent),
      .perm_wr_side     (perm_wr_side),
      .perm_wr_out_valid(perm_wr_out_valid),
      .perm_wr_out_side (perm_wr_out_side),
      .vnu_p1_valid     (vnu_p1_valid),
      .vnu_p2_valid     (vnu_p2_valid),
      .vnu_exponent     (vnu_exponent),
      .vnu_edge         (vnu_edge),
      .vnu_first        (vnu_first),
      .vnu_new_direct   (vnu_new_direct),
      .vnu_p1_out_valid (vnu_p1_out_valid),
      .vnu_p1_app_dec   (vnu_out_app_dec),
      .vnu_p2_out_valid (vnu_p2_out_valid),
      .vnu_p2_flip      (vnu_out_flip),
      .vnu_p2_y_new     (vnu_out_y),
      .cnu_flush        (cnu_flush),
      .cnu_in_valid     (cnu_in_valid),
      .cnu_in_ready     (cnu_in_ready),
      .cnu_in_edge      (cnu_in_edge),
      .cnu_in_last      (cnu_in_last),
      .cnu_out_valid    (cnu_out_valid),
      .cnu_out_ready    (cnu_out_ready),
      .state_hold       (state_hold),
      .state_en         (state_en),
      .state_we         (state_we),
      .state_addr       (state_addr),
      .state_from_cnu   (state_from_cnu),
      .edge_en          (edge_en),
      .edge_we          (edge_we),
      .edge_addr        (edge_addr),
      .edge_wdata       (edge_wdata)
  );

  // Share the APP ports between decoding, init and output
  always_comb begin
    if (decoding) begin
      app_rd_valid = ctrl_rd_valid;
      app_rd_start = ctrl_rd_start;
      app_rd_count = ctrl_rd_count;
      app_wr_valid = ctrl_wr_valid;
      app_wr_start = ctrl_wr_start;
      app_wr_count = ctrl_wr_count;
      app_wr_bank_data = ctrl_wr_second ? run2_data : perm_wr_run1;
    end else begin
      app_rd_valid = out_fire;
      app_rd_start = SYM_W'({out_row, {LANE_W{1'b0}}});
      app_rd_count = COUNT_W'(LANES);
      app_wr_valid = init_fire;
      app_wr_start = SYM_W'({init_row, {LANE_W{1'b0}}});
      app_wr_count = COUNT_W'(LANES);
      app_wr_bank_data = init_vec;
    end
  end

  nbl_app #(
      .CFG(CFG)
  ) u_app (
      .clk          (clk),
      .rst_n        (rst_n),
      .rd_valid     (app_rd_valid),
      .rd_start     (app_rd_start),
      .rd_count     (app_rd_count),
      .rd_bank_valid(app_rd_bank_valid),
      .rd_bank_data (app_rd_bank_data),
      .wr_valid     (app_wr_valid),
      .wr_start     (app_wr_start),
      .wr_count     (app_wr_count),
      .wr_bank_data (app_wr_bank_data)
  );

  // Capture run 1 while run 2 is read, hold run 2 while run 1 is written
  always_ff @(posedge clk) begin
    if (run1_capture) run1_data <= app_rd_bank_data;
    if (run2_hold) run2_data <= perm_wr_run2;
  end

  nbl_perm #(
      .CFG   (CFG),
      .SIDE_W(PERM_SIDE_W)
  ) u_perm (
      .clk         (clk),
      .rst_n       (rst_n),
      .field_p     (field_next),
      .rd_valid    (perm_rd_valid),
      .rd_run1     (run1_data),
      .rd_run2     (app_rd_bank_data),
      .rd_rot1     (perm_rd_rot1),
      .rd_rot2     (perm_rd_rot2),
      .rd_split    (perm_rd_split),
      .rd_exponent (perm_rd_exponent),
      .rd_side     (perm_rd_side),
      .rd_out_valid(perm_rd_out_valid),
      .rd_lane     (perm_rd_lane),
      .rd_out_side (perm_rd_out_side),
      .wr_valid    (perm_wr_valid),
      .wr_lane     (vnu_out_vec),
      .wr_rot1     (perm_wr_rot1),
      .wr_rot2     (perm_wr_rot2),
      .wr_split    (perm_wr_split),
      .wr_exponent (perm_wr_exponent),
      .wr_side     (perm_wr_side),
      .wr_out_valid(perm_wr_out_valid),
      .wr_run1     (perm_wr_run1),
      .wr_run2     (perm_wr_run2),
      .wr_out_side (perm_wr_out_side)
  );

  // Take the new state from the CNU on a group's first edge, from the hold register after
  always_ff @(posedge clk) begin
    if (state_hold) state_held <= cnu_out_state;
  end

  assign state_new   = vnu_new_direct ? cnu_out_state : state_held;
  assign state_wdata = state_from_cnu ? cnu_out_state : state_held;

  for (genvar lane = 0; lane < LANES; lane++) begin : gen_lane
    nbl_vnu #(
        .CFG   (CFG),
        .SIDE_W(VNU_SIDE_W)
    ) u_vnu (
        .clk           (clk),
        .rst_n         (rst_n),
        .field_p       (field_next),
        .p1_valid      (vnu_p1_valid[lane]),
        .p2_valid      (vnu_p2_valid[lane]),
        .in_app        (perm_rd_lane[lane]),
        .in_exponent   (vnu_exponent),
        .in_edge       (vnu_edge),
        .in_y_old      (edge_rdata[lane]),
        .in_first      (vnu_first),
        .in_state_old  (state_rdata[lane]),
        .in_state_new  (state_new[lane]),
        .in_side       ('0),
        .init_valid    (vnu_init_valid[lane]),
        .init_value    (chan_value[lane%CHAN_SYMS]),
        .init_side     (vnu_init_side[lane]),
        .p1_out_valid  (vnu_p1_out_valid[lane]),
        .p2_out_valid  (vnu_p2_out_valid[lane]),
        .init_out_valid(vnu_init_out_valid[lane]),
        .out_vec       (vnu_out_vec[lane]),
        .out_y         (vnu_out_y[lane]),
        .out_dec       (vnu_out_dec[lane]),
        .out_app_dec   (vnu_out_app_dec[lane]),
        .out_flip      (vnu_out_flip[lane]),
        .out_side      (vnu_out_side[lane])
    );

    nbl_cnu #(
        .CFG(CFG)
    ) u_cnu (
        .clk      (clk),
        .rst_n    (rst_n),
        .field_p  (field_next),
        .flush    (cnu_flush),
        .in_valid (cnu_in_valid[lane]),
        .in_ready (cnu_in_ready[lane]),
        .in_u     (vnu_out_vec[lane]),
        .in_y     (vnu_out_y[lane]),
        .in_edge  (cnu_in_edge),
        .in_last  (cnu_in_last),
        .out_valid(cnu_out_valid[lane]),
        .out_ready(cnu_out_ready[lane]),
        .out_state(cnu_out_state[lane])
    );
  end

  // Check-state memory, one word per layer and group
  nbl_ram_1p #(
      .WORDS(CS_WORDS),
      .WIDTH(LANES * STATE_W)
  ) u_state_ram (
      .clk  (clk),
      .en   (state_en),
      .we   (state_we),
      .addr (state_addr),
      .wdata(state_wdata),
      .rdata(state_rdata)
  );

  // Edge-decision memory, one word per layer, group and edge
  nbl_ram_1p #(
      .WORDS(EDGE_WORDS),
      .WIDTH(LANES * P)
  ) u_edge_ram (
      .clk  (clk),
      .en   (edge_en),
      .we   (edge_we),
      .addr (edge_addr),
      .wdata(edge_wdata),
      .rdata(edge_rdata)
  );

  // Channel decisions: written by init, read with the output
  assign chdec_en   = init_fire || out_fire;
  assign chdec_addr = init_fire ? APP_ADDR_W'(init_row) : APP_ADDR_W'(out_row);

  nbl_ram_1p #(
      .WORDS(APP_WORDS),
      .WIDTH(LANES * P)
  ) u_chdec_ram (
      .clk  (clk),
      .en   (chdec_en),
      .we   (init_fire),
      .addr (chdec_addr),
      .wdata(init_chdec),
      .rdata(chdec_rdata)
  );

  // Decode output rows with the field of the job that produced them
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) out_field_p <= FIELD_W'(nbl_pkg::P_MAX);
    else if (done_valid) out_field_p <= field_p;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) out_read <= 1'b0;
    else out_read <= out_fire;
  end

  nbl_ctrl_out #(
      .CFG(CFG)
  ) u_out (
      .clk        (clk),
      .rst_n      (rst_n),
      .field_p    (out_field_p),
      .in_valid   (out_read),
      .in_vec     (app_rd_bank_data),
      .in_chdec   (chdec_rdata),
      .out_valid  (out_rsp_valid),
      .out_poly   (out_poly),
      .out_changed(out_changed)
  );

`ifndef SYNTHESIS
  // Time the check-state and edge reads with the read latency that nbl_perm has in this build
  assert property (@(posedge clk) disable iff (!rst_n) perm_rd_valid |-> ##PERM_RD_LAT perm_rd_out_valid)
  else $error("nbl_core: PERM_RD_LAT %0d differs from the read latency of nbl_perm", PERM_RD_LAT);

  // Check a stored vector for the run-time field
  function automatic logic stored_formed(logic [FIELD_W-1:0] p, logic [Q-1:0] mask,
                                         logic [DEC_W-1:0] dec);
    int unsigned q;
    int unsigned expected;
    q = 1 << p;
    expected = (q <= NM) ? q : NM;
    return ($countones(mask) == expected) && ((mask >> q) == '0) && (32'(dec) < expected);
  endfunction

  logic [LANES-1:0] init_formed;
  logic [LANES-1:0] update_formed;

  always_comb begin
    for (int unsigned row_lane = 0; row_lane < LANES; row_lane++) begin
      init_formed[row_lane] =
          stored_formed(field_p, init_vec[row_lane].mask, init_vec[row_lane].dec);
      update_formed[row_lane] =
          stored_formed(field_p, vnu_out_vec[row_lane].mask, vnu_out_vec[row_lane].dec);
    end
  end

  // Store only well-formed vectors
  assert property (@(posedge clk) disable iff (!rst_n) init_fire |-> init_formed == '1)
  else $error("nbl_core: init row %0d holds malformed vectors %b", init_row, ~init_formed);
  assert property (@(posedge clk) disable iff (!rst_n) (vnu_p2_out_valid & ~update_formed) == '0)
  else $error("nbl_core: VNU lanes %b return malformed vectors", vnu_p2_out_valid & ~update_formed);
  assert property (@(posedge clk) disable iff (!rst_n) (vnu_p1_out_valid & ~update_formed) == '0)
  else
    $error(
        "nbl_core: VNU lanes %b send malformed vectors to the CNU",
        vnu_p1_out_valid & ~update_formed
    );

  // Keep the lanes of a row in step: every lane holds its vector of the row being written
  for (genvar lane = 0; lane < LANES - 1; lane++) begin : gen_row_check
    assert property (@(posedge clk) disable iff (!rst_n)
        init_valid |-> vnu_out_side[lane][VNU_SIDE_W-1:1] == init_row)
    else $error("nbl_core: lane %0d does not hold init row %0d", lane, init_row);
  end

  // Channel vectors only during the init, and a row only when the core takes it
  assert property (@(posedge clk) disable iff (!rst_n) chan_valid |-> decoding == 1'b0)
  else $error("nbl_core: channel vector while decoding");
  assert property (@(posedge clk) disable iff (!rst_n) init_valid |-> init_ready)
  else $error("nbl_core: init row %0d delivered while the core cannot take it", init_row);
  assert property (@(posedge clk) disable iff (!rst_n) chan_valid |-> (CHAN_SYMS == 1 || !chan_sym[0]))
  else $error("nbl_core: channel vectors not aligned to the lanes");

  // Read whole rows for the output
  assert property (@(posedge clk) disable iff (!rst_n) out_read |-> app_rd_bank_valid == '1)
  else $error("nbl_core: output row read touched banks %b", app_rd_bank_valid);

  // Hold the job and output requests until taken
  assert property (@(posedge clk) disable iff (!rst_n) job_valid && !job_ready |=> job_valid)
  else $error("nbl_core: job_valid dropped before job_ready");
  assert property (@(posedge clk) disable iff (!rst_n) !(init_fire && out_fire))
  else $error("nbl_core: init and output met on the channel-decision RAM");

  // Follow the field of the decode whose rows the APP holds, and the output reads in flight. A
  // read a cycle is answered one cycle plus the latency of nbl_ctrl_out later (4 above GF(64)).
  localparam int unsigned OUT_READS_MAX = (P > 6) ? 5 : 4;
  localparam int unsigned OUT_READS_W = $clog2(OUT_READS_MAX + 1);

  logic [FIELD_W-1:0] job_field;
  logic [FIELD_W-1:0] app_field;
  logic [OUT_READS_W-1:0] out_reads_open;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      job_field <= FIELD_W'(nbl_pkg::P_MAX);
      app_field <= FIELD_W'(nbl_pkg::P_MAX);
      out_reads_open <= '0;
    end else begin
      if (job_valid && job_ready) job_field <= job.p;
      if (done_valid) app_field <= job_field;
      out_reads_open <= out_reads_open + OUT_READS_W'(out_fire) - OUT_READS_W'(out_rsp_valid);
    end
  end

  // Convert every output row with the field of the decode that wrote it, from its read to its
  // response. A later job, or a failed one passing as a bubble, must not change that field.
  assert property (@(posedge clk) disable iff (!rst_n)
      out_fire || out_reads_open != '0 |-> out_field_p == app_field)
  else
    $error(
        "nbl_core: output row converted in field %0d, its decode used %0d", out_field_p, app_field
    );
  assert property (@(posedge clk) disable iff (!rst_n) out_reads_open <= OUT_READS_W'(OUT_READS_MAX))
  else $error("nbl_core: %0d output reads open", out_reads_open);

  // Count output reads held back by an init write
  int unsigned output_read_held_by_init_hits = 0;
  output_read_held_by_init :
  cover property (@(posedge clk) disable iff (!rst_n) init_fire && out_valid)
    output_read_held_by_init_hits++;

  // Mark the rows that the init of the job has written
  logic [APP_WORDS-1:0] init_written;
  logic rows_before_written;
  logic [APP_ADDR_W-1:0] read_first_row;
  logic [APP_ADDR_W-1:0] read_last_row;
  localparam int unsigned INIT_AGE_W = 8;
  localparam int unsigned NEAR_INIT = 8;
  logic [INIT_AGE_W-1:0] init_age;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) init_written <= '0;
    else if (job_valid && job_ready) init_written <= '0;
    else if (init_fire) init_written[APP_ADDR_W'(init_row)] <= 1'b1;
  end

  always_comb begin
    rows_before_written = 1'b1;
    for (int unsigned row = 0; row < APP_WORDS; row++) begin
      if (SYM_W'(row) < init_row && !init_written[row]) rows_before_written = 1'b0;
    end
  end

  assign read_first_row = APP_ADDR_W'(app_rd_start >> LANE_W);
  assign read_last_row  = APP_ADDR_W'((app_rd_start + SYM_W'(app_rd_count) - 1'b1) >> LANE_W);

  // End the init with its last row, after every row before it
  assert property (@(posedge clk) disable iff (!rst_n) init_fire && init_last |-> rows_before_written)
  else $error("nbl_core: init ended at row %0d with rows before it unwritten", init_row);

  // Read in a decode only rows that the init has written
  assert property (@(posedge clk) disable iff (!rst_n) decoding && app_rd_valid && app_rd_count != '0
      |-> init_written[read_first_row] && init_written[read_last_row])
  else
    $error(
        "nbl_core: decode read of row %0d or %0d before its init write",
        read_first_row,
        read_last_row
    );

  // Count decode reads within eight cycles of the last init write
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) init_age <= '1;
    else if (init_fire && init_last) init_age <= '0;
    else if (init_age != '1) init_age <= init_age + 1'b1;
  end

  int unsigned decode_read_after_init_hits = 0;
  decode_read_after_init :
  cover property (@(posedge clk) disable iff (!rst_n) decoding && app_rd_valid && init_age <= INIT_AGE_W'(NEAR_INIT))
    decode_read_after_init_hits++;
`endif

endmodule

// Staging, channel vector, encoder and output testbench

module tb_stage #(
    parameter int unsigned LANES = 8,
    parameter int unsigned NM = 16,
    parameter int unsigned PMAX = 6
);

  localparam nbl_pkg::cfg_t CFG = '{
      LANES: LANES,
      NM: NM,
      GF_PMAX: PMAX,
      AXI_ADDR_W: 32,
      AXI_DATA_W: 128,
      AXI_ID_W: 4,
      LITE_ADDR_W: 12,
      LITE_DATA_W: 32,
      SLOTS: 4,
      SLOT_ENTRIES: 96,
      PIPES: 1
  };
  localparam int unsigned P = PMAX;
  localparam int unsigned Q = 1 << P;
  `include "nbl_types.svh"

  localparam int unsigned SYM_W = nbl_pkg::SYM_W;
  localparam int unsigned FIELD_W = nbl_pkg::FIELD_W;
  localparam int unsigned EXP_W = nbl_pkg::EXP_W;
  localparam int unsigned N_MAX = nbl_pkg::N_MAX;
  localparam int unsigned SLOTS = nbl_pkg::SLOTS;
  localparam int unsigned STAGE_WORDS = N_MAX / 2;
  localparam int unsigned STAGE_W = 2 * P * 6;
  localparam int unsigned STAGE_ADDR_W = $clog2(STAGE_WORDS);
  localparam int unsigned ROWS_MAX = N_MAX / LANES;
  localparam int unsigned CHAN_SYMS = (LANES >= 8) ? 2 : 1;
  localparam int unsigned CHAN_SHIFT = (CHAN_SYMS == 2) ? 1 : 0;
  localparam int unsigned LANE_SIDE_W = SYM_W + 1;
  localparam int unsigned MAX_JOBS = 32;
  localparam int unsigned CASE_CYCLES = 2_000_000;
  // About eight times the longest wait in make test_stage_nm24 (12787 cycles, the staging of a
  // 1512-symbol GF(256) job) and four times the longest retire hold-back (24192 cycles at GF(256))
  localparam int unsigned WATCHDOG_CYCLES = 100_000;

  // Error kinds
  localparam int ERR_NONE = 0;
  localparam int ERR_LLR = 1;
  localparam int ERR_HARQ_RD = 2;
  localparam int ERR_HARQ_WR = 3;
  localparam int ERR_OUT = 4;
  localparam int ERR_INFO = 5;
  localparam int ERR_CW = 6;
  localparam int ERR_RESET = 7;

  localparam time CLOCK_PERIOD = 10;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #(CLOCK_PERIOD / 2) clk = ~clk;

  // Ratemat
  logic rm_stage_valid;
  logic rm_stage_ready;
  nbl_pkg::job_t rm_stage_job;
  logic rm_done_valid;
  logic rm_done_err;
  logic llr_req_valid;
  logic [31:0] llr_req_addr;
  logic [15:0] llr_req_bytes;
  logic llr_data_ready;
  logic llr_cancel;
  logic harq_req_valid;
  logic [31:0] harq_req_addr;
  logic [15:0] harq_req_bytes;
  logic harq_data_ready;
  logic harq_cancel;
  logic wb_req_valid;
  logic [31:0] wb_req_addr;
  logic [15:0] wb_req_bytes;
  logic wb_data_valid;
  logic [127:0] wb_data;
  logic wb_cancel;
  logic stage_free;
  logic [STAGE_W-1:0] stage_rdata;

  // Symllr
  logic exec_valid;
  logic exec_ready;
  nbl_pkg::job_t exec_job;
  logic core_job_valid;
  logic core_job_ready;
  nbl_pkg::job_t core_job;
  logic sym_rd_en;
  logic [STAGE_ADDR_W-1:0] sym_rd_addr;
  logic sym_release;
  logic chan_valid;
  logic [SYM_W-1:0] chan_sym;
  full_t [CHAN_SYMS-1:0] chan_value;
  logic chan_last;
  logic [FIELD_W-1:0] lane_field;
  logic [LANES-1:0] lane_out_valid;
  vec_t [LANES-1:0] lane_vec;
  logic [LANES-1:0][P-1:0] lane_dec;
  logic [LANES-1:0][LANE_SIDE_W-1:0] lane_side;
  logic init_valid;
  logic [SYM_W-1:0] init_row;
  vec_t [LANES-1:0] init_vec;
  logic [LANES-1:0][P-1:0] init_chdec;
  logic init_last;
  logic out_hold;
  logic [SYM_W-1:0] out_frontier;

  // Encoder
  logic enc_stage_valid;
  logic enc_stage_ready;
  nbl_pkg::job_t enc_stage_job;
  logic enc_done_valid;
  logic enc_done_err;
  nbl_pkg::geom_t [SLOTS-1:0] slot_geom;
  nbl_pkg::table_t [SLOTS-1:0] slot_table;
  logic enc_table_req_valid;
  logic [nbl_pkg::SLOT_W-1:0] enc_table_req_slot;
  logic [nbl_pkg::CIRC_W-1:0] enc_table_req_index;
  logic enc_table_rsp_valid;
  nbl_pkg::entry_t enc_table_rsp_entry;
  logic enc_table_addr_valid;
  logic [nbl_pkg::SLOT_W-1:0] enc_table_addr_slot;
  logic [nbl_pkg::CIRC_W-1:0] enc_table_addr_index;
  logic info_req_valid;
  logic [31:0] info_req_addr;
  logic [15:0] info_req_bytes;
  logic info_data_ready;
  logic info_cancel;
  logic cw_req_valid;
  logic [31:0] cw_req_addr;
  logic [15:0] cw_req_bytes;
  logic cw_data_valid;
  logic [127:0] cw_data;
  logic cw_cancel;
  logic enc_claim;
  logic enc_release;
  logic enc_en;
  logic enc_we;
  logic [STAGE_ADDR_W-1:0] enc_addr;
  logic [STAGE_W-1:0] enc_wdata;

  // Output
  logic ret_valid;
  logic ret_ready;
  nbl_pkg::job_t ret_job;
  logic ret_done_valid;
  logic ret_done_err;
  logic [15:0] ret_done_changed;
  logic core_done_valid;
  logic core_done_ready;
  logic core_out_valid;
  logic core_out_ready;
  logic [SYM_W-1:0] core_out_row;
  logic core_out_rsp_valid;
  logic [LANES-1:0][nbl_pkg::P_MAX-1:0] core_out_poly;
  logic [LANES-1:0] core_out_changed;
  logic out_req_valid;
  logic [31:0] out_req_addr;
  logic [15:0] out_req_bytes;
  logic out_data_valid;
  logic [127:0] out_data;
  logic out_cancel;

  // DMA stand-in
  logic [1:0] rd_req_valid;
  logic [1:0] rd_req_ready;
  logic [1:0][31:0] rd_req_addr;
  logic [1:0][15:0] rd_req_bytes;
  logic [1:0] rd_data_valid;
  logic [1:0] rd_data_ready;
  logic [1:0][127:0] rd_data;
  logic [1:0] rd_data_last;
  logic [1:0] rd_done_valid;
  logic [1:0] rd_done_err;
  logic [1:0] rd_cancel;
  logic [2:0] wr_req_valid;
  logic [2:0] wr_req_ready;
  logic [2:0][31:0] wr_req_addr;
  logic [2:0][15:0] wr_req_bytes;
  logic [2:0] wr_data_valid;
  logic [2:0] wr_data_ready;
  logic [2:0][127:0] wr_data;
  logic [2:0] wr_done_valid;
  logic [2:0] wr_done_err;
  logic [2:0] wr_cancel;
  logic client1_enc;

  nbl_ratemat #(
      .CFG(CFG)
  ) u_ratemat (
      .clk(clk),
      .rst_n(rst_n),
      .stage_valid(rm_stage_valid),
      .stage_ready(rm_stage_ready),
      .stage_job(rm_stage_job),
      .stage_done_valid(rm_done_valid),
      .stage_done_err(rm_done_err),
      .llr_req_valid(llr_req_valid),
      .llr_req_ready(rd_req_ready[0]),
      .llr_req_addr(llr_req_addr),
      .llr_req_bytes(llr_req_bytes),
      .llr_data_valid(rd_data_valid[0] && !client1_enc),
      .llr_data_ready(llr_data_ready),
      .llr_data(rd_data[0]),
      .llr_data_last(rd_data_last[0]),
      .llr_done_valid(rd_done_valid[0] && !client1_enc),
      .llr_done_err(rd_done_err[0]),
      .llr_cancel(llr_cancel),
      .harq_req_valid(harq_req_valid),
      .harq_req_ready(rd_req_ready[1]),
      .harq_req_addr(harq_req_addr),
      .harq_req_bytes(harq_req_bytes),
      .harq_data_valid(rd_data_valid[1]),
      .harq_data_ready(harq_data_ready),
      .harq_data(rd_data[1]),
      .harq_data_last(rd_data_last[1]),
      .harq_done_valid(rd_done_valid[1]),
      .harq_done_err(rd_done_err[1]),
      .harq_cancel(harq_cancel),
      .wb_req_valid(wb_req_valid),
      .wb_req_ready(wr_req_ready[0]),
      .wb_req_addr(wb_req_addr),
      .wb_req_bytes(wb_req_bytes),
      .wb_data_valid(wb_data_valid),
      .wb_data_ready(wr_data_ready[0]),
      .wb_data(wb_data),
      .wb_done_valid(wr_done_valid[0]),
      .wb_done_err(wr_done_err[0]),
      .wb_cancel(wb_cancel),
      .stage_free(stage_free),
      .sym_release(sym_release),
      .enc_claim(enc_claim),
      .enc_release(enc_release),
      .sym_rd_en(sym_rd_en),
      .sym_rd_addr(sym_rd_addr),
      .enc_en(enc_en),
      .enc_we(enc_we),
      .enc_addr(enc_addr),
      .enc_wdata(enc_wdata),
      .stage_rdata(stage_rdata)
  );

  nbl_symllr #(
      .CFG(CFG)
  ) u_symllr (
      .clk(clk),
      .rst_n(rst_n),
      .exec_valid(exec_valid),
      .exec_ready(exec_ready),
      .exec_job(exec_job),
      .job_valid(core_job_valid),
      .job_ready(core_job_ready),
      .job(core_job),
      .stage_rd_en(sym_rd_en),
      .stage_rd_addr(sym_rd_addr),
      .stage_rdata(stage_rdata),
      .stage_release(sym_release),
      .chan_valid(chan_valid),
      .chan_sym(chan_sym),
      .chan_value(chan_value),
      .chan_last(chan_last),
      .out_hold(out_hold),
      .out_frontier(out_frontier)
  );

  // Variable-node lanes that truncate the channel vectors, wired as in the core
  always_ff @(posedge clk) begin
    if (core_job_valid && core_job_ready) lane_field <= core_job.p;
  end

  for (genvar lane = 0; lane < LANES; lane++) begin : gen_lane
    logic lane_init_valid;
    assign lane_init_valid = chan_valid &&
        ((chan_sym[LANE_W-1:0] >> CHAN_SHIFT) == LANE_W'(lane >> CHAN_SHIFT));

    /* verilator lint_off PINCONNECTEMPTY */
    nbl_vnu #(
        .CFG   (CFG),
        .SIDE_W(LANE_SIDE_W)
    ) u_vnu (
        .clk           (clk),
        .rst_n         (rst_n),
        .field_p       (lane_field),
        .p1_valid      (1'b0),
        .p2_valid      (1'b0),
        .in_app        ('0),
        .in_exponent   ('0),
        .in_edge       ('0),
        .in_y_old      ('0),
        .in_first      (1'b0),
        .in_state_old  ('0),
        .in_state_new  ('0),
        .in_side       ('0),
        .init_valid    (lane_init_valid),
        .init_value    (chan_value[lane%CHAN_SYMS]),
        .init_side     ({chan_sym >> LANE_W, chan_last}),
        .p1_out_valid  (),
        .p2_out_valid  (),
        .init_out_valid(lane_out_valid[lane]),
        .out_vec       (lane_vec[lane]),
        .out_y         (),
        .out_dec       (lane_dec[lane]),
        .out_app_dec   (),
        .out_flip      (),
        .out_side      (lane_side[lane])
    );
    /* verilator lint_on PINCONNECTEMPTY */
  end

  assign init_valid = lane_out_valid[LANES-1];
  assign {init_row, init_last} = lane_side[LANES-1];
  assign init_vec = lane_vec;
  assign init_chdec = lane_dec;

  nbl_enc #(
      .CFG(CFG)
  ) u_enc (
      .clk(clk),
      .rst_n(rst_n),
      .stage_valid(enc_stage_valid),
      .stage_ready(enc_stage_ready),
      .stage_job(enc_stage_job),
      .stage_done_valid(enc_done_valid),
      .stage_done_err(enc_done_err),
      .slot_geom(slot_geom),
      .table_req_valid(enc_table_req_valid),
      .table_req_slot(enc_table_req_slot),
      .table_req_index(enc_table_req_index),
      .table_rsp_valid(enc_table_rsp_valid),
      .table_rsp_entry(enc_table_rsp_entry),
      .info_req_valid(info_req_valid),
      .info_req_ready(rd_req_ready[0]),
      .info_req_addr(info_req_addr),
      .info_req_bytes(info_req_bytes),
      .info_data_valid(rd_data_valid[0] && client1_enc),
      .info_data_ready(info_data_ready),
      .info_data(rd_data[0]),
      .info_data_last(rd_data_last[0]),
      .info_done_valid(rd_done_valid[0] && client1_enc),
      .info_done_err(rd_done_err[0]),
      .info_cancel(info_cancel),
      .cw_req_valid(cw_req_valid),
      .cw_req_ready(wr_req_ready[2]),
      .cw_req_addr(cw_req_addr),
      .cw_req_bytes(cw_req_bytes),
      .cw_data_valid(cw_data_valid),
      .cw_data_ready(wr_data_ready[2]),
      .cw_data(cw_data),
      .cw_done_valid(wr_done_valid[2]),
      .cw_done_err(wr_done_err[2]),
      .cw_cancel(cw_cancel),
      .stage_free(stage_free),
      .stage_claim(enc_claim),
      .stage_release(enc_release),
      .stage_en(enc_en),
      .stage_we(enc_we),
      .stage_addr(enc_addr),
      .stage_wdata(enc_wdata),
      .stage_rdata(stage_rdata)
  );

  nbl_out #(
      .CFG(CFG)
  ) u_out (
      .clk(clk),
      .rst_n(rst_n),
      .ret_valid(ret_valid),
      .ret_ready(ret_ready),
      .ret_job(ret_job),
      .ret_core('0),
      .ret_done_valid(ret_done_valid),
      .ret_done_err(ret_done_err),
      .ret_done_changed(ret_done_changed),
      .core_done_valid(core_done_valid),
      .core_done_ready(core_done_ready),
      .out_valid(core_out_valid),
      .out_ready(core_out_ready),
      .out_row(core_out_row),
      .out_rsp_valid(core_out_rsp_valid),
      .out_poly(core_out_poly),
      .out_changed(core_out_changed),
      .wr_req_valid(out_req_valid),
      .wr_req_ready(wr_req_ready[1]),
      .wr_req_addr(out_req_addr),
      .wr_req_bytes(out_req_bytes),
      .wr_data_valid(out_data_valid),
      .wr_data_ready(wr_data_ready[1]),
      .wr_data(out_data),
      .wr_done_valid(wr_done_valid[1]),
      .wr_done_err(wr_done_err[1]),
      .wr_cancel(out_cancel),
      .out_hold(out_hold),
      .out_frontier(out_frontier),
      .out_core()
  );

  // Share read client 1 between the LLR and the information reads
  always_ff @(posedge clk) begin
    if (rd_req_valid[0] && rd_req_ready[0]) client1_enc <= info_req_valid;
  end

  assign rd_req_valid = {harq_req_valid, llr_req_valid || info_req_valid};
  assign rd_req_addr = {harq_req_addr, info_req_valid ? info_req_addr : llr_req_addr};
  assign rd_req_bytes = {harq_req_bytes, info_req_valid ? info_req_bytes : llr_req_bytes};
  assign rd_data_ready = {harq_data_ready, client1_enc ? info_data_ready : llr_data_ready};
  assign rd_cancel = {harq_cancel, llr_cancel || info_cancel};
  assign wr_req_valid = {cw_req_valid, out_req_valid, wb_req_valid};
  assign wr_req_addr = {cw_req_addr, out_req_addr, wb_req_addr};
  assign wr_req_bytes = {cw_req_bytes, out_req_bytes, wb_req_bytes};
  assign wr_data_valid = {cw_data_valid, out_data_valid, wb_data_valid};
  assign wr_data = {cw_data, out_data, wb_data};
  assign wr_cancel = {cw_cancel, out_cancel, wb_cancel};

  tb_stage_dma #(
      .N_RD(2),
      .N_WR(3)
  ) u_dma (
      .clk(clk),
      .rst_n(rst_n),
      .rd_req_valid(rd_req_valid),
      .rd_req_ready(rd_req_ready),
      .rd_req_addr(rd_req_addr),
      .rd_req_bytes(rd_req_bytes),
      .rd_data_valid(rd_data_valid),
      .rd_data_ready(rd_data_ready),
      .rd_data(rd_data),
      .rd_data_last(rd_data_last),
      .rd_done_valid(rd_done_valid),
      .rd_done_err(rd_done_err),
      .rd_cancel(rd_cancel),
      .wr_req_valid(wr_req_valid),
      .wr_req_ready(wr_req_ready),
      .wr_req_addr(wr_req_addr),
      .wr_req_bytes(wr_req_bytes),
      .wr_data_valid(wr_data_valid),
      .wr_data_ready(wr_data_ready),
      .wr_data(wr_data),
      .wr_done_valid(wr_done_valid),
      .wr_done_err(wr_done_err),
      .wr_cancel(wr_cancel)
  );

  // Results
  int unsigned passed = 0;
  int unsigned failed = 0;
  int unsigned cycle = 0;

  always @(posedge clk) cycle <= cycle + 1;

  // Encoder port of the slot tables: the address is registered, then the entry, as in nbl_host
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      enc_table_addr_valid <= 1'b0;
      enc_table_rsp_valid  <= 1'b0;
    end else begin
      enc_table_addr_valid <= enc_table_req_valid;
      enc_table_rsp_valid  <= enc_table_addr_valid;
      if (enc_table_req_valid) begin
        enc_table_addr_slot  <= enc_table_req_slot;
        enc_table_addr_index <= enc_table_req_index;
      end
      if (enc_table_addr_valid)
        enc_table_rsp_entry <= slot_table[enc_table_addr_slot][enc_table_addr_index];
    end
  end

  // Read only inside the code of the job's slot
  always @(posedge clk) begin
    if (rst_n && enc_table_req_valid && !(slot_geom[enc_table_req_slot].valid &&
        enc_table_req_index < slot_geom[enc_table_req_slot].entries)) begin
      check(0, $sformatf(
            "encoder reads slot %0d entry %0d inside its code",
            enc_table_req_slot,
            enc_table_req_index
            ));
    end
  end

  function automatic void check(bit condition, string what);
    if (condition) begin
      passed++;
    end else begin
      failed++;
      $display("FAIL: %s", what);
    end
  endfunction

  // Cycle watchdog on every wait of the test on a unit, from the output back
  typedef enum int {
    WAIT_RETIRER,
    WAIT_INIT,
    WAIT_EXECUTOR,
    WAIT_STAGER,
    WAITERS
  } waiter_e;

  string case_name = "";
  int unsigned epoch = 0;
  bit waiting[WAITERS];
  string wait_step[WAITERS];
  int unsigned wait_since[WAITERS];
  int unsigned wait_epoch[WAITERS];
  int unsigned longest_wait = 0;
  string longest_step = "";

  function automatic void wait_begin(waiter_e waiter, int unsigned my_epoch, string step);
    waiting[waiter]    = 1'b1;
    wait_step[waiter]  = step;
    wait_since[waiter] = cycle;
    wait_epoch[waiter] = my_epoch;
  endfunction

  function automatic void wait_end(waiter_e waiter);
    if (waiting[waiter] && cycle - wait_since[waiter] > longest_wait) begin
      longest_wait = cycle - wait_since[waiter];
      longest_step = $sformatf("%s in %s", wait_step[waiter], case_name);
    end
    waiting[waiter] = 1'b0;
  endfunction

  function automatic bit wait_open(int waiter, int unsigned age);
    return waiting[waiter] && wait_epoch[waiter] == epoch && cycle - wait_since[waiter] > age;
  endfunction

  // Fail the run once a wait outlasts the bound. A unit that stops also stops the units that feed
  // it (the output holds the init, the init the staging RAM), so the stage named is the one
  // furthest down the flow that has waited half the bound. Waits of an earlier epoch belong to
  // processes that a reset or the end of a case stopped, and are ignored.
  always @(posedge clk) begin
    bit expired;
    int stopped;
    expired = 1'b0;
    stopped = -1;
    for (int w = 0; w < WAITERS; w++) begin
      if (wait_open(w, WATCHDOG_CYCLES)) expired = 1'b1;
      if (stopped < 0 && wait_open(w, WATCHDOG_CYCLES / 2)) stopped = w;
    end
    if (expired) begin
      $display("FAIL: %s: watchdog, waited %0d cycles for %s", case_name,
               cycle - wait_since[stopped], wait_step[stopped]);
      for (int w = 0; w < WAITERS; w++) begin
        if (w != stopped && wait_open(w, 0))
          $display("stage: also waiting %0d cycles for %s", cycle - wait_since[w], wait_step[w]);
      end
      failed++;
      $display("%0d passed, %0d failed", passed, failed);
      $fatal(1, "stage: watchdog");
    end
  end

  // Case data
  typedef logic [511:0] word_t;
  word_t code_words[$];
  word_t geom_words[$];
  word_t nm_words[$];
  word_t job_words[$];
  word_t short_words[$];
  word_t expect_words[$];
  word_t staged_bytes[$];
  word_t llr_bytes[$];
  word_t info_bytes[$];
  word_t out_bytes[$];
  word_t chdec_bytes[$];
  word_t app0_words[$];
  word_t harq_bytes[$];
  word_t harq_out_bytes[$];

  int unsigned code_p;
  int unsigned code_z;
  int unsigned code_rows;
  int unsigned code_cols;
  int unsigned code_n;
  int unsigned code_k;
  int unsigned case_nm;
  int unsigned case_slot;
  bit harq_chain;
  int stall = 30;

  // Per-job plan
  nbl_pkg::job_t jobs[MAX_JOBS];
  int unsigned job_count;
  int unsigned staged_at[MAX_JOBS];
  int unsigned llr_at[MAX_JOBS];
  int unsigned info_at[MAX_JOBS];
  int unsigned out_at[MAX_JOBS];
  int unsigned chdec_at[MAX_JOBS];
  int app0_at[MAX_JOBS];
  int harq_out_at[MAX_JOBS];
  int unsigned tx_syms[MAX_JOBS];
  int err_job = -1;
  int err_kind = ERR_NONE;
  bit job_failed[MAX_JOBS];
  bit job_finished[MAX_JOBS];

  // Measurements
  int unsigned init_start[MAX_JOBS];
  int unsigned init_end[MAX_JOBS];
  int unsigned enc_start[MAX_JOBS];
  int unsigned enc_end[MAX_JOBS];
  int unsigned rm_start[MAX_JOBS];
  int unsigned rm_end[MAX_JOBS];

  // Read a hex file, skipping comment lines
  task automatic read_hex(input string path, ref word_t values[$], input bit required);
    int fd;
    string line;
    word_t value;
    values = {};
    fd = $fopen(path, "r");
    if (fd == 0) begin
      if (required) check(0, $sformatf("cannot open %s", path));
      return;
    end
    while ($fgets(
        line, fd
    ) != 0) begin
      if (line.len() >= 2 && line.substr(0, 1) == "//") continue;
      if ($sscanf(line, "%h", value) == 1) values.push_back(value);
    end
    $fclose(fd);
  endtask

  function automatic logic [31:0] region(int unsigned kind, int unsigned job);
    return 32'h0100_0000 * (kind + 1) + 32'h4000 * job + 32'((job * 7 + kind * 3) % 16);
  endfunction

  // Read a hex file and append it to a record list
  task automatic append_hex(input string path, ref word_t values[$], input bit required);
    word_t part[$];
    read_hex(path, part, required);
    foreach (part[i]) values.push_back(part[i]);
  endtask

  // Load a case and lay out its buffers, after the jobs of the cases before it in a run
  task automatic load_case(input string dir, input int unsigned number, input bit append);
    int unsigned staged_pos;
    int unsigned llr_pos;
    int unsigned info_pos;
    int unsigned out_pos;
    int unsigned chdec_pos;
    int unsigned app0_base;
    int unsigned harq_out_base;
    int unsigned first_job;
    int unsigned decodes = 0;
    int unsigned last_nm;
    bit harq_pairs;
    logic [31:0] attempt_addr;
    last_nm = case_nm;
    if (!append) begin
      expect_words = {};
      staged_bytes = {};
      llr_bytes = {};
      info_bytes = {};
      out_bytes = {};
      chdec_bytes = {};
      app0_words = {};
      harq_out_bytes = {};
      job_count = 0;
    end
    staged_pos = staged_bytes.size();
    llr_pos = llr_bytes.size();
    info_pos = info_bytes.size();
    out_pos = out_bytes.size();
    chdec_pos = chdec_bytes.size();
    app0_base = app0_words.size();
    harq_out_base = harq_out_bytes.size();
    first_job = job_count;
    read_hex({dir, "/code.hex"}, code_words, 1);
    read_hex({dir, "/geom.hex"}, geom_words, 1);
    read_hex({dir, "/nm.hex"}, nm_words, 1);
    read_hex({dir, "/jobs.hex"}, job_words, 1);
    read_hex({dir, "/short.hex"}, short_words, 1);
    append_hex({dir, "/expect.hex"}, expect_words, 1);
    append_hex({dir, "/staged.hex"}, staged_bytes, 1);
    append_hex({dir, "/llr.hex"}, llr_bytes, 1);
    append_hex({dir, "/info.hex"}, info_bytes, 1);
    append_hex({dir, "/out.hex"}, out_bytes, 1);
    append_hex({dir, "/chdec.hex"}, chdec_bytes, 0);
    append_hex({dir, "/app0.hex"}, app0_words, 0);
    append_hex({dir, "/harq_out.hex"}, harq_out_bytes, 0);
    read_hex({dir, "/harq.hex"}, harq_bytes, 0);

    // A case with write-backs but no starting buffer pairs its attempts: a DECODE that combines
    // reads the buffer of the DECODE before it, and every other DECODE writes a buffer of its own
    harq_pairs   = harq_bytes.size() == 0 && harq_out_bytes.size() > harq_out_base;
    attempt_addr = '0;
    if (append) begin
      check(harq_bytes.size() == 0, $sformatf("%s: a following case has no HARQ chain", dir));
      harq_bytes = {};
    end else begin
      harq_chain = (harq_bytes.size() != 0);
    end

    code_p = int'(geom_words[0][3:0]);
    code_z = int'(geom_words[0][13:8]);
    code_rows = int'(geom_words[0][19:16]);
    code_cols = int'(geom_words[0][29:24]);
    code_n = code_cols * code_z;
    code_k = (code_cols - code_rows) * code_z;
    case_nm = int'(nm_words[0]);
    case_slot = number % SLOTS;
    if (append) begin
      check(case_nm == last_nm, $sformatf(
            "%s: a following case has the NM of the case before it", dir));
    end

    // Fill every slot on the first case, then the case code into its own
    if (!append) begin
      for (int s = 0; s < SLOTS; s++) begin
        slot_geom[s] = '0;
        for (int e = 0; e < nbl_pkg::CIRC_MAX; e++) slot_table[s][e] = nbl_pkg::entry_t'($urandom);
      end
    end
    slot_geom[case_slot].valid = 1'b1;
    slot_geom[case_slot].p = FIELD_W'(code_p);
    slot_geom[case_slot].z = 6'(code_z);
    slot_geom[case_slot].rows = 4'(code_rows);
    slot_geom[case_slot].cols = 6'(code_cols);
    slot_geom[case_slot].entries = 7'(code_words.size());
    foreach (code_words[e]) begin
      slot_table[case_slot][e].shift = code_words[e][5:0];
      slot_table[case_slot][e].exponent = EXP_W'(code_words[e][15:8]);
      slot_table[case_slot][e].column = code_words[e][20:16];
      slot_table[case_slot][e].row = code_words[e][26:24];
    end

    // Plan the jobs and place their inputs in memory
    job_count = first_job + job_words.size();
    check(job_count <= MAX_JOBS, $sformatf("%s: %0d jobs fit the plan", dir, job_count));
    for (int unsigned j = first_job; j < job_count; j++) begin
      nbl_pkg::job_t job;
      int unsigned   short_syms;
      int unsigned   punct;
      short_syms = int'(short_words[j-first_job]);
      punct = int'(job_words[j-first_job][21:16]);
      job = '0;
      job.tag = 16'(j);
      job.op = job_words[j-first_job][0] ? nbl_pkg::OP_ENCODE : nbl_pkg::OP_DECODE;
      job.slot = 2'(case_slot);
      job.et = job_words[j-first_job][1];
      job.combine = job_words[j-first_job][2];
      job.max_iter = job_words[j-first_job][15:8];
      job.punct_cols = 6'(punct);
      job.short_syms = SYM_W'(short_syms);
      job.p = FIELD_W'(code_p);
      job.z = 6'(code_z);
      job.rows = 4'(code_rows);
      job.cols = 6'(code_cols);
      job.in_addr = region(0, j);
      job.out_addr = region(2, j);
      tx_syms[j] = code_n - punct * code_z - short_syms;
      job_failed[j] = 1'b0;
      job_finished[j] = 1'b0;
      if (job.op == nbl_pkg::OP_DECODE) begin
        if (harq_chain) job.harq_addr = region(1, 0);
        else if (harq_pairs) job.harq_addr = job.combine ? attempt_addr : region(1, j);
        else if (j % 3 != 2) job.harq_addr = region(1, j);
        if (harq_pairs && !harq_chain) begin
          check(!job.combine || attempt_addr != '0, $sformatf(
                "%s: job %0d combines with the write-back of an earlier DECODE", dir, j));
          attempt_addr = job.harq_addr;
        end
        staged_at[j] = staged_pos;
        llr_at[j] = llr_pos;
        out_at[j] = out_pos;
        chdec_at[j] = chdec_pos;
        app0_at[j] = (app0_words.size() >= app0_base + (decodes + 1) * code_n)
            ? int'(app0_base + decodes * code_n) : -1;
        harq_out_at[j] = (harq_out_bytes.size() > harq_out_base)
            ? int'(harq_out_base + decodes * code_n * code_p) : -1;
        for (int unsigned b = 0; b < tx_syms[j] * code_p; b++) begin
          u_dma.mem[job.in_addr+b] = {2'($urandom), llr_bytes[llr_pos+b][5:0]};
        end
        staged_pos += code_n * code_p;
        llr_pos += tx_syms[j] * code_p;
        out_pos += code_k - short_syms;
        chdec_pos += code_n;
        decodes++;
      end else begin
        info_at[j] = info_pos;
        out_at[j]  = out_pos;
        for (int unsigned b = 0; b < code_k - short_syms; b++) begin
          u_dma.mem[job.in_addr+b] = info_bytes[info_pos+b][7:0]
              | (8'($urandom) & ~((8'd1 << code_p) - 8'd1));
        end
        info_pos += code_k - short_syms;
        out_pos += tx_syms[j];
      end
      jobs[j] = job;
    end
    if (harq_chain) begin
      foreach (harq_bytes[b]) u_dma.mem[region(1, 0)+b] = {2'($urandom), harq_bytes[b][5:0]};
    end
    check(
        staged_pos == staged_bytes.size() && llr_pos == llr_bytes.size()
          && info_pos == info_bytes.size() && out_pos == out_bytes.size(),
        $sformatf("%s: record counts match the job list", dir));
    check(
        harq_out_bytes.size() == harq_out_base
            || harq_out_bytes.size() - harq_out_base == decodes * code_n * code_p,
        $sformatf("%s: one HARQ buffer per DECODE", dir));
  endtask

  // Field, length and information length of a job's code
  function automatic int unsigned job_p(int unsigned j);
    return int'(jobs[j].p);
  endfunction

  function automatic int unsigned widest_field();
    int unsigned widest = 0;
    for (int unsigned j = 0; j < job_count; j++) begin
      if (job_p(j) > widest) widest = job_p(j);
    end
    return widest;
  endfunction

  function automatic int unsigned job_n(int unsigned j);
    return int'(jobs[j].cols) * int'(jobs[j].z);
  endfunction

  function automatic int unsigned job_k(int unsigned j);
    return (int'(jobs[j].cols) - int'(jobs[j].rows)) * int'(jobs[j].z);
  endfunction

  // Core stand-in
  logic core_busy;
  logic core_init_done;
  int unsigned core_job_index;
  int core_done_timer;
  logic [P-1:0] row_chdec[ROWS_MAX][LANES];
  logic [P-1:0] row_dec[ROWS_MAX][LANES];
  int unsigned row_field[ROWS_MAX];
  bit row_unread[ROWS_MAX];
  vec_t got_vec[N_MAX];
  logic [P-1:0] got_chdec[N_MAX];
  int unsigned retire_queue[$];
  int unsigned out_queue_row[$];
  int unsigned out_queue_due[$];
  int unsigned out_last_row;
  int unsigned overwrites;
  int unsigned early_inits;
  int unsigned early_dones;
  int unsigned unexpected_rows;

  assign core_job_ready  = rst_n && !core_busy;
  assign core_done_valid = core_busy && core_init_done && (core_done_timer == 0);

  function automatic bit any_unread();
    foreach (row_unread[r]) if (row_unread[r]) return 1;
    return 0;
  endfunction

  function automatic logic [P-1:0] power_of(int unsigned field, logic [P-1:0] poly);
    return nbl_pkg::to_index(FIELD_W'(field), poly);
  endfunction

  // Decisions that the stand-in reports for a symbol of a job
  function automatic logic [P-1:0] final_poly(int unsigned j, int unsigned s);
    if (s < job_k(j) - int'(jobs[j].short_syms)) return out_bytes[out_at[j]+s][P-1:0];
    return '0;
  endfunction

  initial begin
    core_busy = 1'b0;
    core_init_done = 1'b0;
    core_done_timer = 0;
    core_out_ready = 1'b0;
    core_out_rsp_valid = 1'b0;
    overwrites = 0;
    early_inits = 0;
    early_dones = 0;
    unexpected_rows = 0;
    out_last_row = 0;
    forever begin
      bit job_fire;
      bit row_fire;
      bit last_fire;
      bit done_fire;
      bit read_fire;
      int unsigned job_tag;
      int unsigned row;
      int unsigned read_row;

      // Sample the handshakes of this cycle
      @(negedge clk);
      job_fire = core_job_valid && core_job_ready;
      job_tag = int'(core_job.tag);
      row_fire = init_valid;
      last_fire = row_fire && init_last;
      row = int'(init_row);
      done_fire = core_done_valid && core_done_ready;
      read_fire = core_out_valid && core_out_ready;
      read_row = int'(core_out_row);
      if (last_fire && any_unread()) begin
        early_inits++;
        $display("stage: job %0d took its last init row before the previous output was read",
                 core_job_index);
      end
      if (done_fire && any_unread()) begin
        early_dones++;
        $display("stage: job %0d finished before the previous output was read", core_job_index);
      end
      if (row_fire && (!core_busy || core_init_done)) begin
        unexpected_rows++;
        $display("stage: init row %0d delivered while the core stand-in cannot take it", row);
      end
      if (row_fire) begin
        if (row_unread[row]) overwrites++;
        row_field[row] = job_p(core_job_index);
        for (int unsigned lane = 0; lane < LANES; lane++) begin
          int unsigned s;
          s = row * LANES + lane;
          got_vec[s] = init_vec[lane];
          got_chdec[s] = init_chdec[lane];
          row_chdec[row][lane] = init_chdec[lane];
          row_dec[row][lane] = final_poly(core_job_index, s);
        end
      end

      // Act on them at the edge, one assignment per variable
      @(posedge clk);
      if (!rst_n) begin
        core_busy <= 1'b0;
        core_init_done <= 1'b0;
        core_out_ready <= 1'b0;
        core_out_rsp_valid <= 1'b0;
        out_queue_row = {};
        out_queue_due = {};
        waiting[WAIT_INIT] = 1'b0;
        for (int r = 0; r < ROWS_MAX; r++) row_unread[r] = 1'b0;
        continue;
      end
      begin
        logic busy_next;
        logic init_done_next;
        int timer_next;
        logic rsp_valid_next;
        logic [LANES-1:0][nbl_pkg::P_MAX-1:0] poly;
        logic [LANES-1:0] changed;
        busy_next = core_busy;
        init_done_next = core_init_done;
        timer_next = core_done_timer;
        rsp_valid_next = 1'b0;
        poly = core_out_poly;
        changed = core_out_changed;

        // Take the job and the last init row
        if (job_fire) begin
          busy_next = 1'b1;
          init_done_next = 1'b0;
          core_job_index = job_tag;
          init_start[job_tag] = cycle;
          wait_begin(WAIT_INIT, epoch, $sformatf(
                     "channel vectors of job %0d from symbol LLR", job_tag));
        end
        if (last_fire) begin
          wait_end(WAIT_INIT);
          init_done_next = 1'b1;
          timer_next = $urandom_range(40);
          init_end[core_job_index] = cycle;
          check_init(core_job_index);
        end

        // Finish the decode
        if (core_busy && core_init_done && core_done_timer > 0 && !done_fire) timer_next--;
        if (done_fire) begin
          int unsigned out_rows;
          busy_next = 1'b0;
          init_done_next = 1'b0;
          out_rows = (job_k(core_job_index) - int'(jobs[core_job_index].short_syms) + LANES - 1) /
              LANES;
          for (int unsigned r = 0; r < out_rows; r++) row_unread[r] = 1'b1;
          out_last_row = out_rows - 1;
          retire_queue.push_back(core_job_index);
        end

        // Answer output reads in order after a random delay, the last row of a job late, so
        // that a shorter next job can reach its last init row while that row is unread
        if (read_fire) begin
          int unsigned delay;
          out_queue_row.push_back(read_row);
          delay = ($urandom_range(9) == 0) ? $urandom_range(60, 10) : $urandom_range(3);
          if (read_row == out_last_row) delay = $urandom_range(60, 40);
          out_queue_due.push_back(cycle + delay);
        end
        if (out_queue_row.size() != 0 && out_queue_due[0] <= cycle) begin
          int unsigned answer;
          answer = out_queue_row.pop_front();
          void'(out_queue_due.pop_front());
          row_unread[answer] = 1'b0;
          rsp_valid_next = 1'b1;
          for (int unsigned lane = 0; lane < LANES; lane++) begin
            poly[lane] = row_dec[answer][lane];
            changed[lane] = (power_of(row_field[answer], row_dec[answer][lane]) !=
                             row_chdec[answer][lane]);
          end
        end

        core_busy <= busy_next;
        core_init_done <= init_done_next;
        core_done_timer <= timer_next;

        // Read output rows only between decodes, as the core does
        core_out_ready <= !(busy_next && init_done_next) && ($urandom_range(99) >= stall);
        core_out_rsp_valid <= rsp_valid_next;
        core_out_poly <= poly;
        core_out_changed <= changed;
      end
    end
  end

  // Compare the channel vectors of a job with the model
  function automatic void check_init(int unsigned j);
    int unsigned vec_errors = 0;
    int unsigned dec_errors = 0;
    int unsigned dec_w;
    dec_w = (case_nm > 1) ? $clog2(case_nm) : 1;
    for (int unsigned s = 0; s < job_n(j); s++) begin
      if (got_chdec[s] != chdec_bytes[chdec_at[j]+s][P-1:0]) begin
        if (dec_errors < 4) begin
          $display("  job %0d symbol %0d: channel decision %0d, model %0d", j, s, got_chdec[s],
                   chdec_bytes[chdec_at[j]+s][P-1:0]);
        end
        dec_errors++;
      end
      if (app0_at[j] >= 0 && case_nm == NM) begin
        word_t model;
        logic [Q-1:0] mask;
        int unsigned position;
        bit same;
        model = app0_words[app0_at[j]+s];
        mask = Q'(model >> (6 * (NM - 1) + dec_w));
        position = int'((model >> (6 * (NM - 1))) & ((1 << dec_w) - 1));
        same = (got_vec[s].mask == (mask & ((Q'(1) << (1 << job_p(j))) - Q'(1)))) &&
            (int'(got_vec[s].dec) == position);
        for (int unsigned i = 0; i < NM - 1; i++) begin
          if (got_vec[s].llr[i] != model[6*i+:6]) same = 0;
        end
        if (!same) begin
          if (vec_errors < 4) begin
            $display("  job %0d symbol %0d: vector %h, model %h", j, s, got_vec[s], model);
          end
          vec_errors++;
        end
      end
    end
    check(dec_errors == 0, $sformatf(
          "job %0d: %0d channel decisions differ from the model", j, dec_errors));
    if (app0_at[j] >= 0 && case_nm == NM) begin
      check(vec_errors == 0, $sformatf(
            "job %0d: %0d channel vectors differ from the model", j, vec_errors));
    end
  endfunction

  // Compare the staging RAM of a staged DECODE with the model
  task automatic check_staging(int unsigned j);
    int unsigned errors = 0;
    for (int unsigned s = 0; s < job_n(j); s++) begin
      for (int unsigned b = 0; b < job_p(j); b++) begin
        logic [5:0] got;
        got = u_ratemat.u_stage_ram.mem[s/2][(s%2)*P*6+b*6+:6];
        if (got != staged_bytes[staged_at[j]+s*job_p(j)+b][5:0]) errors++;
      end
    end
    check(errors == 0, $sformatf("job %0d: %0d staged LLRs differ from the model", j, errors));
  endtask

  // Compare bytes in memory
  task automatic check_bytes(input string what, input logic [31:0] addr, ref word_t expected[$],
                             input int unsigned from, input int unsigned count,
                             input bit sign_extend);
    int unsigned errors = 0;
    for (int unsigned b = 0; b < count; b++) begin
      logic [7:0] want;
      logic [7:0] got;
      want = expected[from+b][7:0];
      if (sign_extend) want = {{2{want[5]}}, want[5:0]};
      got = u_dma.read_byte(addr + b);
      if (got != want) begin
        if (errors < 4) $display("  %s byte %0d: %h, expected %h", what, b, got, want);
        errors++;
      end
    end
    check(u_dma.read_byte(addr - 1) == 8'hEE && u_dma.read_byte(addr + count) == 8'hEE, $sformatf(
          "%s: bytes around the buffer untouched", what));
    check(errors == 0, $sformatf("%s: %0d of %0d bytes differ", what, errors, count));
  endtask

  // Arm the error of a job just before it stages or retires
  task automatic arm_error(int unsigned j, bit retire);
    if (int'(j) != err_job) return;
    if (retire) begin
      if (err_kind == ERR_OUT) u_dma.wr_err_req[1] = int'(u_dma.wr_requests[1]);
      return;
    end
    case (err_kind)
      ERR_LLR: u_dma.rd_err_beat[0] = $urandom_range((tx_syms[j] * job_p(j) - 1) / 16);
      ERR_INFO: u_dma.rd_err_beat[0] = $urandom_range((job_k(j) - jobs[j].short_syms - 1) / 16);
      ERR_HARQ_RD: u_dma.rd_err_beat[1] = $urandom_range((job_n(j) * job_p(j) - 1) / 16);
      ERR_HARQ_WR: u_dma.wr_err_req[0] = int'(u_dma.wr_requests[0]);
      ERR_CW: u_dma.wr_err_req[2] = int'(u_dma.wr_requests[2]);
      default: ;
    endcase
  endtask

  // After an error the other streams of the job are cancelled in the cycle that the error shows,
  // or in the cycle after their request is taken, unless they had ended
  function automatic bit cancelled_in_time(bit seen, time cancel_at, time accepted, time done_at,
                                           time shown);
    time limit;
    limit = ((accepted > shown) ? accepted : shown) + CLOCK_PERIOD;
    if (done_at > accepted && done_at <= shown + CLOCK_PERIOD / 2) return 1'b1;
    return seen && cancel_at <= limit;
  endfunction

  function automatic void check_cancels(int unsigned j);
    time shown;
    bit  ok;
    case (err_kind)
      ERR_LLR: shown = u_dma.rd_err_time[0];
      ERR_HARQ_RD: shown = u_dma.rd_err_time[1];
      ERR_HARQ_WR: shown = u_dma.wr_err_time[0];
      default: return;
    endcase
    if (jobs[j].harq_addr != '0 && err_kind != ERR_HARQ_WR) begin
      ok = cancelled_in_time(
          u_dma.wr_cancel_seen[0],
          u_dma.wr_cancel_time[0],
          u_dma.wr_accept_time[0],
          u_dma.wr_done_time[0],
          shown
      );
      check(ok, $sformatf("job %0d: write-back cancelled in the cycle of the error", j));
    end
    if (jobs[j].combine && err_kind != ERR_HARQ_RD) begin
      ok = cancelled_in_time(
          u_dma.rd_cancel_seen[1],
          u_dma.rd_cancel_time[1],
          u_dma.rd_accept_time[1],
          u_dma.rd_done_time[1],
          shown
      );
      check(ok, $sformatf("job %0d: HARQ read cancelled in the cycle of the error", j));
    end
    if (err_kind != ERR_LLR && tx_syms[j] != 0) begin
      ok = cancelled_in_time(
          u_dma.rd_cancel_seen[0],
          u_dma.rd_cancel_time[0],
          u_dma.rd_accept_time[0],
          u_dma.rd_done_time[0],
          shown
      );
      check(ok, $sformatf("job %0d: LLR read cancelled in the cycle of the error", j));
    end
  endfunction

  function automatic bit stage_error_expected(int unsigned j);
    return int'(j) == err_job && (err_kind == ERR_LLR || err_kind == ERR_INFO
        || err_kind == ERR_HARQ_RD || err_kind == ERR_HARQ_WR || err_kind == ERR_CW);
  endfunction

  // Stage every job in order
  int unsigned exec_queue[$];
  int unsigned processes_done;

  task automatic stager(int unsigned my_epoch);
    for (int unsigned j = 0; j < job_count; j++) begin
      bit is_decode;
      bit err;
      is_decode = (jobs[j].op == nbl_pkg::OP_DECODE);
      arm_error(j, 0);
      if (is_decode) begin
        rm_stage_valid <= 1'b1;
        rm_stage_job   <= jobs[j];
        wait_begin(WAIT_STAGER, my_epoch, $sformatf("rate matching to take job %0d", j));
        do begin
          @(negedge clk);
          if (epoch != my_epoch) return;
        end while (!rm_stage_ready);
        wait_end(WAIT_STAGER);
        @(posedge clk);
        rm_start[j] = cycle;
        rm_stage_valid <= 1'b0;
        wait_begin(WAIT_STAGER, my_epoch, $sformatf("rate matching of job %0d to finish", j));
        do begin
          @(negedge clk);
          if (epoch != my_epoch) return;
        end while (!rm_done_valid);
        wait_end(WAIT_STAGER);
        err = rm_done_err;
        @(posedge clk);
        rm_end[j] = cycle;
      end else begin
        enc_stage_valid <= 1'b1;
        enc_stage_job   <= jobs[j];
        wait_begin(WAIT_STAGER, my_epoch, $sformatf("encoder to take job %0d", j));
        do begin
          @(negedge clk);
          if (epoch != my_epoch) return;
        end while (!enc_stage_ready);
        wait_end(WAIT_STAGER);
        @(posedge clk);
        enc_start[j] = cycle;
        enc_stage_valid <= 1'b0;
        wait_begin(WAIT_STAGER, my_epoch, $sformatf("encode of job %0d to finish", j));
        do begin
          @(negedge clk);
          if (epoch != my_epoch) return;
        end while (!enc_done_valid);
        wait_end(WAIT_STAGER);
        err = enc_done_err;
        @(posedge clk);
        enc_end[j] = cycle;
      end
      check(err == stage_error_expected(j), $sformatf("job %0d: stage error flag %0d", j, err));
      if (err && is_decode) check_cancels(j);
      if (err) begin
        job_failed[j]   = 1'b1;
        job_finished[j] = 1'b1;
        @(negedge clk);
        check(stage_free, $sformatf("job %0d: staging RAM free after the error", j));
        @(posedge clk);
        continue;
      end
      if (is_decode) begin
        check_staging(j);
        if (jobs[j].harq_addr != '0) begin
          // Take the write-back from the model's HARQ buffer where the case has one, else from the staged LLRs
          if (harq_out_at[j] >= 0)
            check_bytes($sformatf("job %0d HARQ write-back", j), jobs[j].harq_addr, harq_out_bytes,
                        harq_out_at[j], job_n(j) * job_p(j), 0);
          else
            check_bytes($sformatf("job %0d HARQ write-back", j), jobs[j].harq_addr, staged_bytes,
                        staged_at[j], job_n(j) * job_p(j), 1);
        end
        exec_queue.push_back(j);
      end else begin
        check_bytes($sformatf("job %0d codeword", j), jobs[j].out_addr, out_bytes, out_at[j],
                    tx_syms[j], 0);
        job_finished[j] = 1'b1;
      end
    end
    processes_done++;
  endtask

  // Issue exec commands in order
  task automatic executor(int unsigned my_epoch);
    int unsigned decodes = 0;
    for (int unsigned j = 0; j < job_count; j++) begin
      if (jobs[j].op == nbl_pkg::OP_DECODE) decodes++;
    end
    for (int unsigned count = 0; count < decodes; count++) begin
      int unsigned j;
      while (exec_queue.size() == 0) begin
        @(posedge clk);
        if (epoch != my_epoch) return;
        if (all_finished()) begin
          processes_done++;
          return;
        end
      end
      j = exec_queue.pop_front();
      exec_valid <= 1'b1;
      exec_job   <= jobs[j];
      wait_begin(WAIT_EXECUTOR, my_epoch, $sformatf("symbol LLR to take job %0d", j));
      do begin
        @(negedge clk);
        if (epoch != my_epoch) return;
      end while (!exec_ready);
      wait_end(WAIT_EXECUTOR);
      @(posedge clk);
      exec_valid <= 1'b0;
      @(posedge clk);
    end
    processes_done++;
  endtask

  // Retire decodes as the core finishes them
  task automatic retirer(int unsigned my_epoch);
    forever begin
      int unsigned j;
      bit expect_err;
      bit got_err;
      int got_changed;
      while (retire_queue.size() == 0) begin
        @(posedge clk);
        if (epoch != my_epoch) return;
        if (all_finished()) begin
          processes_done++;
          return;
        end
      end
      j = retire_queue.pop_front();
      expect_err = (int'(j) == err_job) && (err_kind == ERR_OUT);

      // Hold the retire back now and then, beyond the staging of the next job, so that the
      // next init reaches rows not yet read
      if (stall != 0 && $urandom_range(2) == 0) begin
        repeat ($urandom_range(
            2 * job_n(j) * job_p(j)
        )) begin
          @(posedge clk);
          if (epoch != my_epoch) return;
        end
      end
      arm_error(j, 1);
      ret_valid <= 1'b1;
      ret_job   <= jobs[j];
      wait_begin(WAIT_RETIRER, my_epoch, $sformatf("output unit to take the retire of job %0d", j));
      do begin
        @(negedge clk);
        if (epoch != my_epoch) return;
      end while (!ret_ready);
      wait_end(WAIT_RETIRER);
      @(posedge clk);
      ret_valid <= 1'b0;
      wait_begin(WAIT_RETIRER, my_epoch, $sformatf("output write of job %0d to finish", j));
      do begin
        @(negedge clk);
        if (epoch != my_epoch) return;
      end while (!ret_done_valid);
      wait_end(WAIT_RETIRER);
      got_err = ret_done_err;
      got_changed = int'(ret_done_changed);
      @(posedge clk);
      check(got_err == expect_err, $sformatf("job %0d: retire error flag %0d", j, got_err));
      check(got_changed == int'(expect_words[j][31:16]), $sformatf(
            "job %0d: %0d symbols changed, model %0d", j, got_changed, expect_words[j][31:16]));
      if (!expect_err) begin
        int unsigned out_syms;
        out_syms = job_k(j) - jobs[j].short_syms;
        check_bytes($sformatf("job %0d output", j), jobs[j].out_addr, out_bytes, out_at[j],
                    out_syms, 0);
      end
      job_finished[j] = 1'b1;
    end
  endtask

  function automatic bit all_finished();
    for (int unsigned j = 0; j < job_count; j++) begin
      if (!job_finished[j]) return 0;
    end
    return 1;
  endfunction

  // Acknowledge decodes with random delay
  initial begin
    core_done_ready = 1'b0;
    forever begin
      @(posedge clk);
      core_done_ready <= ($urandom_range(99) >= stall);
    end
  end

  // Load the cases of a run, given as folders joined by '+', one after the other
  task automatic load_parts(input string dirs, input int unsigned number);
    int unsigned start = 0;
    int unsigned part = 0;
    for (int unsigned i = 0; i <= dirs.len(); i++) begin
      if (i == dirs.len() || dirs[i] == "+") begin
        load_case(dirs.substr(start, i - 1), number + part, part != 0);
        part++;
        start = i + 1;
      end
    end
  endtask

  // Run one case, optionally resetting in mid-traffic first
  task automatic run_case(input string dir, input int unsigned number);
    int unsigned start;
    int unsigned my_epoch;
    bit reset_pending;
    reset_pending = (err_kind == ERR_RESET);
    forever begin
      u_dma.clear();
      u_dma.stall_percent = stall;
      load_parts(dir, number);
      if (widest_field() > PMAX) begin
        check(0, $sformatf("%s: field GF(2^%0d) is outside this build", dir, widest_field()));
        return;
      end
      case_name = dir;
      retire_queue = {};
      exec_queue = {};
      overwrites = 0;
      early_inits = 0;
      early_dones = 0;
      unexpected_rows = 0;
      rm_stage_valid <= 1'b0;
      enc_stage_valid <= 1'b0;
      exec_valid <= 1'b0;
      ret_valid <= 1'b0;
      // Issue the first command in the first cycle out of reset
      @(posedge clk);
      rst_n <= 1'b1;
      start = cycle;
      my_epoch = epoch;
      processes_done = 0;
      fork
        stager(my_epoch);
        executor(my_epoch);
        retirer(my_epoch);
      join_none
      while (processes_done < 3 && cycle - start < CASE_CYCLES) begin
        @(posedge clk);
        if (reset_pending && int'(cycle - start) == 2000 + 977 * err_job) break;
      end
      epoch++;
      @(posedge clk);
      if (reset_pending && processes_done < 3) begin
        $display("stage: %s reset in mid-traffic at cycle %0d", dir, cycle - start);
        reset_pending = 0;
        rst_n <= 1'b0;
        repeat (5) @(posedge clk);
        continue;
      end
      break;
    end
    check(processes_done == 3, $sformatf("%s: finished within %0d cycles", dir, CASE_CYCLES));
    check(all_finished(), $sformatf("%s: every job finished", dir));
    check(overwrites == 0, $sformatf(
          "%s: %0d init rows overwrote unread output rows", dir, overwrites));
    check(early_inits == 0, $sformatf(
          "%s: %0d last init rows taken before the previous output was read", dir, early_inits));
    check(early_dones == 0, $sformatf(
          "%s: %0d decodes finished before the previous output was read", dir, early_dones));
    check(unexpected_rows == 0, $sformatf(
          "%s: %0d init rows delivered outside the init of a job", dir, unexpected_rows));
    check(u_dma.protocol_errors == 0, $sformatf("%s: DMA requests well formed", dir));
    rst_n <= 1'b0;
    repeat (3) @(posedge clk);
  endtask

  // Main sequence
  initial begin
    string list;
    string dir;
    int fd;
    int unsigned number = 0;
    int seed = 1;
    rm_stage_valid = 1'b0;
    enc_stage_valid = 1'b0;
    exec_valid = 1'b0;
    ret_valid = 1'b0;
    rm_stage_job = '0;
    enc_stage_job = '0;
    exec_job = '0;
    ret_job = '0;
    void'($value$plusargs("seed=%d", seed));
    void'($urandom(seed));
    if (!$value$plusargs("cases=%s", list)) begin
      $display("stage: no +cases=FILE given");
      $display("0 passed, 1 failed");
      $finish;
    end
    fd = $fopen(list, "r");
    if (fd == 0) begin
      $display("stage: cannot open %s", list);
      $display("0 passed, 1 failed");
      $finish;
    end
    repeat (4) @(posedge clk);

    // Each line: folder, stall percent, error job, error kind
    while (!$feof(
        fd
    )) begin
      string line;
      int fields;
      if ($fgets(line, fd) == 0) break;
      if (line.len() < 2 || line.substr(0, 0) == "#") continue;
      fields = $sscanf(line, "%s %d %d %d", dir, stall, err_job, err_kind);
      if (fields != 4) begin
        check(0, $sformatf("case list line not understood: %s", line));
        continue;
      end
      $display(
          "stage: case %0d %s, stall %0d%%, error kind %0d at job %0d (LANES=%0d NM=%0d PMAX=%0d)",
          number, dir, stall, err_kind, err_job, LANES, NM, PMAX);
      run_case(dir, number);
      for (int unsigned j = 0; j < job_count; j++) begin
        if (jobs[j].op == nbl_pkg::OP_DECODE && !job_failed[j]) begin
          $display("stage: job %0d staging of %0d bit LLRs in %0d cycles", j, job_n(j) * job_p(j),
                   rm_end[j] - rm_start[j]);
        end
        if (jobs[j].op == nbl_pkg::OP_DECODE && !job_failed[j] && init_end[j] > init_start[j]) begin
          int unsigned cycles;
          cycles = init_end[j] - init_start[j];
          $display("stage: job %0d init of %0d symbols in %0d cycles (%0d.%02d symbols per cycle)",
                   j, job_n(j), cycles, job_n(j) / cycles, (100 * job_n(j) / cycles) % 100);
        end
        if (jobs[j].op == nbl_pkg::OP_ENCODE && !job_failed[j]) begin
          $display("stage: job %0d encode of N=%0d in %0d cycles", j, job_n(j),
                   enc_end[j] - enc_start[j]);
        end
      end
      $display("stage: after case %0d, %0d passed, %0d failed", number, passed, failed);
      number++;
    end
    $fclose(fd);
    $display("stage: longest wait %0d cycles, %s (watchdog at %0d)", longest_wait, longest_step,
             WATCHDOG_CYCLES);
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "stage: failures");
    $finish;
  end

endmodule

// Host ring and retire ordering harness

module nbl_host_fv #(
    // The two-core tasks prove a table of 4 jobs, not the 8 that the block builds at PIPES = 2.
    // Table sizes differ only in their index widths, and 4 entries already hold the most that the
    // cores, the finish queue and nbl_out can hold at once (a decode in each core and one more
    // being output) next to a job in stage.
    parameter int unsigned JOBS = 4,
    parameter int unsigned PIPES = 1,
    parameter int unsigned RING_W = 3,
    parameter bit FAIR = 1'b0,
    parameter int unsigned WAIT = 2,
    // A fair core may hold its done report for CORE_WAIT cycles. Above WAIT, a later decode can
    // then finish before an older one.
    parameter int unsigned CORE_WAIT = WAIT,
    parameter int unsigned RETIRE_BOUND = 32,
    parameter int unsigned FETCH_BOUND = 20,
    localparam int unsigned CORE_W = (PIPES > 1) ? $clog2(PIPES) : 1
) (
    input logic                      clk,
    input logic                      rst_n,
    // Firmware
    input logic                      fw_go,
    input logic [               2:0] fw_reg,
    input logic [        RING_W-1:0] fw_data,
    // Code slots
    input logic                      hold_in,
    input logic                      load_busy_in,
    input logic [nbl_pkg::SLOTS-1:0] slot_valid_in,
    // Descriptor reads
    input logic                      fetch_ready_in,
    input logic                      beat_offer,
    input logic [               1:0] op_in,
    input logic [               1:0] slot_in,
    input logic [               4:0] variant_in,
    input logic                      mark_in,
    input logic                      fetch_done_offer,
    input logic                      fetch_err_in,
    // Completion writes
    input logic                      cpl_ready_in,
    input logic                      cpl_take_in,
    input logic                      cpl_done_offer,
    input logic                      cpl_err_in,
    // Job units
    input logic                      stage_ready_in,
    input logic                      stage_done_offer,
    input logic                      stage_err_in,
    input logic                      exec_ready_in,
    input logic [         PIPES-1:0] exec_done_offer,
    input logic [         PIPES-1:0] exec_max_iter_in,
    input logic                      ret_ready_in,
    input logic                      rows_read_offer,
    input logic                      ret_done_offer,
    input logic                      ret_err_in,
    input logic                      recycle_in
);

  import nbl_pkg::job_t;
  import nbl_pkg::cpl_t;
  import nbl_pkg::status_e;
  import nbl_pkg::STATUS_OK;
  import nbl_pkg::STATUS_MAX_ITER;
  import nbl_pkg::STATUS_AXI_ERR;
  import nbl_pkg::STATUS_BAD_CODE;
  import nbl_pkg::OP_DECODE;
  import nbl_pkg::OP_ENCODE;
  import nbl_pkg::SLOTS;

  localparam int unsigned JOB_COUNT_W = $clog2(JOBS + 1);
  localparam int unsigned WAIT_W = $clog2(((CORE_WAIT > WAIT) ? CORE_WAIT : WAIT) + 1);
  localparam int unsigned RETIRE_W = $clog2(RETIRE_BOUND + 1);
  localparam int unsigned FETCH_W = $clog2(FETCH_BOUND + 1);
  localparam int unsigned BEAT_W = 128;

  // Every slot holds the same small code, valid or not
  localparam logic [nbl_pkg::Z_W-1:0] CODE_Z = 6'd8;
  localparam logic [3:0] CODE_ROWS = 4'd1;
  localparam logic [5:0] CODE_COLS = 6'd2;
  localparam int unsigned INFO_SYMS = 8;

  // Register byte offsets
  localparam logic [11:0] REG_CTRL = 12'h008;
  localparam logic [11:0] REG_ERR_STATUS = 12'h018;
  localparam logic [11:0] REG_SQ_BASE = 12'h020;
  localparam logic [11:0] REG_SQ_SIZE = 12'h024;
  localparam logic [11:0] REG_SQ_TAIL = 12'h028;
  localparam logic [11:0] REG_CQ_BASE = 12'h030;
  localparam logic [11:0] REG_CQ_SIZE = 12'h034;
  localparam logic [11:0] REG_CQ_HEAD = 12'h03C;

  // Tags that mark two tracked jobs, every other job carries NONE
  localparam logic [1:0] CODE_NONE = 2'd0;
  localparam logic [1:0] CODE_FIRST = 2'd1;
  localparam logic [1:0] CODE_SECOND = 2'd2;
  localparam logic [1:0] CODE_STRAY = 2'd3;

  typedef enum logic [1:0] {
    TRACK_FREE,
    TRACK_FETCH,
    TRACK_QUEUED,
    TRACK_DONE
  } track_e;

  typedef enum logic [1:0] {
    FW_IDLE,
    FW_WRITE,
    FW_RESPONSE
  } fw_state_e;

  typedef enum logic [1:0] {
    RD_IDLE,
    RD_BEATS,
    RD_DONE
  } rd_state_e;

  typedef enum logic [1:0] {
    WR_IDLE,
    WR_DATA,
    WR_DONE
  } wr_state_e;

  // Environment channels that owe the design an answer, the done report of core k last as
  // CH_CORE_DONE + k
  typedef enum logic [3:0] {
    CH_FETCH_REQ,
    CH_BEAT,
    CH_FETCH_DONE,
    CH_CPL_REQ,
    CH_CPL_DATA,
    CH_CPL_DONE,
    CH_STAGE_TAKE,
    CH_STAGE_DONE,
    CH_EXEC_TAKE,
    CH_RET_TAKE,
    CH_RET_ROWS,
    CH_RET_DONE,
    CH_CORE_DONE
  } channel_e;
  localparam int unsigned CHANNELS = CH_CORE_DONE + PIPES;

  // Design under test
  nbl_pkg::lite_req_t                   lite_req;
  nbl_pkg::lite_rsp_t                   lite_rsp;
  /* verilator lint_off UNUSEDSIGNAL */
  logic                                 irq;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                 ctrl_enable;
  logic               [           31:0] sq_base;
  logic               [           15:0] sq_size;
  logic               [           15:0] sq_tail;
  logic                                 sq_reset;
  logic               [           15:0] sq_head;
  logic               [           31:0] cq_base;
  logic               [           15:0] cq_size;
  logic               [           15:0] cq_head;
  logic                                 cq_reset;
  logic               [           15:0] cq_tail;
  logic                                 cq_phase;
  logic                                 err_fetch;
  logic                                 err_cpl;
  logic                                 fetch_idle;
  logic                                 insert_valid;
  job_t                                 insert_job;
  logic                                 table_free;
  logic                                 table_empty;
  logic               [JOB_COUNT_W-1:0] job_count;
  /* verilator lint_off UNUSEDSIGNAL */
  logic               [      SLOTS-1:0] slot_in_use;
  logic               [           15:0] fetch_err_index;
  logic               [           15:0] cpl_err_index;
  logic                                 fetch_cancel;
  logic                                 cpl_cancel;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                 block_idle;
  logic                                 cpl_event;
  logic                                 fetch_err_event;
  logic                                 cpl_err_event;
  logic                                 commit_hold;
  nbl_pkg::geom_t     [      SLOTS-1:0] slot_geom;
  logic                                 load_busy;

  logic                                 fetch_req_valid;
  logic                                 fetch_req_ready;
  logic               [           31:0] fetch_req_addr;
  logic               [           15:0] fetch_req_bytes;
  logic                                 fetch_data_valid;
  logic                                 fetch_data_ready;
  logic               [          127:0] fetch_data;
  logic                                 fetch_data_last;
  logic                                 fetch_done_valid;
  logic                                 fetch_done_err;
  logic                                 cpl_req_valid;
  logic                                 cpl_req_ready;
  logic               [           31:0] cpl_req_addr;
  logic               [           15:0] cpl_req_bytes;
  logic                                 cpl_data_valid;
  logic                                 cpl_data_ready;
  logic               [          127:0] cpl_data;
  logic                                 cpl_done_valid;
  logic                                 cpl_done_err;

  logic                                 dec_stage_valid;
  logic                                 dec_stage_ready;
  job_t                                 dec_stage_job;
  logic                                 dec_stage_done_valid;
  logic                                 enc_stage_valid;
  logic                                 enc_stage_ready;
  job_t                                 enc_stage_job;
  logic                                 enc_stage_done_valid;
  logic                                 stage_done_err;
  logic                                 exec_valid;
  logic                                 exec_ready;
  job_t                                 exec_job;
  logic               [     CORE_W-1:0] exec_core;
  logic               [      PIPES-1:0] done_valid;
  /* verilator lint_off UNUSEDSIGNAL */
  logic                                 done_ready;
  /* verilator lint_on UNUSEDSIGNAL */
  status_e            [      PIPES-1:0] done_status;
  logic                                 ret_valid;
  logic                                 ret_ready;
  job_t                                 ret_job;
  logic               [     CORE_W-1:0] ret_core;
  logic               [      PIPES-1:0] out_hold;
  logic                                 ret_done_valid;
  logic                                 ret_done_err;

  // Connect the register file, fetch and job table as the host top does
  assign block_idle = fetch_idle && table_empty;
  assign load_busy  = load_busy_in || commit_hold;

  nbl_host_regs #(
      .JOBS(JOBS)
  ) u_regs (
      .clk              (clk),
      .rst_n            (rst_n),
      .lite_req         (lite_req),
      .lite_rsp         (lite_rsp),
      .irq              (irq),
      .ctrl_enable      (ctrl_enable),
      .sq_base          (sq_base),
      .sq_size          (sq_size),
      .sq_tail          (sq_tail),
      .sq_reset         (sq_reset),
      .cq_base          (cq_base),
      .cq_size          (cq_size),
      .cq_head          (cq_head),
      .cq_reset         (cq_reset),
      .err_fetch        (err_fetch),
      .err_cpl          (err_cpl),
      .sq_head          (sq_head),
      .cq_tail          (cq_tail),
      .cq_phase         (cq_phase),
      .block_idle       (block_idle),
      .job_count        (job_count),
      .cpl_event        (cpl_event),
      .fetch_err_event  (fetch_err_event),
      .fetch_err_index  (fetch_err_index),
      .cpl_err_event    (cpl_err_event),
      .cpl_err_index    (cpl_err_index),
      .load_event       (1'b0),
      .load_busy        (load_busy),
      .load_status_word ('0),
      .code_geom_word   ('0),
      .code_entries_word('0),
      .code_index_word  ('0),
      .code_data_word   ('0),
      .slot_geom_word   ('0),
      .code_geom_we     (),
      .code_entries_we  (),
      .code_index_we    (),
      .code_data_we     (),
      .code_commit_we   (),
      .code_wdata       ()
  );

  nbl_host_fetch u_fetch (
      .clk            (clk),
      .rst_n          (rst_n),
      .ctrl_enable    (ctrl_enable),
      .halted         (err_fetch || err_cpl || fetch_err_event || cpl_err_event),
      .sq_base        (sq_base),
      .sq_size        (sq_size),
      .sq_tail        (sq_tail),
      .sq_reset       (sq_reset),
      .sq_head        (sq_head),
      .commit_hold    (commit_hold),
      .table_free     (table_free),
      .slot_geom      (slot_geom),
      .fetch_idle     (fetch_idle),
      .rd_req_valid   (fetch_req_valid),
      .rd_req_ready   (fetch_req_ready),
      .rd_req_addr    (fetch_req_addr),
      .rd_req_bytes   (fetch_req_bytes),
      .rd_data_valid  (fetch_data_valid),
      .rd_data_ready  (fetch_data_ready),
      .rd_data        (fetch_data),
      .rd_data_last   (fetch_data_last),
      .rd_done_valid  (fetch_done_valid),
      .rd_done_err    (fetch_done_err),
      .rd_cancel      (fetch_cancel),
      .insert_valid   (insert_valid),
      .insert_job     (insert_job),
      .fetch_err_event(fetch_err_event),
      .fetch_err_index(fetch_err_index)
  );

  nbl_host_jobs #(
      .JOBS (JOBS),
      .PIPES(PIPES)
  ) u_jobs (
      .clk                 (clk),
      .rst_n               (rst_n),
      .insert_valid        (insert_valid),
      .insert_job          (insert_job),
      .table_free          (table_free),
      .table_empty         (table_empty),
      .job_count           (job_count),
      .slot_in_use         (slot_in_use),
      .dec_stage_valid     (dec_stage_valid),
      .dec_stage_ready     (dec_stage_ready),
      .dec_stage_job       (dec_stage_job),
      .dec_stage_done_valid(dec_stage_done_valid),
      .dec_stage_done_err  (stage_done_err),
      .enc_stage_valid     (enc_stage_valid),
      .enc_stage_ready     (enc_stage_ready),
      .enc_stage_job       (enc_stage_job),
      .enc_stage_done_valid(enc_stage_done_valid),
      .enc_stage_done_err  (stage_done_err),
      .exec_valid          (exec_valid),
      .exec_ready          (exec_ready),
      .exec_job            (exec_job),
      .exec_core           (exec_core),
      .done_valid          (done_valid),
      .done_ready          (done_ready),
      .done_status         (done_status),
      .done_iterations     ('0),
      .ret_valid           (ret_valid),
      .ret_ready           (ret_ready),
      .ret_job             (ret_job),
      .ret_core            (ret_core),
      .out_hold            (out_hold),
      .ret_done_valid      (ret_done_valid),
      .ret_done_err        (ret_done_err),
      .ret_done_changed    ('0),
      .cq_base             (cq_base),
      .cq_size             (cq_size),
      .cq_head             (cq_head),
      .cq_reset            (cq_reset),
      .cq_tail             (cq_tail),
      .cq_phase            (cq_phase),
      .err_cpl             (err_cpl),
      .wr_req_valid        (cpl_req_valid),
      .wr_req_ready        (cpl_req_ready),
      .wr_req_addr         (cpl_req_addr),
      .wr_req_bytes        (cpl_req_bytes),
      .wr_data_valid       (cpl_data_valid),
      .wr_data_ready       (cpl_data_ready),
      .wr_data             (cpl_data),
      .wr_done_valid       (cpl_done_valid),
      .wr_done_err         (cpl_done_err),
      .wr_cancel           (cpl_cancel),
      .cpl_event           (cpl_event),
      .cpl_err_event       (cpl_err_event),
      .cpl_err_index       (cpl_err_index)
  );

  // Reference rings and job count
  logic [           15:0] model_sq_head;
  logic [           15:0] model_cq_tail;
  logic                   model_cq_phase;
  logic [JOB_COUNT_W-1:0] outstanding;
  logic [           15:0] sq_waiting;
  logic                   cq_blocked;

  // Ring index helpers
  function automatic logic [15:0] ring_next(logic [15:0] index, logic [15:0] size);
    return (index + 16'd1 == size) ? '0 : index + 16'd1;
  endfunction

  function automatic logic [15:0] ring_distance(logic [15:0] from, logic [15:0] to,
                                                logic [15:0] size);
    return (to >= from) ? to - from : to + size - from;
  endfunction

  function automatic logic [1:0] code_of(logic [15:0] tag);
    return (tag[15:2] == '0) ? tag[1:0] : CODE_STRAY;
  endfunction

  // Answer each channel when offered, or at once after WAIT cycles when fair, CORE_WAIT for a core
  logic [CHANNELS-1:0]             owed;
  logic [CHANNELS-1:0]             offered;
  logic [CHANNELS-1:0]             answer;
  logic [CHANNELS-1:0][WAIT_W-1:0] waited;

  always_comb begin
    for (int unsigned c = 0; c < CHANNELS; c++) begin
      answer[c] = offered[c] ||
          (FAIR && owed[c] && 32'(waited[c]) >= ((c >= CH_CORE_DONE) ? CORE_WAIT : WAIT));
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      waited <= '0;
    end else begin
      for (int unsigned c = 0; c < CHANNELS; c++) begin
        if (owed[c] && !answer[c]) waited[c] <= waited[c] + 1'b1;
        else waited[c] <= '0;
      end
    end
  end

  // Firmware on AXI4-Lite, one write at a time
  fw_state_e        fw_state;
  logic      [11:0] fw_addr;
  logic      [ 7:0] fw_wdata;
  logic             fw_aw_done;
  logic             fw_w_done;
  logic      [15:0] cq_consumed;
  logic      [15:0] cq_step;
  logic      [15:0] cq_head_new;

  // Free only records that the block has written
  assign cq_consumed = ring_distance(cq_head, model_cq_tail, cq_size);
  assign cq_step = (16'(fw_data) < cq_consumed) ? 16'(fw_data) : cq_consumed;
  assign cq_head_new = (cq_head + cq_step >= cq_size) ? cq_head + cq_step - cq_size : cq_head + cq_step;

  always_comb begin
    lite_req = '0;
    lite_req.aw.addr = fw_addr;
    lite_req.aw_valid = (fw_state == FW_WRITE) && !fw_aw_done;
    lite_req.w.data = 32'(fw_wdata);
    lite_req.w.strb = 4'hF;
    lite_req.w_valid = (fw_state == FW_WRITE) && !fw_w_done;
    lite_req.b_ready = 1'b1;
    lite_req.r_ready = 1'b1;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fw_state <= FW_IDLE;
      fw_addr <= '0;
      fw_wdata <= '0;
      fw_aw_done <= 1'b0;
      fw_w_done <= 1'b0;
    end else begin
      unique case (fw_state)
        FW_IDLE: begin
          if (fw_go) begin
            fw_aw_done <= 1'b0;
            fw_w_done  <= 1'b0;
            fw_state   <= FW_WRITE;
            unique case (fw_reg)
              3'd0: begin
                fw_addr  <= REG_CTRL;
                fw_wdata <= 8'(fw_data[0]);
              end
              3'd1: begin
                fw_addr  <= REG_ERR_STATUS;
                fw_wdata <= 8'(fw_data);
              end
              3'd2: begin
                fw_addr  <= REG_SQ_BASE;
                fw_wdata <= 8'(fw_data) << 5;
              end
              3'd3: begin
                fw_addr  <= REG_SQ_SIZE;
                fw_wdata <= 8'(fw_data);
              end
              3'd4: begin
                fw_addr  <= REG_SQ_TAIL;
                fw_wdata <= 8'(fw_data);
              end
              3'd5: begin
                fw_addr  <= REG_CQ_BASE;
                fw_wdata <= 8'(fw_data) << 4;
              end
              3'd6: begin
                fw_addr  <= REG_CQ_SIZE;
                fw_wdata <= 8'(fw_data);
              end
              default: begin
                fw_addr  <= REG_CQ_HEAD;
                fw_wdata <= 8'(cq_head_new[RING_W-1:0]);
              end
            endcase
          end
        end

        FW_WRITE: begin
          if (lite_req.aw_valid && lite_rsp.aw_ready) fw_aw_done <= 1'b1;
          if (lite_req.w_valid && lite_rsp.w_ready) fw_w_done <= 1'b1;
          if ((fw_aw_done || lite_rsp.aw_ready) && (fw_w_done || lite_rsp.w_ready))
            fw_state <= FW_RESPONSE;
        end

        FW_RESPONSE: begin
          if (lite_rsp.b_valid) fw_state <= FW_IDLE;
        end

        default: fw_state <= FW_IDLE;
      endcase
    end
  end

  // Code slots: a commit holds fetching only while no descriptor is in flight
  assign commit_hold = hold_in && fetch_idle;

  // Tracking of the two marked jobs
  track_e    [CODE_SECOND:CODE_FIRST] track;
  logic      [CODE_SECOND:CODE_FIRST] is_decode;
  logic      [CODE_SECOND:CODE_FIRST] staged;
  logic      [CODE_SECOND:CODE_FIRST] in_stage;
  logic      [CODE_SECOND:CODE_FIRST] stage_failed;
  logic      [CODE_SECOND:CODE_FIRST] executed;
  logic      [CODE_SECOND:CODE_FIRST] in_exec;
  logic      [CODE_SECOND:CODE_FIRST] max_iter;
  logic      [CODE_SECOND:CODE_FIRST] retired;
  logic      [CODE_SECOND:CODE_FIRST] in_ret;
  logic      [CODE_SECOND:CODE_FIRST] ret_failed;

  // Descriptor reads: two beats, then a done report after the last
  rd_state_e                          rd_state;
  logic                               beat_count;
  logic      [                   1:0] fetch_code;
  logic                               fetch_decode;
  logic                               fetch_ok;
  logic      [                   1:0] pick_code;

  assign fetch_req_ready  = (rd_state == RD_IDLE) && answer[CH_FETCH_REQ];

  assign fetch_data_valid = (rd_state == RD_BEATS) && answer[CH_BEAT];
  assign fetch_data_last  = beat_count;

  // Build the descriptor from a few free choices and the tracking code
  nbl_pkg::desc_t desc_read;

  always_comb begin
    desc_read = '0;
    desc_read.op = 8'(op_in);
    desc_read.slot = slot_in;
    desc_read.combine = variant_in[0];
    desc_read.max_iter = 8'(variant_in[1]);
    desc_read.harq_addr = 32'(variant_in[2]) << 4;
    desc_read.punct_cols = 8'(variant_in[3]);
    desc_read.short_syms = variant_in[4] ? 16'(INFO_SYMS) : '0;
    desc_read.tag = 16'(fetch_code);
    fetch_data = beat_count ? desc_read[2*BEAT_W-1:BEAT_W] : desc_read[BEAT_W-1:0];
  end

  // Offer the same code geometry in every slot
  always_comb begin
    for (int unsigned slot = 0; slot < SLOTS; slot++) begin
      slot_geom[slot] = '{
          valid: slot_valid_in[slot],
          p: 3'd6,
          z: CODE_Z,
          rows: CODE_ROWS,
          cols: CODE_COLS,
          entries: 7'(CODE_COLS)
      };
    end
  end

  assign fetch_done_valid = (rd_state == RD_DONE) && answer[CH_FETCH_DONE];
  assign fetch_done_err   = fetch_err_in;

  // Mark the first job, then the second once the first is in the table
  always_comb begin
    pick_code = CODE_NONE;
    if (mark_in && track[CODE_FIRST] == TRACK_FREE) pick_code = CODE_FIRST;
    else if (mark_in && (track[CODE_FIRST] == TRACK_QUEUED || track[CODE_FIRST] == TRACK_DONE) &&
             track[CODE_SECOND] == TRACK_FREE)
      pick_code = CODE_SECOND;
  end

  // Completion writes: address, one beat, then a response
  wr_state_e       wr_state;
  cpl_t            written;
  cpl_t            record;
  logic      [1:0] record_code;
  logic            cpl_ok;

  assign cpl_req_ready = (wr_state == WR_IDLE) && answer[CH_CPL_REQ];

  assign cpl_data_ready = (wr_state == WR_DATA) && answer[CH_CPL_DATA];

  assign cpl_done_valid = (wr_state == WR_DONE) && answer[CH_CPL_DONE];
  assign cpl_done_err = cpl_err_in;

  assign written = cpl_t'(cpl_data);
  assign record_code = code_of(record.tag);
  assign cpl_ok = cpl_done_valid && !cpl_done_err;

  // Stage unit, one job at a time
  logic       stage_busy;
  logic       stage_decode;
  logic [1:0] stage_code;
  logic       stage_take;
  logic [1:0] stage_take_code;
  logic       stage_done;

  assign dec_stage_ready = !stage_busy && answer[CH_STAGE_TAKE];
  assign enc_stage_ready = !stage_busy && answer[CH_STAGE_TAKE];
  assign stage_take = (dec_stage_valid && dec_stage_ready) || (enc_stage_valid && enc_stage_ready);
  assign stage_take_code = code_of(dec_stage_valid ? dec_stage_job.tag : enc_stage_job.tag);

  assign stage_done = stage_busy && answer[CH_STAGE_DONE];
  assign dec_stage_done_valid = stage_done && stage_decode;
  assign enc_stage_done_valid = stage_done && !stage_decode;
  assign stage_done_err = stage_err_in;

  // Decode cores, one job each. A core finishes only after nbl_out has read the rows of its
  // previous decode and has dropped the hold for a cycle.
  logic [ PIPES-1:0]      core_running;
  logic [ PIPES-1:0][1:0] core_code;
  logic [ PIPES-1:0]      rows_unread;
  logic [ PIPES-1:0]      hold_last;
  logic                   exec_take;
  logic [       1:0]      exec_take_code;
  logic                   exec_held;
  logic [CORE_W-1:0]      exec_held_core;

  assign exec_ready = answer[CH_EXEC_TAKE];
  assign exec_take = exec_valid && exec_ready;
  assign exec_take_code = code_of(exec_job.tag);

  for (genvar k = 0; k < PIPES; k++) begin : g_core
    assign done_valid[k] = core_running[k] && !rows_unread[k] && !hold_last[k] &&
        answer[CH_CORE_DONE+k];
    assign done_status[k] = exec_max_iter_in[k] ? STATUS_MAX_ITER : STATUS_OK;
  end

  // Output unit as nbl_out. It holds the rows of a finished core from the done report until it
  // has read them, some cycles after it takes that core, and may then write for a long time
  // before it reports the retire.
  logic              ret_busy;
  logic [CORE_W-1:0] ret_from;
  logic              ret_rows_read;
  logic [       1:0] ret_code;
  logic              ret_take;
  logic [       1:0] ret_take_code;
  logic              rows_read;

  assign out_hold = rows_unread | done_valid;

  assign ret_ready = !ret_busy && answer[CH_RET_TAKE];
  assign ret_take = ret_valid && ret_ready;
  assign ret_take_code = code_of(ret_job.tag);

  assign rows_read = ret_busy && !ret_rows_read && answer[CH_RET_ROWS];
  assign ret_done_valid = ret_busy && ret_rows_read && answer[CH_RET_DONE];
  assign ret_done_err = ret_err_in;

  // Classify the cores for the dispatch checks
  logic [ PIPES-1:0] core_empty;
  logic [ PIPES-1:0] core_reading;
  logic              empty_any;
  logic [CORE_W-1:0] empty_first;

  always_comb begin
    empty_any   = 1'b0;
    empty_first = '0;
    for (int k = PIPES - 1; k >= 0; k--) begin
      core_empty[k] = !core_running[k] && !rows_unread[k];
      core_reading[k] = !core_running[k] && rows_unread[k] && ret_busy && !ret_rows_read &&
          ret_from == CORE_W'(k);
      if (core_empty[k]) begin
        empty_any   = 1'b1;
        empty_first = CORE_W'(k);
      end
    end
  end

  // Cores in the order they finished and wait for nbl_out, the lower core first in one cycle
  logic [PIPES-1:0][CORE_W-1:0] finished_core;
  logic [ CORE_W:0]             finished_count;
  logic [PIPES-1:0][CORE_W-1:0] finished_core_next;
  logic [ CORE_W:0]             finished_count_next;

  always_comb begin
    finished_core_next  = finished_core;
    finished_count_next = finished_count;
    if (ret_take) begin
      for (int unsigned i = 0; i + 1 < PIPES; i++) finished_core_next[i] = finished_core[i+1];
      finished_count_next = finished_count_next - 1'b1;
    end
    for (int unsigned k = 0; k < PIPES; k++) begin
      if (done_valid[k] && 32'(finished_count_next) < PIPES) begin
        finished_core_next[finished_count_next[CORE_W-1:0]] = CORE_W'(k);
        finished_count_next = finished_count_next + 1'b1;
      end
    end
  end

  // Collect what each channel owes and offers
  always_comb begin
    owed[CH_FETCH_REQ] = fetch_req_valid && (rd_state == RD_IDLE);
    offered[CH_FETCH_REQ] = fetch_ready_in;
    owed[CH_BEAT] = (rd_state == RD_BEATS);
    offered[CH_BEAT] = beat_offer;
    owed[CH_FETCH_DONE] = (rd_state == RD_DONE);
    offered[CH_FETCH_DONE] = fetch_done_offer;
    owed[CH_CPL_REQ] = cpl_req_valid && (wr_state == WR_IDLE);
    offered[CH_CPL_REQ] = cpl_ready_in;
    owed[CH_CPL_DATA] = cpl_data_valid && (wr_state == WR_DATA);
    offered[CH_CPL_DATA] = cpl_take_in;
    owed[CH_CPL_DONE] = (wr_state == WR_DONE);
    offered[CH_CPL_DONE] = cpl_done_offer;
    owed[CH_STAGE_TAKE] = (dec_stage_valid || enc_stage_valid) && !stage_busy;
    offered[CH_STAGE_TAKE] = stage_ready_in;
    owed[CH_STAGE_DONE] = stage_busy;
    offered[CH_STAGE_DONE] = stage_done_offer;
    owed[CH_EXEC_TAKE] = exec_valid;
    offered[CH_EXEC_TAKE] = exec_ready_in;
    owed[CH_RET_TAKE] = ret_valid && !ret_busy;
    offered[CH_RET_TAKE] = ret_ready_in;
    owed[CH_RET_ROWS] = ret_busy && !ret_rows_read;
    offered[CH_RET_ROWS] = rows_read_offer;
    owed[CH_RET_DONE] = ret_busy && ret_rows_read;
    offered[CH_RET_DONE] = ret_done_offer;
    for (int unsigned k = 0; k < PIPES; k++) begin
      owed[CH_CORE_DONE+k] = core_running[k] && !rows_unread[k] && !hold_last[k];
      offered[CH_CORE_DONE+k] = exec_done_offer[k];
    end
  end

  // Measure both rings against the reference
  assign sq_waiting = ring_distance(model_sq_head, sq_tail, sq_size);
  assign cq_blocked = (cq_size < 16'd2) || (ring_next(model_cq_tail, cq_size) == cq_head);

  // Run the bus and unit models and the reference state
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_state <= RD_IDLE;
      beat_count <= 1'b0;
      fetch_code <= CODE_NONE;
      fetch_decode <= 1'b0;
      fetch_ok <= 1'b0;
      wr_state <= WR_IDLE;
      record <= '0;
      stage_busy <= 1'b0;
      stage_decode <= 1'b0;
      stage_code <= CODE_NONE;
      core_running <= '0;
      core_code <= '0;
      rows_unread <= '0;
      hold_last <= '0;
      exec_held <= 1'b0;
      exec_held_core <= '0;
      finished_core <= '0;
      finished_count <= '0;
      ret_busy <= 1'b0;
      ret_from <= '0;
      ret_rows_read <= 1'b0;
      ret_code <= CODE_NONE;
      model_sq_head <= '0;
      model_cq_tail <= '0;
      model_cq_phase <= 1'b1;
      outstanding <= '0;
      track <= '{default: TRACK_FREE};
      is_decode <= '0;
      staged <= '0;
      in_stage <= '0;
      stage_failed <= '0;
      executed <= '0;
      in_exec <= '0;
      max_iter <= '0;
      retired <= '0;
      in_ret <= '0;
      ret_failed <= '0;
    end else begin
      // Read a descriptor
      unique case (rd_state)
        RD_IDLE: begin
          if (fetch_req_valid && fetch_req_ready) begin
            rd_state   <= RD_BEATS;
            beat_count <= 1'b0;
            fetch_ok   <= 1'b0;
            fetch_code <= pick_code;
            if (pick_code != CODE_NONE) track[pick_code] <= TRACK_FETCH;
          end
        end
        RD_BEATS: begin
          if (fetch_data_valid && fetch_data_ready) begin
            if (!beat_count) fetch_decode <= (fetch_data[7:0] == 8'(OP_DECODE));
            beat_count <= 1'b1;
            if (fetch_data_last) rd_state <= RD_DONE;
          end
        end
        RD_DONE: begin
          if (fetch_done_valid) begin
            rd_state <= RD_IDLE;
            fetch_ok <= !fetch_done_err;
            if (fetch_done_err && fetch_code != CODE_NONE) track[fetch_code] <= TRACK_FREE;
          end
        end
        default: rd_state <= RD_IDLE;
      endcase

      // Accept a descriptor into the reference
      if (sq_reset) model_sq_head <= '0;
      if (insert_valid) begin
        model_sq_head <= ring_next(model_sq_head, sq_size);
        fetch_ok <= 1'b0;
        if (fetch_code != CODE_NONE) begin
          track[fetch_code] <= TRACK_QUEUED;
          is_decode[fetch_code] <= fetch_decode;
          staged[fetch_code] <= 1'b0;
          in_stage[fetch_code] <= 1'b0;
          stage_failed[fetch_code] <= 1'b0;
          executed[fetch_code] <= 1'b0;
          in_exec[fetch_code] <= 1'b0;
          max_iter[fetch_code] <= 1'b0;
          retired[fetch_code] <= 1'b0;
          in_ret[fetch_code] <= 1'b0;
          ret_failed[fetch_code] <= 1'b0;
        end
      end

      // Stage
      if (stage_take) begin
        stage_busy   <= 1'b1;
        stage_decode <= dec_stage_valid;
        stage_code   <= stage_take_code;
        if (stage_take_code == CODE_FIRST || stage_take_code == CODE_SECOND) begin
          staged[stage_take_code]   <= 1'b1;
          in_stage[stage_take_code] <= 1'b1;
        end
      end
      if (stage_done) begin
        stage_busy <= 1'b0;
        if (stage_code == CODE_FIRST || stage_code == CODE_SECOND) begin
          in_stage[stage_code] <= 1'b0;
          if (stage_done_err) stage_failed[stage_code] <= 1'b1;
        end
      end

      // Execute on the core that the block chose
      exec_held <= exec_valid && !exec_ready;
      exec_held_core <= exec_core;
      if (exec_take) begin
        core_running[exec_core] <= 1'b1;
        core_code[exec_core] <= exec_take_code;
        if (exec_take_code == CODE_FIRST || exec_take_code == CODE_SECOND) begin
          executed[exec_take_code] <= 1'b1;
          in_exec[exec_take_code]  <= 1'b1;
        end
      end

      // Finish and queue for nbl_out
      hold_last <= out_hold;
      finished_core <= finished_core_next;
      finished_count <= finished_count_next;
      for (int unsigned k = 0; k < PIPES; k++) begin
        if (done_valid[k]) begin
          core_running[k] <= 1'b0;
          rows_unread[k]  <= 1'b1;
          if (core_code[k] == CODE_FIRST || core_code[k] == CODE_SECOND) begin
            in_exec[core_code[k]]  <= 1'b0;
            max_iter[core_code[k]] <= (done_status[k] == STATUS_MAX_ITER);
          end
        end
      end

      // Output: take a finished core, read its rows, then report
      if (ret_take) begin
        ret_busy <= 1'b1;
        ret_from <= ret_core;
        ret_rows_read <= 1'b0;
        ret_code <= ret_take_code;
        if (ret_take_code == CODE_FIRST || ret_take_code == CODE_SECOND) begin
          retired[ret_take_code] <= 1'b1;
          in_ret[ret_take_code]  <= 1'b1;
        end
      end
      if (rows_read) begin
        ret_rows_read <= 1'b1;
        rows_unread[ret_from] <= 1'b0;
      end
      if (ret_done_valid) begin
        ret_busy <= 1'b0;
        if (ret_code == CODE_FIRST || ret_code == CODE_SECOND) begin
          in_ret[ret_code] <= 1'b0;
          if (ret_done_err) ret_failed[ret_code] <= 1'b1;
        end
      end

      // Write a completion record
      unique case (wr_state)
        WR_IDLE: if (cpl_req_valid && cpl_req_ready) wr_state <= WR_DATA;
        WR_DATA: begin
          if (cpl_data_valid && cpl_data_ready) begin
            record   <= written;
            wr_state <= WR_DONE;
          end
        end
        WR_DONE: if (cpl_done_valid) wr_state <= WR_IDLE;
        default: wr_state <= WR_IDLE;
      endcase

      // Advance the completion ring on an OKAY response
      if (cq_reset) begin
        model_cq_tail  <= '0;
        model_cq_phase <= 1'b1;
      end
      if (cpl_ok) begin
        model_cq_tail <= ring_next(model_cq_tail, cq_size);
        if (ring_next(model_cq_tail, cq_size) == '0) model_cq_phase <= !model_cq_phase;
        if (record_code == CODE_FIRST || record_code == CODE_SECOND)
          track[record_code] <= TRACK_DONE;
      end

      // Count jobs between acceptance and completion
      outstanding <= outstanding + JOB_COUNT_W'(insert_valid) - JOB_COUNT_W'(cpl_ok);

      // Start over with two new marked jobs once both have completed
      if (recycle_in && track[CODE_FIRST] == TRACK_DONE && track[CODE_SECOND] == TRACK_DONE &&
          !insert_valid && !cpl_ok && !(fetch_req_valid && fetch_req_ready)) begin
        track <= '{default: TRACK_FREE};
        staged <= '0;
        executed <= '0;
        retired <= '0;
      end
    end
  end

  // Cycles that the oldest job waits for completion while nothing blocks it
  logic [RETIRE_W-1:0] retire_wait;
  logic                retire_blocked;

  assign retire_blocked = (outstanding == '0) || cpl_ok || err_cpl || cpl_err_event ||
      (cpl_done_valid && cpl_done_err) || cq_blocked;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) retire_wait <= '0;
    else if (retire_blocked) retire_wait <= '0;
    else if (32'(retire_wait) < RETIRE_BOUND) retire_wait <= retire_wait + 1'b1;
  end

  // Cycles that a waiting descriptor waits for acceptance while nothing blocks it
  logic [FETCH_W-1:0] fetch_wait;
  logic               fetch_blocked;

  assign fetch_blocked = (sq_waiting == '0) || !ctrl_enable || err_fetch || err_cpl || commit_hold ||
      (32'(outstanding) >= JOBS) || insert_valid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) fetch_wait <= '0;
    else if (fetch_blocked) fetch_wait <= '0;
    else if (32'(fetch_wait) < FETCH_BOUND) fetch_wait <= fetch_wait + 1'b1;
  end

  // Expected status of a marked job at completion
  status_e expected_status;
  logic    record_marked;

  assign record_marked = (record_code == CODE_FIRST || record_code == CODE_SECOND);

  always_comb begin
    expected_status = STATUS_BAD_CODE;
    if (record_marked) begin
      if (stage_failed[record_code] || ret_failed[record_code]) expected_status = STATUS_AXI_ERR;
      else if (executed[record_code] && max_iter[record_code]) expected_status = STATUS_MAX_ITER;
      else if (staged[record_code]) expected_status = STATUS_OK;
    end
  end

  // Invariants that make the properties inductive
  localparam int unsigned INDEX_W = (JOBS > 1) ? $clog2(JOBS) : 1;
  localparam int unsigned PTR_W = INDEX_W + 1;

  // State encodings of the fetch and completion sequencers, in their declaration order. The proof
  // front end cannot name another module's enumeration constants.
  localparam logic [2:0] FETCH_IDLE = 3'd0;
  localparam logic [2:0] FETCH_REQUEST = 3'd1;
  localparam logic [2:0] FETCH_DATA = 3'd2;
  localparam logic [2:0] FETCH_SIZE = 3'd3;
  localparam logic [2:0] FETCH_CHECK = 3'd4;
  localparam logic [2:0] FETCH_INSERT = 3'd5;
  localparam logic [1:0] CPL_IDLE = 2'd0;
  localparam logic [1:0] CPL_REQUEST = 2'd1;
  localparam logic [1:0] CPL_DATA = 2'd2;
  localparam logic [1:0] CPL_WAIT = 2'd3;

  logic [PTR_W-1:0] stage_distance;
  logic [PTR_W-1:0] exec_distance;
  logic [PTR_W-1:0] table_distance;
  logic [JOBS-1:0][PTR_W-1:0] entry_position;
  logic [JOBS-1:0] entry_ok;
  logic fetch_holds;
  logic [CODE_SECOND:CODE_FIRST][JOB_COUNT_W-1:0] code_count;
  logic [CODE_SECOND:CODE_FIRST][INDEX_W-1:0] code_entry;
  logic [CODE_SECOND:CODE_FIRST] code_ok;

  assign stage_distance = PTR_W'(u_jobs.stage_ptr - u_jobs.head_ptr);
  assign exec_distance = PTR_W'(u_jobs.exec_ptr - u_jobs.head_ptr);
  assign table_distance = PTR_W'(u_jobs.tail_ptr - u_jobs.head_ptr);
  assign fetch_holds = (u_fetch.state == FETCH_DATA && !(u_fetch.done_seen && u_fetch.done_error)) ||
      u_fetch.state == FETCH_SIZE || u_fetch.state == FETCH_CHECK ||
      u_fetch.state == FETCH_INSERT;

  // Place the decodes that hold a core, wait in the finish queue or are being output
  localparam int unsigned HOLDER_W = $clog2(2 * PIPES + 2);

  logic [PIPES-1:0] core_queued;
  logic [JOBS-1:0] entry_on_core;
  logic [JOBS-1:0] entry_queued;
  logic [JOBS-1:0] entry_in_ret;
  logic [JOBS-1:0][HOLDER_W-1:0] entry_holders;

  always_comb begin
    core_queued   = '0;
    entry_on_core = '0;
    entry_queued  = '0;
    entry_in_ret  = '0;
    entry_holders = '0;
    for (int unsigned i = 0; i < PIPES; i++) begin
      if (i < 32'(u_jobs.finish_count) && 32'(u_jobs.finish_core[i]) < PIPES)
        core_queued[u_jobs.finish_core[i]] = 1'b1;
    end
    for (int unsigned j = 0; j < JOBS; j++) begin
      for (int unsigned k = 0; k < PIPES; k++) begin
        if (u_jobs.core_busy[k] && u_jobs.core_owner[k] == INDEX_W'(j)) begin
          entry_on_core[j] = 1'b1;
          entry_holders[j] = entry_holders[j] + 1'b1;
        end
        if (core_queued[k] && u_jobs.core_owner[k] == INDEX_W'(j)) begin
          entry_queued[j]  = 1'b1;
          entry_holders[j] = entry_holders[j] + 1'b1;
        end
      end
      if (u_jobs.ret_busy && u_jobs.ret_owner == INDEX_W'(j)) begin
        entry_in_ret[j]  = 1'b1;
        entry_holders[j] = entry_holders[j] + 1'b1;
      end
    end
  end

  // Check each table entry against the pointers that have passed it and the unit that holds it
  always_comb begin
    for (int unsigned j = 0; j < JOBS; j++) begin
      entry_position[j] = PTR_W'(INDEX_W'(INDEX_W'(j) - u_jobs.head_ptr[INDEX_W-1:0]));
      entry_ok[j] = (u_jobs.entry_valid[j] == (entry_position[j] < table_distance));
      if (entry_holders[j] > HOLDER_W'(u_jobs.entry_valid[j])) entry_ok[j] = 1'b0;
      if (u_jobs.entry_valid[j]) begin
        if (u_jobs.entry_staged[j] != (entry_position[j] < stage_distance &&
                                       !(u_jobs.stage_busy && u_jobs.stage_owner == INDEX_W'(j))))
          entry_ok[j] = 1'b0;
        if (u_jobs.entry_output[j] != (entry_position[j] < exec_distance && entry_holders[j] == '0))
          entry_ok[j] = 1'b0;
        if (entry_holders[j] != '0 && !(entry_position[j] < exec_distance &&
                                        u_jobs.entry_job[j].op == OP_DECODE && !u_jobs.entry_job[j].bad))
          entry_ok[j] = 1'b0;
        if (entry_on_core[j] && u_jobs.entry_status[j] != STATUS_OK) entry_ok[j] = 1'b0;
        if ((entry_queued[j] || entry_in_ret[j]) && u_jobs.entry_status[j] != STATUS_OK &&
            u_jobs.entry_status[j] != STATUS_MAX_ITER)
          entry_ok[j] = 1'b0;
        if (u_jobs.entry_job[j].bad != (u_jobs.entry_status[j] == STATUS_BAD_CODE))
          entry_ok[j] = 1'b0;
        if (u_jobs.entry_status[j] == STATUS_AXI_ERR &&
            (entry_position[j] >= stage_distance || entry_holders[j] != '0))
          entry_ok[j] = 1'b0;
        if (u_jobs.entry_status[j] == STATUS_MAX_ITER && !(entry_position[j] < exec_distance &&
                                                            !entry_on_core[j] &&
                                                            u_jobs.entry_job[j].op == OP_DECODE))
          entry_ok[j] = 1'b0;
        if (u_jobs.entry_job[j].op != OP_DECODE && u_jobs.entry_job[j].op != OP_ENCODE && !u_jobs.entry_job[j].bad)
          entry_ok[j] = 1'b0;
        if (code_of(u_jobs.entry_job[j].tag) == CODE_STRAY) entry_ok[j] = 1'b0;
      end
    end
  end

  // Check each core, the finish queue and the output unit against the models
  logic [PIPES-1:0] core_ok;
  logic             queue_ok;
  logic             output_ok;

  always_comb begin
    for (int unsigned k = 0; k < PIPES; k++) begin
      core_ok[k] = (core_running[k] == u_jobs.core_busy[k]) &&
          (rows_unread[k] == (core_queued[k] || (ret_busy && !ret_rows_read && ret_from == CORE_W'(k)))) &&
          (!rows_unread[k] || hold_last[k]);
      if ((u_jobs.core_busy[k] || core_queued[k]) &&
          !(u_jobs.entry_valid[u_jobs.core_owner[k]] &&
            core_code[k] == code_of(
              u_jobs.entry_job[u_jobs.core_owner[k]].tag
          )))
        core_ok[k] = 1'b0;
      if (core_queued[k] && (u_jobs.core_busy[k] || (ret_busy && !ret_rows_read && ret_from == CORE_W'(k))))
        core_ok[k] = 1'b0;
    end
    queue_ok = (32'(finished_count) <= PIPES) && (u_jobs.finish_count == finished_count);
    for (int unsigned i = 0; i < PIPES; i++) begin
      if (i < 32'(finished_count) && (32'(finished_core[i]) >= PIPES ||
                                      u_jobs.finish_core[i] != finished_core[i]))
        queue_ok = 1'b0;
    end
    if (PIPES > 1 && 32'(finished_count) == 2 && finished_core[0] == finished_core[PIPES-1])
      queue_ok = 1'b0;
    output_ok = (ret_busy == u_jobs.ret_busy);
    if (ret_busy && !(32'(ret_from) < PIPES && u_jobs.entry_valid[u_jobs.ret_owner] &&
                      ret_code == code_of(
            u_jobs.entry_job[u_jobs.ret_owner].tag
        )))
      output_ok = 1'b0;
    if (u_jobs.offer_held != exec_held || u_jobs.offer_core != exec_held_core) output_ok = 1'b0;
    if (exec_held && !u_jobs.exec_runs) output_ok = 1'b0;
  end

  // Find the entries of the marked jobs
  always_comb begin
    code_count = '0;
    code_entry = '0;
    for (int unsigned c = CODE_FIRST; c <= CODE_SECOND; c++) begin
      for (int unsigned j = 0; j < JOBS; j++) begin
        if (u_jobs.entry_valid[j] && code_of(u_jobs.entry_job[j].tag) == 2'(c)) begin
          code_count[c] = code_count[c] + 1'b1;
          code_entry[c] = INDEX_W'(j);
        end
      end
    end
  end

  // Marked jobs that have finished and wait for nbl_out
  logic [CODE_SECOND:CODE_FIRST] finished;
  logic [CODE_SECOND:CODE_FIRST] waiting_output;

  always_comb begin
    for (int unsigned c = CODE_FIRST; c <= CODE_SECOND; c++) begin
      finished[c] = executed[c] && !in_exec[c];
      waiting_output[c] = (track[c] == TRACK_QUEUED) && finished[c] && !retired[c];
    end
  end

  // Check what the reference knows of each marked job against its entry
  always_comb begin
    for (int unsigned c = CODE_FIRST; c <= CODE_SECOND; c++) begin
      code_ok[c] = (code_count[c] == JOB_COUNT_W'(track[c] == TRACK_QUEUED)) &&
          ((track[c] == TRACK_FETCH) == (fetch_holds && fetch_code == 2'(c)));
      if (track[c] == TRACK_QUEUED) begin
        if (is_decode[c] != (u_jobs.entry_job[code_entry[c]].op == OP_DECODE)) code_ok[c] = 1'b0;
        if (staged[c] != (entry_position[code_entry[c]] < stage_distance && !u_jobs.entry_job[code_entry[c]].bad))
          code_ok[c] = 1'b0;
        if (in_stage[c] != (u_jobs.stage_busy && u_jobs.stage_owner == code_entry[c]))
          code_ok[c] = 1'b0;
        if (executed[c] != (entry_position[code_entry[c]] < exec_distance && is_decode[c] &&
                            !u_jobs.entry_job[code_entry[c]].bad && !stage_failed[c]))
          code_ok[c] = 1'b0;
        if (in_exec[c] != entry_on_core[code_entry[c]]) code_ok[c] = 1'b0;
        if (retired[c] != (finished[c] && !entry_queued[code_entry[c]])) code_ok[c] = 1'b0;
        if (in_ret[c] != entry_in_ret[code_entry[c]]) code_ok[c] = 1'b0;
        if ((u_jobs.entry_status[code_entry[c]] == STATUS_AXI_ERR) != (stage_failed[c] || ret_failed[c]))
          code_ok[c] = 1'b0;
        if (finished[c] && !ret_failed[c] &&
            u_jobs.entry_status[code_entry[c]] != (max_iter[c] ? STATUS_MAX_ITER : STATUS_OK))
          code_ok[c] = 1'b0;
        if (!finished[c] && max_iter[c]) code_ok[c] = 1'b0;
        if (stage_failed[c] && (in_stage[c] || !staged[c])) code_ok[c] = 1'b0;
        if (ret_failed[c] && (in_ret[c] || !retired[c])) code_ok[c] = 1'b0;
      end else if (in_stage[c] || in_exec[c] || in_ret[c]) begin
        code_ok[c] = 1'b0;
      end
      if ((track[c] == TRACK_FREE || track[c] == TRACK_FETCH) && (staged[c] || executed[c] || retired[c]))
        code_ok[c] = 1'b0;
    end
  end

`ifdef FORMAL
  // Start in reset
  logic initial_cycle = 1'b1;
  always_ff @(posedge clk) initial_cycle <= 1'b0;
  always_comb if (initial_cycle) assume (!rst_n);
`endif

  // A run that proves progress takes the safety properties, proved by another run, as given. Every
  // behaviour with fair channels is also a behaviour with free channels, so this is sound.
`ifdef NBL_FV_ASSUME_SAFETY
  `define NBL_FV_CHECK(name, expr) name: assume property (@(posedge clk) disable iff (!rst_n) expr);
`else
  `define NBL_FV_CHECK(name, expr) name: assert property (@(posedge clk) disable iff (!rst_n) expr);
`endif

  // Firmware writes and the register file agree
  `NBL_FV_CHECK(inv_fw_idle, fw_state != FW_IDLE || (!u_regs.write_held && !lite_rsp.b_valid))
  `NBL_FV_CHECK(
      inv_fw_write,
      fw_state != FW_WRITE || (!u_regs.write_held && !lite_rsp.b_valid && !fw_aw_done && !fw_w_done))
  `NBL_FV_CHECK(inv_fw_response, fw_state != FW_RESPONSE || (u_regs.write_held != lite_rsp.b_valid))
  `NBL_FV_CHECK(inv_fw_no_read,
                !u_regs.ar_held && !lite_rsp.r_valid && (u_regs.lite_active || fw_state == FW_IDLE))
  `NBL_FV_CHECK(
      inv_fw_held,
      !u_regs.write_held || (u_regs.aw_word == fw_addr[11:2] && u_regs.w_data == 32'(fw_wdata) && u_regs.w_strb == 4'hF))
  `NBL_FV_CHECK(
      inv_register_range,
      32'(sq_size) < 2 ** RING_W && 32'(cq_size) < 2 ** RING_W && 32'(sq_base) < 2 ** (RING_W + 5) && 32'(cq_base) < 2 ** (RING_W + 4))
  `NBL_FV_CHECK(
      inv_fw_value,
      fw_state == FW_IDLE || 32'(fw_wdata) < 2 ** (fw_addr == REG_SQ_BASE ? RING_W + 5 : fw_addr == REG_CQ_BASE ? RING_W + 4 : RING_W))
  `NBL_FV_CHECK(
      inv_sq_indices,
      sq_size < 16'd2 ? (sq_tail == '0 && sq_head == '0) : (sq_tail < sq_size && sq_head < sq_size))
  `NBL_FV_CHECK(
      inv_cq_indices,
      cq_size < 16'd2 ? (cq_head == '0 && cq_tail == '0) : (cq_head < cq_size && cq_tail < cq_size))
  `NBL_FV_CHECK(
      inv_cq_head_write,
      fw_state == FW_IDLE || fw_addr != REG_CQ_HEAD || cq_size < 16'd2 || (16'(fw_wdata) < cq_size && ring_distance(
      cq_head, 16'(fw_wdata), cq_size) <= ring_distance(cq_head, cq_tail, cq_size)))

  // Descriptor reads and the fetch sequencer agree
  `NBL_FV_CHECK(
      inv_read_busy,
      rd_state == RD_IDLE || (u_fetch.state == FETCH_DATA && !u_fetch.done_seen && u_fetch.data_seen == (rd_state == RD_DONE) && u_fetch.beat_index == (rd_state == RD_DONE || beat_count)))
  `NBL_FV_CHECK(
      inv_read_done,
      rd_state != RD_IDLE || u_fetch.state != FETCH_DATA || (u_fetch.data_seen && u_fetch.done_seen && fetch_ok == !u_fetch.done_error))
  `NBL_FV_CHECK(
      inv_fetch_ok,
      fetch_ok == ((u_fetch.state == FETCH_DATA && u_fetch.done_seen && !u_fetch.done_error) || u_fetch.state == FETCH_SIZE || u_fetch.state == FETCH_CHECK || u_fetch.state == FETCH_INSERT))
  `NBL_FV_CHECK(
      inv_fetch_desc,
      !(fetch_holds && u_fetch.beat_index) || (u_fetch.desc.tag == 16'(fetch_code) && (u_fetch.desc.op == 8'(OP_DECODE)) == fetch_decode))
  `NBL_FV_CHECK(
      inv_fetch_beats,
      !(u_fetch.state == FETCH_SIZE || u_fetch.state == FETCH_CHECK || u_fetch.state == FETCH_INSERT) || u_fetch.beat_index)
  `NBL_FV_CHECK(
      inv_fetch_known,
      !(u_fetch.state == FETCH_CHECK || u_fetch.state == FETCH_INSERT) || u_fetch.op_known || u_fetch.bad_geometry)
  `NBL_FV_CHECK(
      inv_fetch_request,
      u_fetch.state != FETCH_REQUEST || (rd_state == RD_IDLE && !u_fetch.data_seen && !u_fetch.done_seen && !u_fetch.beat_index && !u_fetch.done_error))
  `NBL_FV_CHECK(
      inv_fetch_addr,
      u_fetch.state != FETCH_REQUEST || fetch_req_addr == sq_base + {11'b0, sq_head, 5'b0})
  `NBL_FV_CHECK(inv_fetch_room,
                u_fetch.state == FETCH_IDLE || (32'(job_count) < JOBS && sq_size >= 16'd2))
  `NBL_FV_CHECK(inv_fetch_code, fetch_code != CODE_STRAY)

  // Completion writes and the completion sequencer agree
  `NBL_FV_CHECK(
      inv_cpl_idle,
      (wr_state == WR_IDLE) == (u_jobs.cpl_state == CPL_IDLE || u_jobs.cpl_state == CPL_REQUEST))
  `NBL_FV_CHECK(inv_cpl_data, (wr_state == WR_DATA) == (u_jobs.cpl_state == CPL_DATA))
  `NBL_FV_CHECK(
      inv_cpl_ready,
      u_jobs.cpl_state == CPL_IDLE || (u_jobs.head_ptr != u_jobs.exec_ptr && u_jobs.entry_output[u_jobs.head_ptr[INDEX_W-1:0]] && !cq_blocked))
  `NBL_FV_CHECK(
      inv_cpl_record,
      u_jobs.cpl_state == CPL_IDLE || (cpl_req_addr == cq_base + {12'b0, cq_tail, 4'b0} && written.tag == u_jobs.entry_job[u_jobs.head_ptr[INDEX_W-1:0]].tag && written.status == 2'(u_jobs.entry_status[u_jobs.head_ptr[INDEX_W-1:0]]) && written.phase == cq_phase))
  `NBL_FV_CHECK(
      inv_cpl_captured,
      wr_state != WR_DONE || (record.tag == written.tag && record.status == written.status && record.phase == written.phase))

  // Job table pointers, units and entries agree
  `NBL_FV_CHECK(
      inv_pointer_order,
      exec_distance <= stage_distance && stage_distance <= table_distance && 32'(table_distance) <= JOBS)
  `NBL_FV_CHECK(inv_stage_busy, stage_busy == u_jobs.stage_busy)
  `NBL_FV_CHECK(
      inv_stage_owner,
      !stage_busy || (stage_distance != '0 && exec_distance < stage_distance && u_jobs.stage_owner == INDEX_W'(u_jobs.stage_ptr - 1'b1) && stage_code == code_of(
      u_jobs.entry_job[u_jobs.stage_owner].tag
      ) && stage_decode == (u_jobs.entry_job[u_jobs.stage_owner].op == OP_DECODE) && u_jobs.entry_status[u_jobs.stage_owner] == STATUS_OK))
  `NBL_FV_CHECK(inv_cores, &core_ok)
  `NBL_FV_CHECK(inv_finish_queue, queue_ok)
  `NBL_FV_CHECK(inv_output, output_ok)
  `NBL_FV_CHECK(inv_entries, &entry_ok)

  // Marked jobs and the reference agree
  `NBL_FV_CHECK(inv_marked, &code_ok)
  `NBL_FV_CHECK(
      inv_second_after_first,
      track[CODE_SECOND] == TRACK_FREE || track[CODE_FIRST] == TRACK_QUEUED || track[CODE_FIRST] == TRACK_DONE)
  `NBL_FV_CHECK(inv_second_done_after_first,
                track[CODE_SECOND] != TRACK_DONE || track[CODE_FIRST] == TRACK_DONE)
  `NBL_FV_CHECK(
      inv_marked_order,
      !(track[CODE_FIRST] == TRACK_QUEUED && track[CODE_SECOND] == TRACK_QUEUED) || entry_position[code_entry[CODE_FIRST]] < entry_position[code_entry[CODE_SECOND]])

  // Submission ring: fetch at the consumer index, advance it by one per accepted job
  `NBL_FV_CHECK(sq_consumer_index, sq_head == model_sq_head)
  `NBL_FV_CHECK(
      sq_fetch_address,
      !fetch_req_valid || (fetch_req_addr == sq_base + {11'b0, model_sq_head, 5'b0} && fetch_req_bytes == 16'd32))
  `NBL_FV_CHECK(sq_accept_after_fetch, !insert_valid || fetch_ok)
  `NBL_FV_CHECK(sq_accept_tag, !insert_valid || insert_job.tag == 16'(fetch_code))

  // Exactly once: accepted jobs and written records balance the job table
  `NBL_FV_CHECK(once_count, outstanding == job_count && 32'(outstanding) <= JOBS)
  `NBL_FV_CHECK(once_no_extra, !cpl_ok || outstanding != '0)
  `NBL_FV_CHECK(once_known_tag, !cpl_ok || record_code != CODE_STRAY)

  // In order: the first marked job completes once, and before the second
  `NBL_FV_CHECK(order_first_once,
                !(cpl_ok && record_code == CODE_FIRST) || track[CODE_FIRST] == TRACK_QUEUED)
  `NBL_FV_CHECK(
      order_second_after_first,
      !(cpl_ok && record_code == CODE_SECOND) || (track[CODE_SECOND] == TRACK_QUEUED && track[CODE_FIRST] == TRACK_DONE))

  // A record only after its work, with the status that the work earned
  `NBL_FV_CHECK(
      record_after_work,
      !(cpl_ok && record_marked) || !(in_stage[record_code] || in_exec[record_code] || in_ret[record_code]))
  `NBL_FV_CHECK(record_status, !(cpl_ok && record_marked) || record.status == 2'(expected_status))
  `NBL_FV_CHECK(
      record_decode_path,
      !(cpl_ok && record_marked && is_decode[record_code] && staged[record_code] && !stage_failed[record_code]) || (executed[record_code] && retired[record_code]))

  // Completion ring: write at the producer index with its phase, never over an unread record
  `NBL_FV_CHECK(cq_producer_index, cq_tail == model_cq_tail && cq_phase == model_cq_phase)
  `NBL_FV_CHECK(
      cq_write_address,
      !cpl_req_valid || (cpl_req_addr == cq_base + {12'b0, model_cq_tail, 4'b0} && cpl_req_bytes == 16'd16 && !cq_blocked))
  `NBL_FV_CHECK(cq_record_phase, !cpl_ok || record.phase == model_cq_phase)

  // Stage in order, once, and only accepted jobs
  `NBL_FV_CHECK(stage_one_command, !(dec_stage_valid && enc_stage_valid))
  `NBL_FV_CHECK(
      stage_once,
      !(stage_take && (stage_take_code == CODE_FIRST || stage_take_code == CODE_SECOND)) || (track[stage_take_code] == TRACK_QUEUED && !staged[stage_take_code]))
  `NBL_FV_CHECK(stage_order, !(stage_take && stage_take_code == CODE_FIRST) || !staged[CODE_SECOND])

  // Execute decodes in order, once, after a clean stage
  `NBL_FV_CHECK(exec_decodes_only, !exec_valid || (exec_job.op == OP_DECODE && !exec_job.bad))
  `NBL_FV_CHECK(
      exec_once,
      !(exec_take && (exec_take_code == CODE_FIRST || exec_take_code == CODE_SECOND)) || (track[exec_take_code] == TRACK_QUEUED && staged[exec_take_code] && !in_stage[exec_take_code] && !stage_failed[exec_take_code] && !executed[exec_take_code]))
  `NBL_FV_CHECK(exec_order, !(exec_take && exec_take_code == CODE_FIRST) || !executed[CODE_SECOND])

  // Give a decode only to a core whose rows are read or being read, an empty one first
  `NBL_FV_CHECK(
      exec_core_free,
      !exec_valid || (32'(exec_core) < PIPES && (core_empty[exec_core] || core_reading[exec_core])))
  `NBL_FV_CHECK(exec_core_empty_first,
                !(exec_valid && !exec_held && empty_any) || exec_core == empty_first)
  `NBL_FV_CHECK(exec_core_held, !exec_held || (exec_valid && exec_core == exec_held_core))

  // Output finished decodes once, in the order their cores finished, the lower core first
  `NBL_FV_CHECK(ret_decodes_only, !ret_valid || ret_job.op == OP_DECODE)
  `NBL_FV_CHECK(
      ret_finished_core,
      !ret_valid || (32'(ret_core) < PIPES && !core_running[ret_core] && rows_unread[ret_core]))
  `NBL_FV_CHECK(ret_job_of_core, !ret_take || ret_take_code == core_code[ret_core])
  `NBL_FV_CHECK(
      ret_once,
      !(ret_take && (ret_take_code == CODE_FIRST || ret_take_code == CODE_SECOND)) || waiting_output[ret_take_code])
  `NBL_FV_CHECK(ret_order, !ret_valid || (finished_count != '0 && ret_core == finished_core[0]))

  // Progress within a bound when every channel answers within WAIT cycles
  if (FAIR) begin : g_progress
    retire_progress :
    assert property (@(posedge clk) disable iff (!rst_n) 32'(retire_wait) < RETIRE_BOUND);
    fetch_progress :
    assert property (@(posedge clk) disable iff (!rst_n) 32'(fetch_wait) < FETCH_BOUND);
  end

  // With fair channels the fetch inserts at most one job in 9 cycles and the stage clears a job
  // within 6, so no job waits behind another for the stage. When the cores also answer within
  // WAIT cycles, a decode reaches a core only after every older decode has finished. These
  // invariants keep the progress induction at two cores to such states, and are proved with it.
  if (FAIR && PIPES > 1) begin : g_fair_order
    localparam int unsigned AGE_W = 4;

    logic [AGE_W-1:0] insert_age;

    // Count the cycles since the last insertion, up to the counter's limit
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) insert_age <= '1;
      else if (insert_valid) insert_age <= '0;
      else if (insert_age != '1) insert_age <= insert_age + 1'b1;
    end

    fair_insert_gap :
    assert property (@(posedge clk) disable iff (!rst_n) !insert_valid || insert_age >= AGE_W'(8));
    fair_stage_idle :
    assert property (@(posedge clk) disable iff (!rst_n)
        u_jobs.tail_ptr == u_jobs.stage_ptr ||
        (!u_jobs.stage_busy && table_distance == stage_distance + 1'b1 &&
         insert_age <= AGE_W'(2)));
    fair_stage_busy :
    assert property (@(posedge clk) disable iff (!rst_n)
        !u_jobs.stage_busy || insert_age <= AGE_W'(5));
    fair_head_wait :
    assert property (@(posedge clk) disable iff (!rst_n)
        u_jobs.stage_ptr != u_jobs.head_ptr || u_jobs.table_empty ||
        32'(retire_wait) <= 32'(insert_age));

    if (CORE_WAIT == WAIT) begin : g_cores_in_order
      logic finished_older;

      // Check that every decode that waits for nbl_out or is being output is older than a running
      // one
      always_comb begin
        finished_older = 1'b1;
        for (int unsigned k = 0; k < PIPES; k++) begin
          for (int unsigned j = 0; j < JOBS; j++) begin
            if (u_jobs.core_busy[k] && (entry_queued[j] || entry_in_ret[j]) &&
                entry_position[j] > entry_position[u_jobs.core_owner[k]])
              finished_older = 1'b0;
          end
        end
      end

      fair_one_running :
      assert property (@(posedge clk) disable iff (!rst_n)
          (core_running & (core_running - 1'b1)) == '0);
      fair_finished_older :
      assert property (@(posedge clk) disable iff (!rst_n) finished_older);
    end
  end

endmodule

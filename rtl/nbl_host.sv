// Host interface

module nbl_host #(
    parameter nbl_pkg::cfg_t CFG = nbl_pkg::CFG_DEFAULT,
    parameter type lite_req_t = nbl_pkg::lite_req_t,
    parameter type lite_rsp_t = nbl_pkg::lite_rsp_t,
    parameter int unsigned JOBS = (CFG.PIPES > 1) ? 8 : 4,
    localparam int unsigned PIPES = CFG.PIPES,
    localparam int unsigned CORE_W = (PIPES > 1) ? $clog2(PIPES) : 1,
    localparam int unsigned ADDR_W = CFG.AXI_ADDR_W,
    localparam int unsigned DATA_W = CFG.AXI_DATA_W,
    localparam int unsigned BYTES_W = nbl_pkg::BYTES_W,
    localparam int unsigned CHANGED_W = 16
) (
    input  logic                                                        clk,
    input  logic                                                        rst_n,
    input  lite_req_t                                                   lite_req,
    output lite_rsp_t                                                   lite_rsp,
    output logic                                                        irq,
    output logic                                                        fetch_req_valid,
    input  logic                                                        fetch_req_ready,
    output logic             [         ADDR_W-1:0]                      fetch_req_addr,
    output logic             [        BYTES_W-1:0]                      fetch_req_bytes,
    input  logic                                                        fetch_data_valid,
    output logic                                                        fetch_data_ready,
    input  logic             [         DATA_W-1:0]                      fetch_data,
    input  logic                                                        fetch_data_last,
    input  logic                                                        fetch_done_valid,
    input  logic                                                        fetch_done_err,
    output logic                                                        fetch_cancel,
    output logic                                                        cpl_req_valid,
    input  logic                                                        cpl_req_ready,
    output logic             [         ADDR_W-1:0]                      cpl_req_addr,
    output logic             [        BYTES_W-1:0]                      cpl_req_bytes,
    output logic                                                        cpl_data_valid,
    input  logic                                                        cpl_data_ready,
    output logic             [         DATA_W-1:0]                      cpl_data,
    input  logic                                                        cpl_done_valid,
    input  logic                                                        cpl_done_err,
    output logic                                                        cpl_cancel,
    output nbl_pkg::geom_t   [ nbl_pkg::SLOTS-1:0]                      slot_geom,
    input  logic             [          PIPES-1:0]                      code_req_valid,
    input  logic             [          PIPES-1:0][nbl_pkg::SLOT_W-1:0] code_req_slot,
    input  logic             [          PIPES-1:0][nbl_pkg::CIRC_W-1:0] code_req_index,
    output logic             [          PIPES-1:0]                      code_rsp_valid,
    output nbl_pkg::entry_t  [          PIPES-1:0]                      code_rsp_entry,
    input  logic                                                        enc_req_valid,
    input  logic             [nbl_pkg::SLOT_W-1:0]                      enc_req_slot,
    input  logic             [nbl_pkg::CIRC_W-1:0]                      enc_req_index,
    output logic                                                        enc_rsp_valid,
    output nbl_pkg::entry_t                                             enc_rsp_entry,
    output logic                                                        commit_valid,
    output logic             [nbl_pkg::SLOT_W-1:0]                      commit_slot,
    input  logic                                                        commit_busy,
    output logic                                                        dec_stage_valid,
    input  logic                                                        dec_stage_ready,
    output nbl_pkg::job_t                                               dec_stage_job,
    input  logic                                                        dec_stage_done_valid,
    input  logic                                                        dec_stage_done_err,
    output logic                                                        enc_stage_valid,
    input  logic                                                        enc_stage_ready,
    output nbl_pkg::job_t                                               enc_stage_job,
    input  logic                                                        enc_stage_done_valid,
    input  logic                                                        enc_stage_done_err,
    output logic                                                        exec_valid,
    input  logic                                                        exec_ready,
    output nbl_pkg::job_t                                               exec_job,
    output logic             [         CORE_W-1:0]                      exec_core,
    input  logic             [          PIPES-1:0]                      done_valid,
    output logic                                                        done_ready,
    input  nbl_pkg::status_e [          PIPES-1:0]                      done_status,
    input  logic             [          PIPES-1:0][nbl_pkg::ITER_W-1:0] done_iterations,
    output logic                                                        ret_valid,
    input  logic                                                        ret_ready,
    output nbl_pkg::job_t                                               ret_job,
    output logic             [         CORE_W-1:0]                      ret_core,
    input  logic             [          PIPES-1:0]                      out_hold,
    input  logic                                                        ret_done_valid,
    input  logic                                                        ret_done_err,
    input  logic             [      CHANGED_W-1:0]                      ret_done_changed
);

  import nbl_pkg::SLOTS;
  import nbl_pkg::REG_W;
  import nbl_pkg::RING_W;
  import nbl_pkg::job_t;

  localparam int unsigned JOB_COUNT_W = $clog2(JOBS + 1);

  // Registers
  logic                                             ctrl_enable;
  logic            [         ADDR_W-1:0]            sq_base;
  logic            [         RING_W-1:0]            sq_size;
  logic            [         RING_W-1:0]            sq_tail;
  logic                                             sq_reset;
  logic            [         RING_W-1:0]            sq_head;
  logic            [         ADDR_W-1:0]            cq_base;
  logic            [         RING_W-1:0]            cq_size;
  logic            [         RING_W-1:0]            cq_head;
  logic                                             cq_reset;
  logic            [         RING_W-1:0]            cq_tail;
  logic                                             cq_phase;
  logic                                             err_fetch;
  logic                                             err_cpl;

  // Fetch and job table
  logic                                             fetch_idle;
  logic                                             insert_valid;
  job_t                                             insert_job;
  logic                                             table_free;
  logic                                             table_empty;
  logic            [    JOB_COUNT_W-1:0]            job_count;
  logic            [          SLOTS-1:0]            slot_in_use;
  logic                                             block_idle;

  // Events
  logic                                             cpl_event;
  logic                                             fetch_err_event;
  logic            [         RING_W-1:0]            fetch_err_index;
  logic                                             cpl_err_event;
  logic            [         RING_W-1:0]            cpl_err_index;
  logic                                             load_event;

  // Code loading
  logic                                             commit_hold;
  logic                                             load_busy;
  logic            [          REG_W-1:0]            load_status_word;
  logic            [          REG_W-1:0]            code_geom_word;
  logic            [          REG_W-1:0]            code_entries_word;
  logic            [          REG_W-1:0]            code_index_word;
  logic            [          REG_W-1:0]            code_data_word;
  logic            [          SLOTS-1:0][REG_W-1:0] slot_geom_word;
  logic                                             code_geom_we;
  logic                                             code_entries_we;
  logic                                             code_index_we;
  logic                                             code_data_we;
  logic                                             code_commit_we;
  logic            [          REG_W-1:0]            code_wdata;

  // Slot storage writes
  logic                                             table_wr_valid;
  logic            [nbl_pkg::SLOT_W-1:0]            table_wr_slot;
  logic            [nbl_pkg::CIRC_W-1:0]            table_wr_index;
  nbl_pkg::entry_t                                  table_wr_entry;

  assign block_idle = fetch_idle && table_empty;

  nbl_host_regs #(
      .CFG       (CFG),
      .lite_req_t(lite_req_t),
      .lite_rsp_t(lite_rsp_t),
      .JOBS      (JOBS)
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
      .load_event       (load_event),
      .load_busy        (load_busy),
      .load_status_word (load_status_word),
      .code_geom_word   (code_geom_word),
      .code_entries_word(code_entries_word),
      .code_index_word  (code_index_word),
      .code_data_word   (code_data_word),
      .slot_geom_word   (slot_geom_word),
      .code_geom_we     (code_geom_we),
      .code_entries_we  (code_entries_we),
      .code_index_we    (code_index_we),
      .code_data_we     (code_data_we),
      .code_commit_we   (code_commit_we),
      .code_wdata       (code_wdata)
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
      .dec_stage_done_err  (dec_stage_done_err),
      .enc_stage_valid     (enc_stage_valid),
      .enc_stage_ready     (enc_stage_ready),
      .enc_stage_job       (enc_stage_job),
      .enc_stage_done_valid(enc_stage_done_valid),
      .enc_stage_done_err  (enc_stage_done_err),
      .exec_valid          (exec_valid),
      .exec_ready          (exec_ready),
      .exec_job            (exec_job),
      .exec_core           (exec_core),
      .done_valid          (done_valid),
      .done_ready          (done_ready),
      .done_status         (done_status),
      .done_iterations     (done_iterations),
      .ret_valid           (ret_valid),
      .ret_ready           (ret_ready),
      .ret_job             (ret_job),
      .ret_core            (ret_core),
      .out_hold            (out_hold),
      .ret_done_valid      (ret_done_valid),
      .ret_done_err        (ret_done_err),
      .ret_done_changed    (ret_done_changed),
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

  nbl_host_slots #(
      .CFG(CFG)
  ) u_slots (
      .clk              (clk),
      .rst_n            (rst_n),
      .code_geom_we     (code_geom_we),
      .code_entries_we  (code_entries_we),
      .code_index_we    (code_index_we),
      .code_data_we     (code_data_we),
      .code_commit_we   (code_commit_we),
      .code_wdata       (code_wdata),
      .sq_tail          (sq_tail),
      .sq_head          (sq_head),
      .fetch_idle       (fetch_idle),
      .slot_in_use      (slot_in_use),
      .commit_hold      (commit_hold),
      .load_busy        (load_busy),
      .load_event       (load_event),
      .load_status_word (load_status_word),
      .code_geom_word   (code_geom_word),
      .code_entries_word(code_entries_word),
      .code_index_word  (code_index_word),
      .code_data_word   (code_data_word),
      .slot_geom_word   (slot_geom_word),
      .slot_geom        (slot_geom),
      .table_wr_valid   (table_wr_valid),
      .table_wr_slot    (table_wr_slot),
      .table_wr_index   (table_wr_index),
      .table_wr_entry   (table_wr_entry),
      .commit_valid     (commit_valid),
      .commit_slot      (commit_slot),
      .commit_busy      (commit_busy)
  );

  nbl_host_table #(
      .CFG(CFG)
  ) u_table (
      .clk           (clk),
      .rst_n         (rst_n),
      .wr_valid      (table_wr_valid),
      .wr_slot       (table_wr_slot),
      .wr_index      (table_wr_index),
      .wr_entry      (table_wr_entry),
      .code_req_valid(code_req_valid),
      .code_req_slot (code_req_slot),
      .code_req_index(code_req_index),
      .code_rsp_valid(code_rsp_valid),
      .code_rsp_entry(code_rsp_entry),
      .enc_req_valid (enc_req_valid),
      .enc_req_slot  (enc_req_slot),
      .enc_req_index (enc_req_index),
      .enc_rsp_valid (enc_rsp_valid),
      .enc_rsp_entry (enc_rsp_entry)
  );

`ifndef SYNTHESIS
  // Read only slots that hold an active code
  for (genvar core = 0; core < PIPES; core++) begin : gen_code_check
    assert property (@(posedge clk) disable iff (!rst_n) code_req_valid[core]
        |-> slot_geom[code_req_slot[core]].valid
        && code_req_index[core] < slot_geom[code_req_slot[core]].entries)
    else
      $error(
          "nbl_host: code read of core %0d, slot %0d entry %0d outside its code",
          core,
          code_req_slot[core],
          code_req_index[core]
      );
  end
  assert property (@(posedge clk) disable iff (!rst_n) enc_req_valid |-> slot_geom[enc_req_slot].valid
      && enc_req_index < slot_geom[enc_req_slot].entries)
  else
    $error(
        "nbl_host: encoder read of slot %0d entry %0d outside its code", enc_req_slot, enc_req_index
    );

  // Keep ring indices inside their rings
  assert property (@(posedge clk) disable iff (!rst_n) sq_size >= nbl_pkg::RING_W'(2) |-> sq_head < sq_size && sq_tail < sq_size)
  else $error("nbl_host: submission index outside the ring");
  assert property (@(posedge clk) disable iff (!rst_n) cq_size >= nbl_pkg::RING_W'(2) |-> cq_tail < cq_size)
  else $error("nbl_host: completion index outside the ring");

  // Move the submission consumer only by inserting a job or resetting the ring
  assert property (@(posedge clk) disable iff (!rst_n) $changed(
      sq_head
  ) |-> $past(
      insert_valid || sq_reset
  ))
  else $error("nbl_host: submission consumer moved without an accepted descriptor");

  // Start no fetch while halted
  assert property (@(posedge clk) disable iff (!rst_n) $rose(
      fetch_req_valid
  ) |-> !$past(
      err_fetch || err_cpl
  ))
  else $error("nbl_host: fetch started while halted");

  // Issue no command while the job table is empty
  assert property (@(posedge clk) disable iff (!rst_n) table_empty |-> !(dec_stage_valid || enc_stage_valid ||
                                                                            exec_valid || ret_valid ||
                                                                            cpl_req_valid))
  else $error("nbl_host: command issued with an empty job table");
`endif

endmodule

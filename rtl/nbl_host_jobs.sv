// Job table, sequencing and completions

module nbl_host_jobs #(
    parameter int unsigned JOBS = 4,
    parameter int unsigned PIPES = 1,
    localparam int unsigned JOB_COUNT_W = $clog2(JOBS + 1),
    localparam int unsigned CORE_W = (PIPES > 1) ? $clog2(PIPES) : 1,
    localparam int unsigned CHANGED_W = 16
) (
    input  logic                                                         clk,
    input  logic                                                         rst_n,
    input  logic                                                         insert_valid,
    input  nbl_pkg::job_t                                                insert_job,
    output logic                                                         table_free,
    output logic                                                         table_empty,
    output logic             [     JOB_COUNT_W-1:0]                      job_count,
    output logic             [  nbl_pkg::SLOTS-1:0]                      slot_in_use,
    output logic                                                         dec_stage_valid,
    input  logic                                                         dec_stage_ready,
    output nbl_pkg::job_t                                                dec_stage_job,
    input  logic                                                         dec_stage_done_valid,
    input  logic                                                         dec_stage_done_err,
    output logic                                                         enc_stage_valid,
    input  logic                                                         enc_stage_ready,
    output nbl_pkg::job_t                                                enc_stage_job,
    input  logic                                                         enc_stage_done_valid,
    input  logic                                                         enc_stage_done_err,
    output logic                                                         exec_valid,
    input  logic                                                         exec_ready,
    output nbl_pkg::job_t                                                exec_job,
    output logic             [          CORE_W-1:0]                      exec_core,
    input  logic             [           PIPES-1:0]                      done_valid,
    output logic                                                         done_ready,
    input  nbl_pkg::status_e [           PIPES-1:0]                      done_status,
    input  logic             [           PIPES-1:0][nbl_pkg::ITER_W-1:0] done_iterations,
    output logic                                                         ret_valid,
    input  logic                                                         ret_ready,
    output nbl_pkg::job_t                                                ret_job,
    output logic             [          CORE_W-1:0]                      ret_core,
    input  logic             [           PIPES-1:0]                      out_hold,
    input  logic                                                         ret_done_valid,
    input  logic                                                         ret_done_err,
    input  logic             [       CHANGED_W-1:0]                      ret_done_changed,
    input  logic             [ nbl_pkg::ADDR_W-1:0]                      cq_base,
    input  logic             [ nbl_pkg::RING_W-1:0]                      cq_size,
    input  logic             [ nbl_pkg::RING_W-1:0]                      cq_head,
    input  logic                                                         cq_reset,
    output logic             [ nbl_pkg::RING_W-1:0]                      cq_tail,
    output logic                                                         cq_phase,
    input  logic                                                         err_cpl,
    output logic                                                         wr_req_valid,
    input  logic                                                         wr_req_ready,
    output logic             [ nbl_pkg::ADDR_W-1:0]                      wr_req_addr,
    output logic             [nbl_pkg::BYTES_W-1:0]                      wr_req_bytes,
    output logic                                                         wr_data_valid,
    input  logic                                                         wr_data_ready,
    output logic             [ nbl_pkg::BEAT_W-1:0]                      wr_data,
    input  logic                                                         wr_done_valid,
    input  logic                                                         wr_done_err,
    output logic                                                         wr_cancel,
    output logic                                                         cpl_event,
    output logic                                                         cpl_err_event,
    output logic             [ nbl_pkg::RING_W-1:0]                      cpl_err_index
);

  import nbl_pkg::ITER_W;
  import nbl_pkg::job_t;
  import nbl_pkg::cpl_t;
  import nbl_pkg::status_e;
  import nbl_pkg::STATUS_OK;
  import nbl_pkg::STATUS_MAX_ITER;
  import nbl_pkg::STATUS_AXI_ERR;
  import nbl_pkg::STATUS_BAD_CODE;
  import nbl_pkg::OP_DECODE;

  localparam int unsigned INDEX_W = (JOBS > 1) ? $clog2(JOBS) : 1;
  localparam int unsigned PTR_W = INDEX_W + 1;
  localparam int unsigned CPL_BYTES = 16;
  localparam int unsigned RING_SIZE_MIN = 2;
  localparam int unsigned CPL_SHIFT = $clog2(CPL_BYTES);
  localparam int unsigned RING_W = nbl_pkg::RING_W;
  localparam int unsigned ADDR_W = nbl_pkg::ADDR_W;
  localparam int unsigned BYTES_W = nbl_pkg::BYTES_W;
  localparam int unsigned CPL_STATE_W = 2;

  typedef enum logic [CPL_STATE_W-1:0] {
    CPL_IDLE,
    CPL_REQUEST,
    CPL_DATA,
    CPL_WAIT
  } cpl_state_e;

  // Table entries
  logic       [   JOBS-1:0]                entry_valid;
  job_t       [   JOBS-1:0]                entry_job;
  status_e    [   JOBS-1:0]                entry_status;
  logic       [   JOBS-1:0]                entry_staged;
  logic       [   JOBS-1:0]                entry_output;
  logic       [   JOBS-1:0][   ITER_W-1:0] entry_iterations;
  logic       [   JOBS-1:0][CHANGED_W-1:0] entry_changed;

  // Pointers in job order: head <= execute <= stage <= tail
  logic       [  PTR_W-1:0]                tail_ptr;
  logic       [  PTR_W-1:0]                stage_ptr;
  logic       [  PTR_W-1:0]                exec_ptr;
  logic       [  PTR_W-1:0]                head_ptr;
  logic       [INDEX_W-1:0]                stage_index;
  logic       [INDEX_W-1:0]                exec_index;
  logic       [INDEX_W-1:0]                head_index;

  // Units in use
  logic                                    stage_busy;
  logic       [INDEX_W-1:0]                stage_owner;
  logic       [  PIPES-1:0]                core_busy;
  logic       [  PIPES-1:0][  INDEX_W-1:0] core_owner;
  logic                                    ret_busy;
  logic       [INDEX_W-1:0]                ret_owner;

  // Cores in the order they finished, waiting for nbl_out
  logic       [  PIPES-1:0][   CORE_W-1:0] finish_core;
  logic       [   CORE_W:0]                finish_count;
  logic       [  PIPES-1:0][   CORE_W-1:0] finish_core_next;
  logic       [   CORE_W:0]                finish_count_next;

  // Core choice for the next decode
  logic       [  PIPES-1:0]                core_empty;
  logic       [  PIPES-1:0]                core_queued;
  logic       [  PIPES-1:0]                core_reading;
  logic                                    pick_valid;
  logic       [ CORE_W-1:0]                pick_core;
  logic                                    offer_held;
  logic       [ CORE_W-1:0]                offer_core;

  logic                                    stage_pending;
  logic                                    stage_runs;
  logic                                    stage_bubble;
  logic                                    stage_take;
  logic                                    exec_pending;
  logic                                    exec_runs;
  logic                                    exec_bubble;
  logic                                    exec_take;
  logic                                    out_take;
  logic                                    stage_done;
  logic                                    stage_done_err;

  cpl_state_e                              cpl_state;
  logic                                    cpl_pending;
  logic                                    cq_full;
  logic       [ RING_W-1:0]                cq_tail_next;
  logic                                    cq_wrap;
  logic                                    cpl_retire;
  cpl_t                                    record;

  assign stage_index = stage_ptr[INDEX_W-1:0];
  assign exec_index  = exec_ptr[INDEX_W-1:0];
  assign head_index  = head_ptr[INDEX_W-1:0];

  // Count the jobs in the table
  assign job_count   = JOB_COUNT_W'(tail_ptr - head_ptr);
  assign table_free  = (job_count < JOB_COUNT_W'(JOBS));
  assign table_empty = (tail_ptr == head_ptr);

  // Mark slots named by valid jobs
  always_comb begin
    slot_in_use = '0;
    for (int unsigned j = 0; j < JOBS; j++) begin
      if (entry_valid[j] && !entry_job[j].bad) slot_in_use[entry_job[j].slot] = 1'b1;
    end
  end

  // Stage in order, one job at a time
  assign stage_pending = (stage_ptr != tail_ptr) && !stage_busy;
  assign stage_runs = stage_pending && (entry_status[stage_index] == STATUS_OK);
  assign stage_bubble = stage_pending && (entry_status[stage_index] != STATUS_OK);
  assign dec_stage_valid = stage_runs && (entry_job[stage_index].op == OP_DECODE);
  assign enc_stage_valid = stage_runs && (entry_job[stage_index].op != OP_DECODE);
  assign dec_stage_job = entry_job[stage_index];
  assign enc_stage_job = entry_job[stage_index];
  assign stage_take = (dec_stage_valid && dec_stage_ready) || (enc_stage_valid && enc_stage_ready);
  assign stage_done = dec_stage_done_valid || enc_stage_done_valid;
  assign stage_done_err = (dec_stage_done_valid && dec_stage_done_err) ||
      (enc_stage_done_valid && enc_stage_done_err);

  // Find an empty core, or else the core whose output nbl_out has taken and still reads, whose
  // rows the init may overwrite behind the output read. A held core still in the finish queue
  // waits for nbl_out, which may be writing another output for a long time.
  always_comb begin
    core_queued = '0;
    for (int unsigned slot = 0; slot < PIPES; slot++) begin
      if ((CORE_W + 1)'(slot) < finish_count) core_queued[finish_core[slot]] = 1'b1;
    end
  end

  always_comb begin
    pick_valid = 1'b0;
    pick_core  = '0;
    for (int c = PIPES - 1; c >= 0; c--) begin
      core_empty[c]   = !core_busy[c] && !out_hold[c];
      core_reading[c] = !core_busy[c] && out_hold[c] && !core_queued[c];
      if (core_reading[c]) begin
        pick_valid = 1'b1;
        pick_core  = CORE_W'(c);
      end
    end
    for (int c = PIPES - 1; c >= 0; c--) begin
      if (core_empty[c]) begin
        pick_valid = 1'b1;
        pick_core  = CORE_W'(c);
      end
    end
  end

  // Execute decodes only, in order, on a core that may take them. A core once offered stays
  // offered, because the core it names cannot lose its claim.
  assign exec_pending = (exec_ptr != stage_ptr) && entry_staged[exec_index];
  assign exec_runs = exec_pending && (entry_job[exec_index].op == OP_DECODE) &&
      (entry_status[exec_index] == STATUS_OK);
  assign exec_bubble = exec_pending && !exec_runs;
  assign exec_valid = exec_runs && (offer_held || pick_valid);
  assign exec_core = offer_held ? offer_core : pick_core;
  assign exec_job = entry_job[exec_index];
  assign exec_take = exec_valid && exec_ready;
  assign done_ready = 1'b1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      offer_held <= 1'b0;
      offer_core <= '0;
    end else begin
      offer_held <= exec_valid && !exec_ready;
      offer_core <= exec_core;
    end
  end

  // Queue the cores as they finish, the lower core first when both finish together
  always_comb begin
    finish_core_next  = finish_core;
    finish_count_next = finish_count;
    if (out_take) begin
      for (int unsigned slot = 0; slot + 1 < PIPES; slot++) begin
        finish_core_next[slot] = finish_core[slot+1];
      end
      finish_count_next = finish_count_next - 1'b1;
    end
    for (int unsigned c = 0; c < PIPES; c++) begin
      if (done_valid[c]) begin
        finish_core_next[finish_count_next[CORE_W-1:0]] = CORE_W'(c);
        finish_count_next = finish_count_next + 1'b1;
      end
    end
  end

  // Output the decodes in the order their cores finished
  assign ret_valid = (finish_count != '0) && !ret_busy;
  assign ret_core  = finish_core[0];
  assign ret_job   = entry_job[core_owner[ret_core]];
  assign out_take  = ret_valid && ret_ready;

  // Advance pointers and record results
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tail_ptr <= '0;
      stage_ptr <= '0;
      exec_ptr <= '0;
      head_ptr <= '0;
      stage_busy <= 1'b0;
      stage_owner <= '0;
      core_busy <= '0;
      core_owner <= '0;
      ret_busy <= 1'b0;
      ret_owner <= '0;
      finish_core <= '0;
      finish_count <= '0;
      entry_valid <= '0;
      entry_job <= '0;
      entry_status <= '{default: STATUS_OK};
      entry_staged <= '0;
      entry_output <= '0;
      entry_iterations <= '0;
      entry_changed <= '0;
    end else begin
      // Insert
      if (insert_valid) begin
        entry_valid[tail_ptr[INDEX_W-1:0]] <= 1'b1;
        entry_job[tail_ptr[INDEX_W-1:0]] <= insert_job;
        entry_status[tail_ptr[INDEX_W-1:0]] <= insert_job.bad ? STATUS_BAD_CODE : STATUS_OK;
        entry_staged[tail_ptr[INDEX_W-1:0]] <= 1'b0;
        entry_output[tail_ptr[INDEX_W-1:0]] <= 1'b0;
        entry_iterations[tail_ptr[INDEX_W-1:0]] <= '0;
        entry_changed[tail_ptr[INDEX_W-1:0]] <= '0;
        tail_ptr <= tail_ptr + 1'b1;
      end

      // Stage
      if (stage_bubble) begin
        entry_staged[stage_index] <= 1'b1;
        stage_ptr <= stage_ptr + 1'b1;
      end else if (stage_take) begin
        stage_busy  <= 1'b1;
        stage_owner <= stage_index;
        stage_ptr   <= stage_ptr + 1'b1;
      end
      if (stage_done) begin
        stage_busy <= 1'b0;
        entry_staged[stage_owner] <= 1'b1;
        if (stage_done_err) entry_status[stage_owner] <= STATUS_AXI_ERR;
      end

      // Execute, and pass a failed job or an encode with no core
      if (exec_bubble) begin
        entry_output[exec_index] <= 1'b1;
        exec_ptr <= exec_ptr + 1'b1;
      end else if (exec_take) begin
        core_busy[exec_core] <= 1'b1;
        core_owner[exec_core] <= exec_index;
        exec_ptr <= exec_ptr + 1'b1;
      end
      for (int unsigned c = 0; c < PIPES; c++) begin
        if (done_valid[c]) begin
          core_busy[c] <= 1'b0;
          entry_status[core_owner[c]] <= (done_status[c] == STATUS_OK) ? STATUS_OK : STATUS_MAX_ITER;
          entry_iterations[core_owner[c]] <= done_iterations[c];
        end
      end

      // Output
      finish_core  <= finish_core_next;
      finish_count <= finish_count_next;
      if (out_take) begin
        ret_busy  <= 1'b1;
        ret_owner <= core_owner[ret_core];
      end
      if (ret_done_valid) begin
        ret_busy <= 1'b0;
        entry_output[ret_owner] <= 1'b1;
        entry_changed[ret_owner] <= ret_done_changed;
        if (ret_done_err) entry_status[ret_owner] <= STATUS_AXI_ERR;
      end

      // Complete
      if (cpl_retire) begin
        entry_valid[head_index] <= 1'b0;
        head_ptr <= head_ptr + 1'b1;
      end
    end
  end

  // Build the completion record
  always_comb begin
    logic reports;
    reports = (entry_job[head_index].op == OP_DECODE) &&
        (entry_status[head_index] == STATUS_OK || entry_status[head_index] == STATUS_MAX_ITER);
    record = '0;
    record.tag = entry_job[head_index].tag;
    record.status = entry_status[head_index];
    record.iterations = reports ? entry_iterations[head_index] : '0;
    record.changed = reports ? entry_changed[head_index] : '0;
    record.phase = cq_phase;
  end

  // Check room in the completion ring
  assign cq_wrap = (cq_tail + RING_W'(1) == cq_size);
  assign cq_tail_next = cq_wrap ? '0 : cq_tail + RING_W'(1);
  assign cq_full = (cq_size < RING_W'(RING_SIZE_MIN)) || (cq_tail_next == cq_head);
  assign cpl_pending = (head_ptr != exec_ptr) && entry_output[head_index];
  assign cpl_retire = (cpl_state == CPL_WAIT) && wr_done_valid && !wr_done_err;

  assign wr_req_valid = (cpl_state == CPL_REQUEST);
  assign wr_req_bytes = BYTES_W'(CPL_BYTES);
  assign wr_data_valid = (cpl_state == CPL_DATA);
  assign wr_cancel = 1'b0;

  // Write records in job order, rewriting one whose write failed
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cpl_state <= CPL_IDLE;
      cq_tail <= '0;
      cq_phase <= 1'b1;
      wr_req_addr <= '0;
      wr_data <= '0;
      cpl_event <= 1'b0;
      cpl_err_event <= 1'b0;
      cpl_err_index <= '0;
    end else begin
      cpl_event <= 1'b0;
      cpl_err_event <= 1'b0;
      if (cq_reset) begin
        cq_tail  <= '0;
        cq_phase <= 1'b1;
      end

      unique case (cpl_state)
        CPL_IDLE: begin
          if (cpl_pending && !cq_full && !err_cpl && !cpl_err_event && !cq_reset) begin
            wr_req_addr <= cq_base + (ADDR_W'(cq_tail) << CPL_SHIFT);
            wr_data <= record;
            cpl_state <= CPL_REQUEST;
          end
        end

        CPL_REQUEST: begin
          if (wr_req_ready) cpl_state <= CPL_DATA;
        end

        CPL_DATA: begin
          if (wr_data_ready) cpl_state <= CPL_WAIT;
        end

        CPL_WAIT: begin
          if (wr_done_valid) begin
            if (wr_done_err) begin
              cpl_err_event <= 1'b1;
              cpl_err_index <= cq_tail;
            end else begin
              cpl_event <= 1'b1;
              cq_tail   <= cq_tail_next;
              if (cq_wrap) cq_phase <= !cq_phase;
            end
            cpl_state <= CPL_IDLE;
          end
        end

        default: cpl_state <= CPL_IDLE;
      endcase
    end
  end

`ifndef SYNTHESIS
  // Ghost sequence numbers for the ordering checks
  localparam int unsigned SEQ_W = 32;

  logic [SEQ_W-1:0] accepted_count;
  logic [SEQ_W-1:0] completed_count;
  logic [JOBS-1:0][SEQ_W-1:0] entry_sequence;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      accepted_count  <= '0;
      completed_count <= '0;
      entry_sequence  <= '0;
    end else begin
      if (insert_valid) begin
        entry_sequence[tail_ptr[INDEX_W-1:0]] <= accepted_count;
        accepted_count <= accepted_count + 1;
      end
      if (cpl_retire) completed_count <= completed_count + 1;
    end
  end

  // Complete every accepted job once, in order
  assert property (@(posedge clk) disable iff (!rst_n) cpl_retire |-> entry_sequence[head_index] == completed_count)
  else $error("nbl_host_jobs: completion out of order");
  assert property (@(posedge clk) disable iff (!rst_n) completed_count <= accepted_count)
  else $error("nbl_host_jobs: more completions than accepted jobs");
  assert property (@(posedge clk) disable iff (!rst_n) accepted_count - completed_count == SEQ_W'(job_count))
  else $error("nbl_host_jobs: job count disagrees with accepted and completed jobs");
  assert property (@(posedge clk) disable iff (!rst_n) wr_req_valid |-> cpl_pending)
  else $error("nbl_host_jobs: completion written for an unfinished job");

  // Keep occupancy and pointer order within bounds
  assert property (@(posedge clk) disable iff (!rst_n) job_count <= JOB_COUNT_W'(JOBS))
  else $error("nbl_host_jobs: job table overflow");
  assert property (@(posedge clk) disable iff (!rst_n) insert_valid |-> table_free)
  else $error("nbl_host_jobs: insertion into a full table");
  assert property (@(posedge clk) disable iff (!rst_n) PTR_W'(stage_ptr - head_ptr) <= PTR_W'(tail_ptr - head_ptr) &&
                   PTR_W'(exec_ptr - head_ptr) <= PTR_W'(stage_ptr - head_ptr))
  else $error("nbl_host_jobs: pointers out of order");

  // Hold commands until taken
  assert property (@(posedge clk) disable iff (!rst_n) dec_stage_valid && !dec_stage_ready |=> dec_stage_valid && $stable(
      dec_stage_job
  ))
  else $error("nbl_host_jobs: decode stage command changed while stalled");
  assert property (@(posedge clk) disable iff (!rst_n) enc_stage_valid && !enc_stage_ready |=> enc_stage_valid && $stable(
      enc_stage_job
  ))
  else $error("nbl_host_jobs: encode stage command changed while stalled");
  assert property (@(posedge clk) disable iff (!rst_n) exec_valid && !exec_ready |=> exec_valid && $stable(
      exec_job
  ) && $stable(
      exec_core
  ))
  else $error("nbl_host_jobs: execute command changed while stalled");
  assert property (@(posedge clk) disable iff (!rst_n) ret_valid && !ret_ready |=> ret_valid && $stable(
      ret_job
  ) && $stable(
      ret_core
  ))
  else $error("nbl_host_jobs: retire command changed while stalled");
  assert property (@(posedge clk) disable iff (!rst_n) wr_req_valid && !wr_req_ready |=> wr_req_valid && $stable(
      wr_req_addr
  ))
  else $error("nbl_host_jobs: completion request changed while stalled");
  assert property (@(posedge clk) disable iff (!rst_n) wr_data_valid && !wr_data_ready |=> wr_data_valid && $stable(
      wr_data
  ))
  else $error("nbl_host_jobs: completion data changed while stalled");

  // Accept done reports only from a unit in use
  assert property (@(posedge clk) disable iff (!rst_n) stage_done |-> stage_busy)
  else $error("nbl_host_jobs: stage done without a job in stage");
  assert property (@(posedge clk) disable iff (!rst_n) !(dec_stage_done_valid && enc_stage_done_valid))
  else $error("nbl_host_jobs: two stage done reports at once");
  assert property (@(posedge clk) disable iff (!rst_n) (done_valid & ~core_busy) == '0)
  else $error("nbl_host_jobs: decode done on cores %b without a job", done_valid & ~core_busy);
  assert property (@(posedge clk) disable iff (!rst_n) ret_done_valid |-> ret_busy)
  else $error("nbl_host_jobs: retire done without a job in retirement");
  assert property (@(posedge clk) disable iff (!rst_n) wr_done_valid |-> cpl_state == CPL_WAIT)
  else $error("nbl_host_jobs: completion done without a write");
  for (genvar c = 0; c < PIPES; c++) begin : gen_core_check
    assert property (@(posedge clk) disable iff (!rst_n) done_valid[c]
        |-> done_status[c] == STATUS_OK || done_status[c] == STATUS_MAX_ITER)
    else $error("nbl_host_jobs: core %0d reports a status other than OK or MAX_ITER", c);

    // Finish a core only once its previous output has been read
    assert property (@(posedge clk) disable iff (!rst_n) done_valid[c] |-> !$past(out_hold[c]))
    else $error("nbl_host_jobs: core %0d finished before its previous output was read", c);

    // Give a core a decode only while it is empty or its output is being read
    assert property (@(posedge clk) disable iff (!rst_n) exec_take && exec_core == CORE_W'(c)
        |-> core_empty[c] || core_reading[c])
    else $error("nbl_host_jobs: decode given to core %0d while it holds a job", c);
  end

  // Hold each core in the finish queue at most once
  assert property (@(posedge clk) disable iff (!rst_n) finish_count <= (CORE_W + 1)'(PIPES))
  else $error("nbl_host_jobs: finish queue overflow");
  assert property (@(posedge clk) disable iff (!rst_n) !(PIPES > 1 && finish_count == (CORE_W + 1)'(2)
      && finish_core[0] == finish_core[PIPES-1]))
  else $error("nbl_host_jobs: one core queued twice");

  // Give a decode to an empty core whenever there is one
  assert property (@(posedge clk) disable iff (!rst_n) exec_take && !offer_held && core_empty != '0
      |-> core_empty[exec_core])
  else $error("nbl_host_jobs: decode given to core %0d while an empty core waits", exec_core);

  // Pass the core only decodes that have not failed, so a bubble never loads a field
  assert property (@(posedge clk) disable iff (!rst_n) exec_valid
      |-> exec_job.op == OP_DECODE && entry_status[exec_index] == STATUS_OK && !exec_bubble)
  else
    $error(
        "nbl_host_jobs: job %0d offered to the core with status %0d",
        exec_index,
        entry_status[exec_index]
    );
  assert property (@(posedge clk) disable iff (!rst_n) ret_valid
      |-> ret_job.op == OP_DECODE && !core_busy[ret_core] && out_hold[ret_core])
  else $error("nbl_host_jobs: core %0d offered to nbl_out without a finished decode", ret_core);

  // Count failed jobs that pass execute while an output starts or runs
  int unsigned bubble_during_output_hits = 0;
  bubble_during_output :
  cover property (@(posedge clk) disable iff (!rst_n) exec_bubble && (ret_busy || out_take))
    bubble_during_output_hits++;

  // Count decodes sent to an empty core while the other core's output is being read
  int unsigned dispatch_beside_output_hits = 0;
  dispatch_beside_output :
  cover property (@(posedge clk) disable iff (!rst_n)
      exec_take && core_empty[exec_core] && (core_reading != '0))
    dispatch_beside_output_hits++;
`endif

endmodule

// Top-level tests of errors, reset and code slots with two decode pipelines

localparam logic [11:0] REG_PIPES = 12'h070;

// Fail a test that needs two cores on another build
function automatic bit two_pipes(string name);
  check(PIPES == 2, $sformatf(
        "%s needs the build with two decode pipelines (PIPES is %0d)", name, PIPES));
  return PIPES == 2;
endfunction

function automatic int unsigned output_writes(input expect_t entry);
  return mem.store.count_writes(entry.out_addr, entry.out_addr + entry.out_bytes - 1);
endfunction

function automatic longint output_start(input expect_t entry);
  return mem.store.first_write(entry.out_addr, entry.out_addr + entry.out_bytes - 1);
endfunction

function automatic longint input_done(input expect_t entry);
  return mem.store.last_read_done(entry.in_addr, entry.in_addr + entry.in_bytes - 1);
endfunction

// Whether a job's output started before another's, which has not started or started later
function automatic bit output_before(input expect_t early, input expect_t late);
  longint early_start;
  longint late_start;
  early_start = output_start(early);
  late_start  = output_start(late);
  return early_start > 0 && (late_start < 0 || early_start < late_start);
endfunction

// Report when each job of a batch read its input and wrote its output
function automatic void note_timeline(input string what, ref expect_t batch[$]);
  foreach (batch[j]) begin
    logic [31:0] in_high;
    logic [31:0] out_high;
    longint times[4];
    in_high  = batch[j].in_addr + batch[j].in_bytes - 1;
    out_high = batch[j].out_addr + batch[j].out_bytes - 1;
    times[0] = mem.store.first_read(batch[j].in_addr, in_high);
    times[1] = mem.store.last_read_done(batch[j].in_addr, in_high);
    times[2] = mem.store.first_write(batch[j].out_addr, out_high);
    times[3] = mem.store.last_write(batch[j].out_addr, out_high);
    note($sformatf(
         "%s: job %0d read its input in cycles %0d to %0d and wrote its output in %0d to %0d",
         what,
         j,
         times[0],
         times[1],
         times[2],
         times[3]
         ));
  end
endfunction

// Wait until a job has read its first LLR beat, taking no completion
task automatic wait_input_started(input expect_t entry, input int unsigned limit,
                                  output bit reached);
  longint unsigned start;
  start = cycle;
  while (cycle - start < limit && mem.store.count_reads(
      entry.in_addr, entry.in_addr + entry.in_bytes - 1
  ) == 0)
    @(posedge clk);
  reached = mem.store.count_reads(entry.in_addr, entry.in_addr + entry.in_bytes - 1) > 0;
  last_progress = cycle;
endtask

// Take completions until a number of jobs have finished in this test
task automatic wait_finished(input int unsigned count);
  bit got;
  int unsigned tag;
  int unsigned status;
  int unsigned iterations;
  int unsigned changed;
  while (sb.finished.size() < count && sb.expected.size() > 0) begin
    fw.nbl_poll(got, tag, status, iterations, changed);
    if (!got) begin
      fw.idle_wait(200);
      if (irq) fw.service_interrupts();
    end
  end
endtask

// Check the abort of a failed output write: no AW of the job long after its error response
function automatic void check_output_abort(input string what, input expect_t failed,
                                           input longint unsigned since);
  longint error_cycle;
  int unsigned late;
  nbl_bfm_pkg::range_t ranges[$];
  error_cycle = first_error_taken(failed, since);
  check(error_cycle > 0, $sformatf("%s: the error response was taken", what));
  ranges.push_back(beats_of(span(failed.out_addr, failed.out_bytes)));
  late = 0;
  foreach (mem.store.events[i]) begin
    if (error_cycle > 0 && mem.store.events[i].kind == nbl_bfm_pkg::EVENT_AW &&
        mem.store.events[i].cycle > error_cycle + ABORT_REACTION &&
        overlaps(
            mem.store.events[i].low, mem.store.events[i].high, ranges
        ))
      late++;
  end
  check(late == 0, $sformatf(
        "%s: no output AW more than %0d cycles after the error (%0d)", what, ABORT_REACTION, late));
endfunction

// Output write errors on core 0 while core 1 decodes, then on core 1 while core 0 decodes
task automatic test_axi_err_out_cores();
  int long_case;
  int quick;
  int short_case;
  expect_t batch[$];
  longint unsigned since;
  if (!two_pipes("axi_err_out_cores")) return;
  fw.nbl_init();
  long_case = committed("awgn_g64_r56_3p5");
  quick = committed("et1_hi_g64_r56");
  short_case = committed("core_g16_z8_r1");
  if (!case_fits(long_case) || !case_fits(quick) || !case_fits(short_case)) return;
  check(same_code(long_case, quick), "the ten-iteration and early-stop frames share the code");
  fw.load_case_code(short_case, 0);
  fw.load_case_code(long_case, 1);

  for (int unsigned failed_core = 0; failed_core < 2; failed_core++) begin
    int unsigned failed;
    int unsigned busy;
    logic [1:0] resp;
    string what;
    longint starts[4];

    // Take empty cores, so job 0 goes to core 0 and job 1, staged while job 0 decodes, to core 1.
    // Staging a default-code job outlasts an early stop, so job 0 runs ten iterations.
    batch.delete();
    failed = failed_core;
    busy   = 1 - failed_core;
    resp   = failed_core == 0 ? RESP_SLVERR : RESP_DECERR;
    what   = $sformatf("%s on core %0d", failed_core == 0 ? "SLVERR" : "DECERR", failed_core);
    if (failed_core == 0) begin
      batch.push_back(sb.prepare_job(sb.job_of(long_case, 14), 1));
      batch.push_back(sb.prepare_job(sb.job_of(long_case, 0), 1));
    end else begin
      batch.push_back(sb.prepare_job(sb.job_of(long_case, 1), 1));
      batch.push_back(sb.prepare_job(sb.job_of(quick, 1), 1));
    end

    // Follow with small decodes, which only the core of the failed job can take in time
    for (int unsigned j = 0; j < 2; j++) begin
      batch.push_back(sb.prepare_job(sb.job_of(short_case, 2 * failed_core + j), 0));
    end
    mem.store.add_fault(batch[failed].out_addr + 100, batch[failed].out_addr + 100, resp, 1'b1);
    batch[failed].status = AXI_ERR;
    note($sformatf("%s: output error, long decode on core %0d, two small decodes behind", what, busy
         ));
    since = mem.cycle;
    foreach (batch[j]) fw.launch(batch[j], j == batch.size() - 1);
    fw.nbl_drain();
    mem.store.clear_faults();

    // Check the order of events at the ports
    note_timeline(what, batch);
    foreach (batch[j]) starts[j] = output_start(batch[j]);
    note($sformatf(
         "%s: output of failed job from %0d, short jobs from %0d and %0d, long job from %0d",
         what,
         starts[failed],
         starts[2],
         starts[3],
         starts[busy]
         ));
    check(input_done(batch[1]) > 0 && input_done(batch[1]) < starts[0], $sformatf(
          "%s: job 1 staged while job 0 decoded, so it took core 1", what));
    check(output_before(batch[failed], batch[busy]), $sformatf(
          "%s: the failed output was written while core %0d decoded", what, busy));
    check(output_before(batch[2], batch[busy]) && output_before(batch[3], batch[busy]), $sformatf(
          "%s: both short decodes wrote their output on core %0d while core %0d still decoded",
          what,
          failed_core,
          busy
          ));
    check_output_abort(what, batch[failed], since);
  end
  fw.end_checks();
endtask

// LLR and HARQ read errors in staging while both cores decode
task automatic test_stage_err_busy();
  int long_case;
  int short_case;
  expect_t batch[$];
  logic [31:0] llr_fault;
  logic [31:0] harq_fault;
  longint llr_error;
  longint harq_error;
  longint first_free;
  if (!two_pipes("stage_err_busy")) return;
  fw.nbl_init();
  long_case  = committed("awgn_g64_r56_3p5");
  short_case = committed("core_g64_z21");
  if (!case_fits(long_case) || !case_fits(short_case)) return;
  fw.load_case_code(long_case, 1);
  fw.load_case_code(short_case, 0);

  // Two ten-iteration decodes fill both cores, then two jobs fail in staging and two decode
  batch.push_back(sb.prepare_job(sb.job_of(long_case, 2), 1));
  batch.push_back(sb.prepare_job(sb.job_of(long_case, 3), 1));
  batch.push_back(sb.prepare_job(sb.job_of(long_case, 4), 1));
  batch.push_back(sb.prepare_job(sb.job_of(long_case, 5), 1, 1'b1));
  batch.push_back(sb.prepare_job(sb.job_of(short_case, 4), 0));
  batch.push_back(sb.prepare_job(sb.job_of(short_case, 5), 0));

  // Make job 3 a combining decode, whose HARQ buffer holds no model data
  batch[3].combine = 1'b1;
  batch[3].check_harq = 1'b0;
  llr_fault = (batch[2].in_addr & ~32'hF) + 32'(16 * 300);
  harq_fault = (batch[3].harq_addr & ~32'hF) + 32'(16 * 100);
  mem.store.add_fault(llr_fault, llr_fault, RESP_SLVERR, 1'b0);
  mem.store.add_fault(harq_fault, harq_fault, RESP_DECERR, 1'b0);
  batch[2].status = AXI_ERR;
  batch[3].status = AXI_ERR;
  note("SLVERR at LLR beat 300 of job 2, DECERR at HARQ beat 100 of job 3, both cores decoding");
  foreach (batch[j]) fw.launch(batch[j], j == batch.size() - 1);
  fw.nbl_drain();
  mem.store.clear_faults();

  // Check that both errors came while both cores decoded
  note_timeline("stage_err_busy", batch);
  llr_error  = mem.store.first_event(nbl_bfm_pkg::EVENT_R_ERROR_TAKEN, llr_fault, llr_fault);
  harq_error = mem.store.first_event(nbl_bfm_pkg::EVENT_R_ERROR_TAKEN, harq_fault, harq_fault);
  first_free = output_start(batch[0]);
  if (output_start(batch[1]) > 0 && (first_free < 0 || output_start(batch[1]) < first_free))
    first_free = output_start(batch[1]);
  note($sformatf(
       "LLR error taken in cycle %0d, HARQ error in %0d, first output of the long decodes from %0d",
       llr_error,
       harq_error,
       first_free
       ));
  check(input_done(batch[1]) > 0 && input_done(batch[1]) < output_start(batch[0]),
        "job 1 staged while job 0 decoded, so it took core 1");
  check(llr_error > 0 && harq_error > 0, "both read errors were taken");
  check(llr_error > 0 && llr_error < first_free && harq_error > 0 && harq_error < first_free,
        "both errors came while both cores decoded");

  // Check that the failed jobs took no core: no output, and job 4 staged behind them at once
  check(output_writes(batch[2]) == 0 && output_writes(batch[3]) == 0,
        "the failed jobs write no output");
  check(input_done(batch[4]) > 0 && input_done(batch[4]) < first_free, $sformatf(
        "job 4 staged by cycle %0d, before either core finished", input_done(batch[4])));
  fw.end_checks();
endtask

// Reset in mid-traffic with both cores busy
task automatic test_reset_busy();
  int long_case;
  int quick;
  int small_case;
  expect_t batch[$];
  expect_t after[$];
  logic [31:0] value;
  logic [1:0] resp;
  logic [31:0] read_data;
  logic [1:0] read_resp;
  bit read_aborted;
  bit write_aborted;
  logic [31:0] unused;
  bit reached;
  longint unsigned waited;
  int unsigned open_reads;
  int unsigned open_writes;
  if (!two_pipes("reset_busy")) return;
  fw.nbl_init();
  long_case = committed("awgn_g64_r56_3p5");
  quick = committed("et1_hi_g64_r56");
  small_case = committed("core_g32_z31");
  if (!case_fits(long_case) || !case_fits(quick) || !case_fits(small_case)) return;
  check(same_code(long_case, quick), "both cases use the default code");
  fw.load_case_code(long_case, 1);
  for (int unsigned j = 0; j < 4; j++)
    batch.push_back(sb.prepare_job(sb.job_of(long_case, 6 + j), 1, 1'b1));
  foreach (batch[j]) fw.launch(batch[j], j == batch.size() - 1);

  // Wait until job 2 stages, which it does once job 1 has left for core 1, and traffic is open
  wait_input_started(batch[2], 60000, reached);
  check(reached, "job 2 starts staging while jobs 0 and 1 decode");
  waited = cycle;
  while (cycle - waited < 5000 &&
         !(mem.open_transfers() > mem.open_writes() && mem.open_writes() > 0))
    @(posedge clk);
  while (cycle - waited < 20000 && mem.open_transfers() == 0) @(posedge clk);
  open_reads  = mem.open_transfers() - mem.open_writes();
  open_writes = mem.open_writes();
  note($sformatf(
       "reset with both cores busy, %0d reads and %0d writes open", open_reads, open_writes));
  check(open_reads + open_writes > 0, $sformatf(
        "traffic open when reset comes (%0d reads, %0d writes)", open_reads, open_writes));
  check(output_writes(batch[0]) == 0 && output_writes(batch[1]) == 0,
        "jobs 0 and 1 still decode when reset comes");

  // Reset the block and its bus models together
  @(negedge clk);
  rst_n = 1'b0;
  repeat (6) @(negedge clk);
  check(mem.open_transfers() == 0 && protocol.idle(),
        "reset discards open transfers on both sides");
  sb.expected.delete();
  rst_n = 1'b1;
  sq_tail = 0;
  cq_head = 0;
  cq_phase = 1'b1;

  // Read PIPES in the first cycle after reset ends
  lite.start_delay_max = 0;
  fork
    lite.access(1'b0, REG_PIPES, 32'h0, read_data, read_resp, read_aborted);
    begin
      @(posedge clk);
      @(negedge clk);
      check(lite_req.ar_valid, "register read presented in the first cycle after reset");
    end
  join
  lite.start_delay_max = 3;
  check(!read_aborted && read_resp == RESP_OKAY && read_data == 32'(PIPES), $sformatf(
        "first read after reset returns PIPES = %0d (%h, resp %0d)", PIPES, read_data, read_resp));
  lite.access(1'b1, REG_INT_ENABLE, 32'h5, unused, resp, write_aborted);
  fw.reg_read(REG_INT_ENABLE, value);
  check(!write_aborted && resp == RESP_OKAY && value == 32'h5,
        "register write right after reset takes effect");
  fw.reg_write(REG_INT_ENABLE, 0);

  // Check the build registers and the reset values
  fw.reg_read(REG_CONFIG, value);
  check(value == {8'd8, 4'd4, 4'(PMAX), 8'(NM), 8'(LANES)} && value[31:24] == 8, $sformatf(
        "CONFIG reads %h, JOBS %0d", value, value[31:24]));
  fw.reg_read(REG_PIPES, value);
  check(value == 32'h2, $sformatf("PIPES reads %h", value));
  fw.reg_read(REG_STATUS, value);
  check(value == 32'h1, $sformatf("STATUS after reset reads %h", value));
  fw.reg_read(REG_CQ_TAIL, value);
  check(value == 32'h10000, $sformatf("CQ_TAIL after reset reads %h", value));
  fw.reg_read(REG_SQ_HEAD, value);
  check(value == 0, $sformatf("SQ_HEAD after reset reads %h", value));
  fw.reg_read(REG_LOAD_STATUS, value);
  check(value == 0, $sformatf("LOAD_STATUS after reset reads %h", value));
  for (int unsigned s = 0; s < 4; s++) begin
    fw.reg_read(REG_SLOT_GEOM + 12'(4 * s), value);
    check(value == 0, $sformatf("SLOT_GEOM[%0d] after reset reads %h", s, value));
  end

  // Decode on both cores after reset
  fw.nbl_init();
  fw.load_case_code(long_case, 1);
  fw.load_case_code(small_case, 2);
  after.push_back(sb.prepare_job(sb.job_of(quick, 0), 1, 1'b1));
  after.push_back(sb.prepare_job(sb.job_of(small_case, 7), 2));
  note("an early-stop decode and a small decode after reset, one on each core");
  foreach (after[j]) fw.launch(after[j], j == after.size() - 1);
  fw.nbl_drain();
  check(input_done(after[1]) > 0 && input_done(after[1]) < output_start(after[0]),
        "the small decode staged while the first decoded, so it took core 1");
  note_timeline("reset_busy", after);
  foreach (batch[j])
    check(output_writes(batch[j]) == 0, $sformatf(
          "job %0d from before reset writes no output afterwards", j));
  fw.end_checks();
endtask

// Commit refused because the job on core 1 uses the slot while core 0 is idle
task automatic test_commit_core1();
  int long_case;
  int new_case;
  expect_t batch[$];
  logic [31:0] entries[$];
  logic [31:0] load_status;
  logic [31:0] value;
  logic [31:0] geom_before;
  bit reached;
  longint first_output;
  longint second_output;
  longint second_staged;
  longint bound;
  if (!two_pipes("commit_core1")) return;
  fw.nbl_init();
  long_case = committed("awgn_g64_r56_3p5");
  new_case  = committed("core_g32_z31");
  if (!case_fits(long_case) || !case_fits(new_case)) return;
  fw.load_case_code(long_case, 0);
  fw.load_case_code(long_case, 2);
  fw.reg_read(REG_SLOT_GEOM + 12'd8, geom_before);

  // Ten-iteration decodes on slot 0 and slot 2, the second staged during the first, so on core 1
  batch.push_back(sb.prepare_job(sb.job_of(long_case, 11), 0));
  batch.push_back(sb.prepare_job(sb.job_of(long_case, 10), 2));
  foreach (batch[j]) fw.launch(batch[j], j == batch.size() - 1);

  // Take job 0's record, which leaves core 0 idle and only job 1 in the table once the record's
  // write response has come back, some cycles after the record is in memory
  wait_finished(1);
  fw.wait_register(REG_STATUS, 32'hF00, 32'h100, 40, reached);
  check(reached, "one job in the table once job 0 completed");
  check(input_done(batch[1]) > 0 && input_done(batch[1]) < output_start(batch[0]),
        "job 1 staged while job 0 decoded, so it took core 1");
  check(output_writes(batch[1]) == 0, "job 1 still decodes when job 0 completes");

  // Commit another code into slot 2
  for (int unsigned i = 0; i < sb.cases[new_case].table_count; i++)
    entries.push_back(sb.table_words[sb.cases[new_case].table_at+i]);
  note("commit into slot 2 while job 1 decodes on core 1 and core 0 is idle");
  fw.nbl_load_table(2, sb.cases[new_case].geom, entries, entries.size(), load_status);
  check(load_status[1:0] == LOAD_BAD && load_status[7:4] == 1 && load_status[9:8] == 2, $sformatf(
        "commit refused with SLOT_IN_USE (LOAD_STATUS %h)", load_status));
  check(output_writes(batch[1]) == 0, "job 1 still decoded when the commit was refused");
  fw.reg_read(REG_SLOT_GEOM + 12'd8, value);
  check(value == geom_before, $sformatf("slot 2 keeps its code (%h, was %h)", value, geom_before));
  fw.reg_write(REG_INT_STATUS, INT_LOAD);
  fw.nbl_drain();
  note_timeline("commit_core1", batch);

  // Commit again once slot 2 is free and decode the new code on both cores
  fw.nbl_load_table(2, sb.cases[new_case].geom, entries, entries.size(), load_status);
  check(load_status[1:0] == LOAD_OK && load_status[9:8] == 2, $sformatf(
        "commit succeeds once slot 2 is free (LOAD_STATUS %h)", load_status));
  fw.reg_write(REG_INT_STATUS, INT_LOAD);
  batch.delete();
  batch.push_back(sb.prepare_job(sb.job_of(new_case, 0), 2));
  batch.push_back(sb.prepare_job(sb.job_of(new_case, 1), 2));
  note("two decodes with the new code, one on each core");
  foreach (batch[j])
    check(batch[j].iterations == batch[j].max_iter, $sformatf(
          "decode %0d of the new code runs all %0d iterations in the model (%0d)",
          j,
          batch[j].max_iter,
          batch[j].iterations
          ));
  foreach (batch[j]) fw.launch(batch[j], j == batch.size() - 1);
  fw.nbl_drain();
  note_timeline("commit_core1", batch);

  // Both decodes must have run at once. On one core the second decode would start only after the first
  // finished, so its output would follow the first output by at least its ideal iterations.
  first_output = output_start(batch[0]);
  second_output = output_start(batch[1]);
  second_staged = input_done(batch[1]);
  bound = first_output + longint'(batch[1].iterations) * longint'(ideal_iteration(new_case));
  note($sformatf(
       "new code: second decode staged by %0d, outputs from %0d and %0d (bound %0d)",
       second_staged,
       first_output,
       second_output,
       bound
       ));
  check(second_staged > 0 && first_output > 0 && second_staged < first_output,
        "the second decode of the new code staged while the first decoded");
  check(second_output > 0 && first_output > 0 && second_output < bound, $sformatf(
        "the new code ran on both cores (second output %0d cycles after the first, bound %0d)",
        second_output - first_output,
        bound - first_output
        ));
  fw.end_checks();
endtask

// Commit into an unused slot while both cores decode other slots
task automatic test_commit_unused();
  int long_case;
  int short_case;
  int new_case;
  expect_t batch[$];
  logic [31:0] entries[$];
  logic [31:0] load_status;
  logic [31:0] value;
  bit reached;
  if (!two_pipes("commit_unused")) return;
  fw.nbl_init();
  long_case  = committed("awgn_g64_r56_3p5");
  short_case = committed("core_g64_z21");
  new_case   = committed("core_g32_z31");
  if (!case_fits(long_case) || !case_fits(short_case) || !case_fits(new_case)) return;
  fw.load_case_code(long_case, 0);
  fw.load_case_code(short_case, 1);

  // Two ten-iteration decodes on slot 0 take both cores, and a short decode on slot 1 stages behind
  batch.push_back(sb.prepare_job(sb.job_of(long_case, 12), 0));
  batch.push_back(sb.prepare_job(sb.job_of(long_case, 13), 0));
  batch.push_back(sb.prepare_job(sb.job_of(short_case, 6), 1));
  foreach (batch[j]) fw.launch(batch[j], j == batch.size() - 1);
  wait_input_started(batch[2], 60000, reached);
  check(reached, "job 2 starts staging, so jobs 0 and 1 hold both cores");

  // Commit a new code into slot 3, which no queued job uses
  for (int unsigned i = 0; i < sb.cases[new_case].table_count; i++)
    entries.push_back(sb.table_words[sb.cases[new_case].table_at+i]);
  note("commit into slot 3 while both cores decode slot 0");
  fw.nbl_load_table(3, sb.cases[new_case].geom, entries, entries.size(), load_status);
  note($sformatf("LOAD_STATUS %h after %0d BUSY reads", load_status, load_busy_reads));
  check(load_status[1:0] == LOAD_OK && load_status[9:8] == 3, $sformatf(
        "commit into the unused slot accepted (LOAD_STATUS %h)", load_status));
  check(output_writes(batch[0]) == 0 && output_writes(batch[1]) == 0,
        "the commit resolved while both cores decoded");
  fw.reg_read(REG_SLOT_GEOM + 12'd12, value);
  check(value == {1'b1, sb.cases[new_case].geom[30:0]}, $sformatf(
        "SLOT_GEOM[3] reads %h after the commit", value));
  fw.reg_write(REG_INT_STATUS, INT_LOAD);

  // Queue decodes of the new code behind the running ones
  for (int unsigned j = 0; j < 2; j++) begin
    batch.push_back(sb.prepare_job(sb.job_of(new_case, 2 + j), 3));
    fw.launch(batch[$], j == 1);
  end
  fw.nbl_drain();

  // Decode the new code once more from empty cores, one job on each
  note("two decodes of the new code from empty cores");
  for (int unsigned j = 0; j < 2; j++) begin
    batch.push_back(sb.prepare_job(sb.job_of(new_case, 4 + j), 3));
    fw.launch(batch[$], j == 1);
  end
  fw.nbl_drain();
  note_timeline("commit_unused", batch);
  fw.end_checks();
endtask

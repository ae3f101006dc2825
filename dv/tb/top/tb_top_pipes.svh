// Top-level tests of the build with two decode pipelines

// Targets and allowances
localparam int unsigned CYCLES_TARGET2 = 16000;

// The measured steady state may differ from the model by this many percent, because the model leaves out the
// handshakes around each decode and the two register stages of the build
localparam real PREDICTED2_TOLERANCE = 2.0;

// Cycles of one ideal iteration of the default code, 4 layers of 8 groups at 4 cycles per edge, from the
// architecture's throughput budget. No decode of that code runs faster.
localparam int unsigned IDEAL_ITERATION = 2880;

// Cycles in which a lane takes one truncated vector, from the architecture's throughput budget
localparam int unsigned VECTOR_CYCLES = 4;

// APP init of the default code, and the cycles that a decode may lose to bus stalls and handshakes on top of
// the model's figures before a check calls it held
localparam int unsigned INIT_CYCLES = 773;
localparam int unsigned HOLD_SLACK = 2000;

int unsigned predicted2_cycles = 0;

task automatic read_pipes_options();
  void'($value$plusargs("PREDICTED2=%d", predicted2_cycles));
  check(PIPES == 2, $sformatf("the build has two decode pipelines (PIPES %0d)", PIPES));
endtask

// Bus times of a job in the memory model, -1 when the event never happened. A job is staged once every
// LLR burst has finished, which is the read of its last byte while it stages.
function automatic longint staged_at(expect_t entry);
  return mem.store.last_read_done(entry.in_addr, entry.in_addr + entry.in_bytes - 1);
endfunction

function automatic longint last_byte_read(expect_t entry);
  return mem.store.last_read_done(entry.in_addr + entry.in_bytes - 1,
                                  entry.in_addr + entry.in_bytes - 1);
endfunction

function automatic longint output_started(expect_t entry);
  return mem.store.first_write(entry.out_addr, entry.out_addr + entry.out_bytes - 1);
endfunction

function automatic longint output_written(expect_t entry);
  return mem.store.last_event(nbl_bfm_pkg::EVENT_B, entry.out_addr,
                              entry.out_addr + entry.out_bytes - 1);
endfunction

// Model cycles of a decode of the default code: the one-core prediction per iteration, with its init
function automatic longint unsigned decode_bound(expect_t entry);
  return longint'(INIT_CYCLES) + longint'(entry.iterations) * longint'(predicted_cycles) / 10 +
      longint'(HOLD_SLACK);
endfunction

// Fewest cycles of one iteration of a case's code: each circulant passes the lanes in groups of LANES
// vectors, a partial last group included, at one vector every VECTOR_CYCLES. The default code gives
// IDEAL_ITERATION.
function automatic longint unsigned ideal_iteration(int c);
  return longint'(sb.cases[c].table_count) * longint'((sb.cases[c].z + LANES - 1) / LANES) *
      longint'(VECTOR_CYCLES);
endfunction

// Launched jobs with their tags, in job order, from the records taken last
function automatic void take_finished(input int unsigned count, ref expect_t batch[$]);
  batch.delete();
  for (int unsigned i = sb.finished.size() - count; i < sb.finished.size(); i++)
  batch.push_back(sb.finished[i]);
endfunction

// Time by which a core is free for a decode, seen from the bus. Output starts when a core finishes, so a
// core is free once at most one older decode has not started its output.
function automatic longint core_free_at(input expect_t batch[$], input int unsigned job);
  longint older[$];
  for (int unsigned i = 0; i < job; i++)
  if (batch[i].op == DECODE) older.push_back(output_started(batch[i]));
  if (older.size() < 2) return 0;
  older.sort();
  return older[older.size()-2];
endfunction

// Latest start of the output of a decode that no core holds back: once it is staged and a core is free,
// the init and the model's cycles for its iterations
function automatic longint output_bound(input expect_t batch[$], input int unsigned job);
  longint staged;
  longint free_core;
  staged = staged_at(batch[job]);
  free_core = core_free_at(batch, job);
  return (staged > free_core ? staged : free_core) + longint'(decode_bound(batch[job]));
endfunction

// Check from the bus that no core holds a finished job while a staged decode waits
task automatic check_no_held_core(input expect_t batch[$]);
  check(predicted_cycles > 0, "PREDICTED gives the one-core model figure");
  foreach (batch[j]) begin
    longint started;
    longint bound;
    if (batch[j].op != DECODE) continue;
    started = output_started(batch[j]);
    bound   = output_bound(batch, j);
    note($sformatf(
         "tag %h staged at %0d, a core free by %0d, output from %0d (bound %0d, %0d iterations)",
         batch[j].tag,
         staged_at(
             batch[j]
         ),
         core_free_at(
             batch, j
         ),
         started,
         bound,
         batch[j].iterations
         ));
    check(staged_at(batch[j]) > 0 && started > 0 && started <= bound, $sformatf(
          "tag %h: output from %0d, past %0d, so it waited for a core that held a finished job",
          batch[j].tag,
          started,
          bound
          ));
  end
endtask

// Check that a younger decode that must finish first writes its output before the older one starts its own.
// It must finish first when its latest finish comes before the older decode could end at ideal speed.
task automatic check_output_order(input expect_t batch[$], input int unsigned older,
                                  input int unsigned younger);
  longint younger_bound;
  longint older_earliest;
  longint younger_written;
  longint older_started;
  younger_bound  = output_bound(batch, younger);
  older_earliest = staged_at(batch[older]) + longint'(batch[older].iterations) * IDEAL_ITERATION;
  if (younger_bound >= older_earliest) begin
    note($sformatf(
         "tag %h may finish after tag %h (by %0d, from %0d), so their order is free",
         batch[younger].tag,
         batch[older].tag,
         younger_bound,
         older_earliest
         ));
    return;
  end
  younger_written = output_written(batch[younger]);
  older_started   = output_started(batch[older]);
  note($sformatf(
       "tag %h output written by %0d, older tag %h output from %0d",
       batch[younger].tag,
       younger_written,
       batch[older].tag,
       older_started
       ));
  check(younger_written > 0 && older_started > 0 && younger_written < older_started, $sformatf(
        "tag %h finished first and wrote its output before older tag %h started its own",
        batch[younger].tag,
        batch[older].tag
        ));
endtask

// Wait a number of cycles without the watchdog taking it for a hang
task automatic wait_cycles(input int unsigned cycles);
  for (int unsigned i = 0; i < cycles; i += 1000) begin
    repeat (1000) @(posedge clk);
    last_progress = cycle;
  end
endtask

// Cycles per codeword on the default code with two cores and without AXI stalls
task automatic test_throughput2();
  int c;
  int unsigned count;
  expect_t batch[$];
  longint unsigned first_done;
  longint unsigned last_done;
  real per_codeword;
  real deviation;
  read_pipes_options();
  check(predicted2_cycles > 0, "PREDICTED2 gives the two-core model figure");
  mem.set_stalls(1'b0);
  lite.start_delay_max = 0;
  lite.skew_max = 0;
  lite.ready_pct = 100;
  fw.nbl_init();
  c = committed("awgn_g64_r56_3p5");
  if (!case_fits(c)) return;
  fw.load_case_code(c, 0);

  // Measure whole rounds of both cores, so take an even number of jobs
  count = frames_limit == 0 ? 6 : frames_limit;
  if (count < 6) count = 6;
  if (count % 2 != 0) count++;
  for (int unsigned j = 0; j < count; j++) begin
    batch.push_back(sb.prepare_job(sb.job_of(c, j), 0));
    check(batch[j].max_iter == 10 && !batch[j].et,
          "throughput job runs 10 iterations without early termination");
  end
  note($sformatf("%0d jobs behind one doorbell, no AXI stalls", count));
  foreach (batch[j]) fw.launch(batch[j], j == count - 1);
  fw.nbl_drain();

  // Time from the record of job 1 to the record of the last job, the first job left out as the ramp
  first_done = sb.finished[sb.finished.size()-count+1].done_cycle;
  last_done = sb.finished[sb.finished.size()-1].done_cycle;
  per_codeword = real'(last_done - first_done) / real'(count - 2);
  $display(
      "throughput: first codeword done %0d cycles after submission",
      sb.finished[sb.finished.size()-count].done_cycle - sb.finished[sb.finished.size()-count].submit_cycle);
  $display(
      "throughput: %0.1f cycles per codeword in steady state, jobs 1 to %0d (target %0d, model %0d)",
      per_codeword, count - 1, CYCLES_TARGET2, predicted2_cycles);
  check(per_codeword <= real'(CYCLES_TARGET2), $sformatf(
        "%0.1f cycles per codeword within %0d", per_codeword, CYCLES_TARGET2));
  if (predicted2_cycles > 0) begin
    deviation = 100.0 * (per_codeword - real'(predicted2_cycles)) / real'(predicted2_cycles);
    note($sformatf("%0.2f%% from the model's %0d", deviation, predicted2_cycles));
    check(deviation <= PREDICTED2_TOLERANCE && deviation >= -PREDICTED2_TOLERANCE, $sformatf(
          "%0.1f cycles per codeword within %0.1f%% of the model's %0d",
          per_codeword,
          PREDICTED2_TOLERANCE,
          predicted2_cycles
          ));
  end
  fw.end_checks();
endtask

// Early termination on alternating hard and easy frames: output in finishing order, records in job order
task automatic test_et_alternate();
  int hard;
  int easy_high;
  int easy_mid;
  int unsigned easy[$];
  expect_t batch[$];
  read_pipes_options();
  fw.nbl_init();
  hard = committed("awgn_g64_r56_3p5");
  easy_high = committed("et1_hi_g64_r56");
  easy_mid = committed("et1_g64_r56");
  if (!case_fits(hard) || !case_fits(easy_high) || !case_fits(easy_mid)) return;
  check(same_code(hard, easy_high) && same_code(hard, easy_mid), "all three cases share the code");
  fw.load_case_code(hard, 0);

  // Hard frames run all 10 iterations, easy ones stop after at most 3 in the model
  easy = {
    sb.job_of(easy_high, 0), sb.job_of(easy_mid, 0), sb.job_of(easy_high, 1), sb.job_of(easy_mid, 1)
  };
  foreach (easy[k]) begin
    batch.push_back(sb.prepare_job(sb.job_of(hard, k), 0));
    batch.push_back(sb.prepare_job(easy[k], 0));
  end
  foreach (batch[j]) begin
    if (j % 2 == 0)
      check(batch[j].iterations == 10, $sformatf(
            "hard job %0d runs 10 iterations in the model (%0d)", j, batch[j].iterations));
    else
      check(batch[j].et && batch[j].status == OK && batch[j].iterations <= 3, $sformatf(
            "easy job %0d stops early in the model (%0d iterations)", j, batch[j].iterations));
  end
  note($sformatf("%0d jobs behind one doorbell, hard and easy in turn", batch.size()));
  foreach (batch[j]) fw.launch(batch[j], j == batch.size() - 1);
  fw.nbl_drain();

  // Take the launched entries with their tags, in job order
  take_finished(batch.size(), batch);
  for (int unsigned j = 1; j < batch.size(); j += 2) check_output_order(batch, j - 1, j);
  check_no_held_core(batch);
  fw.end_checks();
endtask

// DECODE, ENCODE, DECODE, DECODE: order kept, the decodes side by side and the staging overlapped
task automatic test_dec_enc_dec_dec();
  int decodes;
  int quick;
  int encodes;
  expect_t batch[$];
  longint first_output;
  longint encode_written;
  longint second_staged;
  longint third_staged;
  longint second_output;
  read_pipes_options();
  fw.nbl_init();
  decodes = committed("awgn_g64_r56_3p5");
  quick   = committed("et1_hi_g64_r56");
  encodes = committed("enc_g64_r56");
  if (!case_fits(decodes) || !case_fits(quick) || !case_fits(encodes)) return;
  check(same_code(decodes, encodes) && same_code(decodes, quick), "all three cases share the code");
  fw.load_case_code(decodes, 1);

  // Two ten-iteration decodes around the encode, then a short one that waits for a core
  batch.push_back(sb.prepare_job(sb.job_of(decodes, 0), 1));
  batch.push_back(sb.prepare_job(sb.job_of(encodes, 0), 1));
  batch.push_back(sb.prepare_job(sb.job_of(decodes, 1), 1));
  batch.push_back(sb.prepare_job(sb.job_of(quick, 0), 1));
  note("DECODE, ENCODE, DECODE, DECODE behind one doorbell");
  foreach (batch[j]) fw.launch(batch[j], j == batch.size() - 1);
  fw.nbl_drain();
  take_finished(4, batch);
  first_output   = output_started(batch[0]);
  encode_written = output_written(batch[1]);
  second_staged  = staged_at(batch[2]);
  third_staged   = staged_at(batch[3]);
  second_output  = output_started(batch[2]);
  note($sformatf(
       "first decode output from %0d, encode written by %0d, later decodes staged by %0d and %0d",
       first_output,
       encode_written,
       second_staged,
       third_staged
       ));
  check(encode_written > 0 && encode_written < first_output,
        "the encode ran during the first decode");
  check(second_staged > 0 && second_staged < first_output,
        "the second decode staged during the first decode");
  check(third_staged > 0 && third_staged < second_output,
        "the third decode staged while the second decoded");

  // Had the second decode waited for the first one's core, its init and ten ideal iterations would follow
  // the first output
  note($sformatf("second decode output from %0d", second_output));
  check(
      second_output > 0 && second_output < first_output + longint'(INIT_CYCLES) +
        longint'(batch[2].iterations) * IDEAL_ITERATION,
      $sformatf(
      "the second decode ran beside the first (outputs from %0d and %0d)",
      first_output,
      second_output
      ));
  check_no_held_core(batch);
  fw.end_checks();
endtask

// Fields that alternate on both cores behind a full completion ring, and a failed completion write retried
task automatic test_fields_cpl_full();
  int fields[3];
  string names[3];
  expect_t batch[$];
  logic [31:0] value;
  bit reached;
  bit got;
  int unsigned tag;
  int unsigned status;
  int unsigned iterations;
  int unsigned changed;
  int unsigned written;
  int unsigned waited;
  localparam int unsigned ROUNDS = 4;
  localparam int unsigned CQ_ENTRIES = 4;
  localparam int unsigned FAILED_INDEX = 1;
  localparam int unsigned FAILED_RECORD = 5;
  read_pipes_options();
  fw.nbl_init(16, CQ_ENTRIES);
  names = '{"core_g64_z21", "core_g16_z15", "core_g32_z31"};
  foreach (names[f]) begin
    fields[f] = committed(names[f]);
    if (!case_fits(fields[f])) return;
    fw.load_case_code(fields[f], f);
  end

  // GF(64), GF(16) and GF(32) in turn, so consecutive jobs on a core change the field
  for (int unsigned r = 0; r < ROUNDS; r++)
    foreach (fields[f]) batch.push_back(sb.prepare_job(sb.job_of(fields[f], r), f));
  note($sformatf(
       "%0d jobs of three fields behind one doorbell, completion ring of %0d",
       batch.size(),
       CQ_ENTRIES
       ));
  foreach (batch[j]) fw.launch(batch[j], j == batch.size() - 1);

  // Three records fill the ring, and the jobs behind them still decode and write their outputs
  fw.wait_register(REG_CQ_TAIL, 32'hFFFF, CQ_ENTRIES - 1, 4000, reached);
  check(reached, "completion ring full with three records");
  written = 0;
  for (waited = 0; waited < 400000 && written < 8; waited += 200) begin
    int unsigned count = 0;
    repeat (200) @(posedge clk);
    for (int unsigned j = CQ_ENTRIES - 1; j < CQ_ENTRIES - 1 + 8; j++)
    if (output_written(batch[j]) > 0) count++;
    if (count != written) last_progress = cycle;
    written = count;
  end
  note($sformatf("outputs of %0d jobs written behind the full ring", written));
  check(written == 8, $sformatf(
        "the 8 jobs of the job table behind the full ring wrote their outputs (%0d)", written));
  fw.reg_read(REG_CQ_TAIL, value);
  check(value[15:0] == CQ_ENTRIES - 1, $sformatf(
        "CQ_TAIL stays at %0d while the ring is full (%0d)", CQ_ENTRIES - 1, value[15:0]));

  // Fail the next write into ring entry 1, the record of the sixth job
  mem.store.add_fault(CQ_ADDR + 32'(16 * FAILED_INDEX), CQ_ADDR + 32'(16 * FAILED_INDEX),
                      RESP_SLVERR, 1'b1, 1);
  note($sformatf(
       "one-shot SLVERR on ring entry %0d, the record of job %0d", FAILED_INDEX, FAILED_RECORD));
  clear_errors = 1'b0;
  while (sb.finished.size() < FAILED_RECORD) begin
    fw.nbl_poll(got, tag, status, iterations, changed);
    if (!got) fw.idle_wait(200);
  end
  value = 0;
  for (int unsigned i = 0; i < 4000 && value == 0; i++) begin
    fw.reg_read(REG_ERR_STATUS, value);
    repeat (20) @(posedge clk);
  end
  check(value == ERR_COMPLETION, $sformatf("ERR_STATUS reads %h after the record failed", value));
  fw.reg_read(REG_ERR_POSITION, value);
  check(value[31:16] == FAILED_INDEX, $sformatf("ERR_POSITION.CQ_INDEX reads %0d", value[31:16]));
  fw.reg_read(REG_STATUS, value);
  check(value[1] == 1'b1, "STATUS.HALTED set");
  repeat (2000) @(posedge clk);
  fw.reg_read(REG_CQ_TAIL, value);
  check(value[15:0] == FAILED_INDEX, $sformatf(
        "CQ_TAIL stays at %0d (%0d)", FAILED_INDEX, value[15:0]));
  fw.nbl_poll(got, tag, status, iterations, changed);
  check(!got, "no record is written while the error is set");

  // Clear the error, so the record is written again and retire continues
  fw.reg_write(REG_INT_STATUS, INT_ERROR);
  fw.reg_write(REG_ERR_STATUS, ERR_COMPLETION);
  fw.reg_read(REG_STATUS, value);
  check(value[1] == 1'b0, "STATUS.HALTED clear after the error bit is cleared");
  clear_errors = 1'b1;
  fw.nbl_drain();
  check(sb.finished.size() == batch.size(), $sformatf(
        "%0d records, %0d jobs", sb.finished.size(), batch.size()));
  mem.store.clear_faults();
  fw.end_checks();
endtask

// Rounds of the dispatch test, and the fewest dispatches beside an output that the RTL must count in it
localparam int unsigned DISPATCH_ROUNDS = 5;
localparam int unsigned DISPATCH_HITS_MIN = 4;

// Bus time of the response to the burst that holds the last output byte of a job, -1 before it. The beats of
// one output go in order, so the whole output is written by then. The memory model logs a response at the
// start address of its burst, which lies in the first beat of the burst that its AW logs.
function automatic longint output_done(expect_t entry);
  localparam int unsigned BEAT_BYTES = 16;
  logic [31:0] last_byte;
  logic [31:0] burst_low;
  longint issued;
  longint answered;
  last_byte = entry.out_addr + entry.out_bytes - 1;
  issued = -1;
  for (int i = mem.store.events.size() - 1; i >= 0 && issued < 0; i--) begin
    if (mem.store.events[i].kind == nbl_bfm_pkg::EVENT_AW && mem.store.events[i].low <= last_byte &&
        last_byte <= mem.store.events[i].high) begin
      burst_low = mem.store.events[i].low;
      issued = mem.store.events[i].cycle;
    end
  end
  if (issued < 0) return -1;
  answered = mem.store.last_event(nbl_bfm_pkg::EVENT_B, burst_low, burst_low + BEAT_BYTES - 1);
  return answered > issued ? answered : -1;
endfunction

// Wait for the address of a job's output, which WREADY low does not hold
task automatic wait_output_started(input expect_t entry);
  for (int unsigned i = 0; i < 200 && output_started(entry) < 0; i++) wait_cycles(1000);
endtask

// Staged decodes while one core writes its output under backpressure and the other core is empty, the cores
// taking turns
task automatic test_dispatch_beside_output();
  int c;
  expect_t jobs[$];
  expect_t held;
  expect_t next;
  longint released;
  longint held_done;
  longint next_output;
  longint unsigned hits;
  read_pipes_options();
  mem.set_stalls(1'b0);
  fw.nbl_init();
  c = committed("et1_hi_g64_r56");
  if (!case_fits(c)) return;
  fw.load_case_code(c, 0);
  check(predicted_cycles > 0, "PREDICTED gives the one-core model figure");
  for (int unsigned j = 0; j <= DISPATCH_ROUNDS; j++)
    jobs.push_back(sb.prepare_job(sb.job_of(c, j % sb.cases[c].jobs), 0));

  // Hold every write beat, so the first output stops with its rows half read
  mem.w_ready_pct = 0;
  fw.launch(jobs[0]);
  wait_output_started(jobs[0]);
  check(output_started(jobs[0]) > 0, "job 0 starts its output");

  for (int unsigned k = 0; k < DISPATCH_ROUNDS; k++) begin
    held = jobs[k];
    next = jobs[k+1];
    note($sformatf("round %0d: job %0d output held by WREADY low, job %0d submitted", k, k, k + 1));

    // Give the next job time to stage and decode on the empty core
    fw.launch(next);
    for (int unsigned i = 0; i < 50 && last_byte_read(next) < 0; i++) wait_cycles(1000);
    check(last_byte_read(next) > 0, $sformatf("job %0d is staged", k + 1));
    note($sformatf("job %0d staged by %0d", k + 1, staged_at(next)));
    wait_cycles(decode_bound(next));
    check(output_done(held) < 0, $sformatf("the output of job %0d is still held", k));

    // Release the writes until the held output is written, then hold them again, so the next output stops
    // after a few beats. The last round leaves them released.
    released = longint'(mem.store.cycle);
    mem.w_ready_pct = 100;
    for (int unsigned i = 0; i < 20000 && output_done(held) < 0; i++) @(posedge clk);
    if (k + 1 < DISPATCH_ROUNDS) mem.w_ready_pct = 0;
    last_progress = cycle;
    held_done = output_done(held);
    check(held_done > 0, $sformatf("the output of job %0d is written once WREADY is released", k));
    wait_output_started(next);
    next_output = output_started(next);
    note($sformatf(
         "writes released at %0d, output of job %0d written by %0d, output of job %0d from %0d",
         released,
         k,
         held_done,
         k + 1,
         next_output
         ));

    // Output of the next job follows at once, because it decoded while the held output waited
    check(next_output > 0 && held_done > 0 && next_output < held_done + longint'(INIT_CYCLES),
          $sformatf(
          "job %0d decoded beside the held output (its output %0d cycles after the one of job %0d)",
          k + 1,
          next_output - held_done,
          k
          ));
  end
  mem.set_stalls(1'b0);
  fw.nbl_drain();
`ifndef NBL_GATE
  hits = dut.u_host.u_jobs.dispatch_beside_output_hits;
  note($sformatf(
       "dispatch_beside_output counted %0d in %0d rounds (at least %0d required)",
       hits,
       DISPATCH_ROUNDS,
       DISPATCH_HITS_MIN
       ));
  check(hits >= DISPATCH_HITS_MIN, $sformatf(
        "%0d dispatches to the empty core while the other core wrote its output, at least %0d",
        hits,
        DISPATCH_HITS_MIN
        ));
`endif
  fw.end_checks();
endtask

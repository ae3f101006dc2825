// Tests

// Options
string cases_dir = "dv/tests/cases";
string work_dir = "build/top/cases";
string replay_dir = "";
int unsigned frames_limit = 0;
int unsigned frames_first = 0;
int unsigned predicted_cycles = 0;
int unsigned predicted_g64_cycles = 0;
bit stalls = 1'b1;

task automatic read_options();
  void'($value$plusargs("CASES=%s", cases_dir));
  void'($value$plusargs("WORK=%s", work_dir));
  void'($value$plusargs("CASE=%s", replay_dir));
  void'($value$plusargs("FRAMES=%d", frames_limit));
  void'($value$plusargs("FIRST=%d", frames_first));
  void'($value$plusargs("PREDICTED=%d", predicted_cycles));
  void'($value$plusargs("PREDICTED_G64=%d", predicted_g64_cycles));
  if ($test$plusargs("NO_STALLS")) stalls = 1'b0;
  mem.set_stalls(stalls);
endtask

function automatic int committed(string name);
  return sb.load_case({cases_dir, "/", name});
endfunction

function automatic int generated(string name);
  return sb.load_case({work_dir, "/", name});
endfunction

function automatic bit case_fits(int c);
  if (c < 0) return 1'b0;
  if (sb.cases[c].nm != NM) begin
    check(1'b0, $sformatf(
          "case %s is for NM %0d, the build has NM %0d", sb.cases[c].dir, sb.cases[c].nm, NM));
    return 1'b0;
  end
  return 1'b1;
endfunction

// Jobs of a case, at most a number of them
function automatic void case_jobs(int c, int unsigned limit, ref int unsigned jobs[$],
                                  ref int unsigned slots[$], input int unsigned slot);
  for (int unsigned j = 0; j < sb.cases[c].jobs && (limit == 0 || j < limit); j++) begin
    jobs.push_back(sb.job_of(c, j));
    slots.push_back(slot);
  end
endfunction

// Interrupt line against INT_STATUS and INT_ENABLE
task automatic check_interrupt(input int c, input int unsigned index = 0);
  expect_t entry;
  logic [31:0] value;
  longint unsigned high_before;
  int unsigned waited;
  bit reached;
  note("interrupt with INT_ENABLE clear, then set");
  fw.reg_write(REG_INT_ENABLE, 0);
  high_before = irq_high_cycles;
  entry = sb.prepare_job(sb.job_of(c, index), 2);
  fw.launch(entry);
  waited = 0;
  while (mem.store.read_byte(
      CQ_ADDR + 32'(16 * cq_head) + 8
  ) != 8'(cq_phase) && waited < 200000) begin
    repeat (100) @(posedge clk);
    waited += 100;
  end
  // Wait for the write response too, because the record is in memory as soon as its beat is
  // taken and the block counts the completion only on the response
  fw.wait_register(REG_INT_STATUS, INT_COMPLETION, INT_COMPLETION, 40, reached);
  check(irq_high_cycles == high_before, "irq stays low while INT_ENABLE is 0");
  fw.reg_read(REG_INT_STATUS, value);
  check(reached && value[0] == 1'b1, $sformatf(
        "INT_STATUS.COMPLETION set after a record (%h)", value));
  fw.reg_write(REG_INT_ENABLE, INT_COMPLETION);
  repeat (3) @(posedge clk);
  check(irq == 1'b1, "irq rises once COMPLETION is enabled");
  fw.reg_write(REG_INT_STATUS, INT_COMPLETION);
  repeat (3) @(posedge clk);
  check(irq == 1'b0, "irq falls once COMPLETION is cleared");
  fw.reg_write(REG_INT_ENABLE, int_enable);
  fw.nbl_drain();
endtask

// Replay model frames on the default code, or frames FIRST on of the case given with CASE
task automatic test_awgn_decode();
  int c;
  int unsigned jobs[$];
  int unsigned slots[$];
  int unsigned last;
  string names[$];
  fw.nbl_init();
  if (replay_dir != "") begin
    c = sb.load_case(replay_dir);
    if (!case_fits(c)) return;
    if (frames_first >= sb.cases[c].jobs) begin
      check(1'b0, $sformatf(
            "FIRST=%0d, but %s holds %0d frames", frames_first, replay_dir, sb.cases[c].jobs));
      return;
    end
    fw.load_case_code(c, 2);

    // Decode the first frame in the interrupt check and queue the others
    last = sb.cases[c].jobs;
    if (frames_limit != 0 && frames_first + frames_limit < last) last = frames_first + frames_limit;
    check_interrupt(c, frames_first);
    for (int unsigned j = frames_first + 1; j < last; j++) begin
      jobs.push_back(sb.job_of(c, j));
      slots.push_back(2);
    end
  end else begin
    // Take one frame per point unless FRAMES asks for more; the interrupt check decodes the first
    names = '{"awgn_g64_r56_3p0", "awgn_g64_r56_3p5", "awgn_g64_r56_4p0"};
    foreach (names[i]) begin
      c = committed(names[i]);
      if (!case_fits(c)) return;
      if (i == 0) begin
        fw.load_case_code(c, 2);
        check_interrupt(c);
      end
      case_jobs(c, frames_limit == 0 ? 1 : frames_limit, jobs, slots, 2);
      if (i == 0) begin
        jobs.delete(0);
        slots.delete(0);
      end
    end
  end
  note($sformatf("%0d more frames, up to 3 in flight, half with HARQ write-back", jobs.size()));
  fw.run_jobs(jobs, slots, 3, 1'b1);
  fw.end_checks();
endtask

// Queue jobs at once and check that staging overlapped the previous decode
task automatic test_back_to_back();
  int c;
  int unsigned count;
  expect_t batch[$];
  fw.nbl_init();
  c = committed("awgn_g64_r56_3p5");
  if (!case_fits(c)) return;
  fw.load_case_code(c, 0);
  count = frames_limit == 0 ? 3 : frames_limit;
  mem.read_latency_min = 100;
  mem.read_latency_max = 300;
  note($sformatf("%0d jobs behind one doorbell, read latency 100 to 300 cycles", count));
  for (int unsigned j = 0; j < count; j++) batch.push_back(sb.prepare_job(sb.job_of(c, j), 0));
  foreach (batch[j]) fw.launch(batch[j], j == count - 1);
  fw.nbl_drain();
  for (int unsigned j = 0; j + 1 < count; j++) begin
    longint staged_done;
    longint output_start;
    longint staged_start;
    staged_start =
        mem.store.first_read(batch[j+1].in_addr, batch[j+1].in_addr + batch[j+1].in_bytes - 1);
    staged_done =
        mem.store.last_read_done(batch[j+1].in_addr, batch[j+1].in_addr + batch[j+1].in_bytes - 1);
    output_start =
        mem.store.first_write(batch[j].out_addr, batch[j].out_addr + batch[j].out_bytes - 1);
    note($sformatf(
         "job %0d LLRs read in cycles %0d to %0d, job %0d output from cycle %0d",
         j + 1,
         staged_start,
         staged_done,
         j,
         output_start
         ));
    check(staged_done > 0 && output_start > 0 && staged_done < output_start, $sformatf(
          "job %0d staged during the decode of job %0d", j + 1, j));
  end
  fw.end_checks();
endtask

// GF(16), GF(32) and GF(64) codes in all four slots at once
task automatic test_small_codes();
  string names[$];
  int unsigned jobs[$];
  int unsigned slots[$];
  int unsigned order[$];
  fw.nbl_init();
  if (PMAX == 8) names = fields256_cases();
  else if (NM == 8) names = '{"nm8_g64_z21", "nm8_g16_z15"};
  else if (NM == 12) names = '{"nm12_g32_z31"};
  else if (PMAX == 5)
    names = '{
        "core_g16_z15",
        "core_g32_z31",
        "core_g16_z8_r1",
        "core_g32_z8_r2",
        "tie_g16_z8_r1",
        "short_g32_z31",
        "tie_g32_z8_r2",
        "core_g32_r8"
    };
  else
    names = '{
        "core_g16_z15",
        "core_g32_z31",
        "core_g64_z21",
        "core_g16_z8_r1",
        "core_g64_z8_r1",
        "core_g32_z8_r2",
        "core_g64_z8_r2",
        "tie_g64_z21",
        "tie_g16_z8_r1",
        "tie_g32_z8_r2",
        "et1_g64_z21",
        "et1_g64_z8_r1",
        "punct_g64_z21",
        "short_g32_z31",
        "core_g32_r8",
        "core_g16_c32"
    };
  for (int unsigned round = 0; round * 4 < names.size(); round++) begin
    int c[4];
    jobs.delete();
    slots.delete();
    for (int unsigned s = 0; s < 4 && round * 4 + s < names.size(); s++) begin
      c[s] = committed(names[round*4+s]);
      if (!case_fits(c[s])) return;
      fw.load_case_code(c[s], s);

      // Take the first and the last job of a case, which differ in max_iter or layout, unless FRAMES is set
      if (frames_limit != 0) begin
        case_jobs(c[s], frames_limit, jobs, slots, s);
      end else begin
        jobs.push_back(sb.job_of(c[s], 0));
        slots.push_back(s);
        if (sb.cases[c[s]].jobs > 1) begin
          jobs.push_back(sb.job_of(c[s], sb.cases[c[s]].jobs - 1));
          slots.push_back(s);
        end
      end
    end

    // Interleave the slots in a random order
    order.delete();
    foreach (jobs[i]) order.push_back(i);
    order.shuffle();
    begin
      int unsigned mixed_jobs [$];
      int unsigned mixed_slots[$];
      foreach (order[i]) begin
        mixed_jobs.push_back(jobs[order[i]]);
        mixed_slots.push_back(slots[order[i]]);
      end
      note($sformatf("round %0d: %0d jobs over 4 slots", round, mixed_jobs.size()));
      fw.run_jobs(mixed_jobs, mixed_slots, 4, 1'b1);
    end
  end
  fw.end_checks();
endtask

// ENCODE against the model, then the codewords decoded in loopback
task automatic test_encode();
  string names[$];
  fw.nbl_init();
  names = '{"enc_g16_z8_r1", "enc_small", "enc_g64_r56"};
  if (PMAX == 5) names = '{"enc_g16_z8_r1", "enc_small"};
  encode_cases(names);
  fw.end_checks();
endtask

// Encode the jobs of each case, then decode the codewords that the block wrote
task automatic encode_cases(input string names[$], input bit use_harq = 1'b0);
  foreach (names[n]) begin
    int c;
    int loop;
    int unsigned jobs[$];
    int unsigned slots[$];
    int unsigned first;
    int unsigned loop_index;
    c = committed(names[n]);
    loop = generated({"loop_", names[n]});
    if (!case_fits(c) || !case_fits(loop)) return;
    fw.load_case_code(c, n % 4);
    case_jobs(c, 0, jobs, slots, n % 4);
    first = sb.finished.size();
    note($sformatf("%s: %0d jobs", names[n], jobs.size()));
    fw.run_jobs(jobs, slots, 3, use_harq);

    // Decode each codeword as the block wrote it
    loop_index = 0;
    for (int unsigned f = first; f < sb.finished.size(); f++) begin
      expect_t encoded;
      expect_t decode;
      int unsigned bad;
      int unsigned p;
      encoded = sb.finished[f];
      if (encoded.op != ENCODE) continue;
      decode = sb.prepare_job(sb.job_of(loop, loop_index), n % 4);
      p = sb.cases[c].p;
      bad = 0;
      for (int unsigned s = 0; s < encoded.out_bytes; s++) begin
        byte unsigned symbol;
        symbol = mem.store.read_byte(encoded.out_addr + s);
        for (int unsigned b = 0; b < p; b++) begin
          byte unsigned want;
          want = symbol[b] ? 8'(-20) : 8'(20);
          if (sb.llr_pool[sb.job_llr_at[decode.job]+s*p+b][5:0] != want[5:0]) bad++;
        end
      end
      check(
          bad == 0 && decode.in_bytes == encoded.out_bytes * p && decode.punct_cols == encoded.punct_cols &&
              decode.short_syms == encoded.short_syms,
          $sformatf(
          "loopback LLRs from codeword %0d match the model's (%0d differ)", loop_index, bad));
      fw.launch(decode);
      loop_index++;
    end
    fw.nbl_drain();
  end
endtask

// DECODE, ENCODE, DECODE: order kept and the second decode staged during the first
task automatic test_dec_enc_dec();
  int decodes;
  int quick;
  int encodes;
  expect_t batch[$];
  longint first_output;
  longint second_staged;
  longint encode_written;
  fw.nbl_init();
  decodes = committed("awgn_g64_r56_3p5");
  quick   = committed("et1_hi_g64_r56");
  encodes = committed("enc_g64_r56");
  if (!case_fits(decodes) || !case_fits(quick) || !case_fits(encodes)) return;
  check(same_code(decodes, encodes) && same_code(decodes, quick), "all three cases share the code");
  fw.load_case_code(decodes, 1);

  // A ten-iteration decode first, so the encode and the next staging fall inside it
  batch.push_back(sb.prepare_job(sb.job_of(decodes, 0), 1));
  batch.push_back(sb.prepare_job(sb.job_of(encodes, 0), 1));
  batch.push_back(sb.prepare_job(sb.job_of(quick, 0), 1));
  batch.push_back(sb.prepare_job(sb.job_of(encodes, 1), 1));
  batch.push_back(sb.prepare_job(sb.job_of(quick, 1), 1));
  foreach (batch[j]) fw.launch(batch[j], j == batch.size() - 1);
  fw.nbl_drain();
  first_output =
      mem.store.first_write(batch[0].out_addr, batch[0].out_addr + batch[0].out_bytes - 1);
  second_staged =
      mem.store.last_read_done(batch[2].in_addr, batch[2].in_addr + batch[2].in_bytes - 1);
  encode_written =
      mem.store.last_write(batch[1].out_addr, batch[1].out_addr + batch[1].out_bytes - 1);
  note($sformatf(
       "first decode output from cycle %0d, encode written by %0d, second decode staged by %0d",
       first_output,
       encode_written,
       second_staged
       ));
  check(encode_written > 0 && encode_written < first_output,
        "the encode ran during the first decode");
  check(second_staged > 0 && second_staged < first_output,
        "the second decode staged during the first decode");
  fw.end_checks();
endtask

// Check that two cases carry the same code
function automatic bit same_code(int first, int second);
  if (sb.cases[first].geom != sb.cases[second].geom ||
      sb.cases[first].table_count != sb.cases[second].table_count)
    return 1'b0;
  for (int unsigned i = 0; i < sb.cases[first].table_count; i++)
  if (sb.table_words[sb.cases[first].table_at+i] != sb.table_words[sb.cases[second].table_at+i])
    return 1'b0;
  return 1'b1;
endfunction

// Commit into a slot whose jobs wait unfetched behind a full job table
task automatic test_commit_behind_full();
  int long_case;
  int old_case;
  int new_case;
  expect_t batch[$];
  logic [31:0] entries[$];
  logic [31:0] load_status;
  logic [31:0] value;
  logic [31:0] geom_before;
  bit reached;
  fw.nbl_init();

  // Default-code frames that end OK after two iterations; the new code is GF(32)
  long_case = committed("et1_hi_g64_r56");
  old_case  = long_case;
  new_case  = committed("core_g32_z31");
  if (!case_fits(long_case) || !case_fits(new_case)) return;
  fw.load_case_code(long_case, 1);
  fw.load_case_code(old_case, 2);
  fw.reg_read(REG_SLOT_GEOM + 12'd8, geom_before);
  for (int unsigned j = 0; j < JOB_TABLE_DEPTH; j++)
    batch.push_back(sb.prepare_job(sb.job_of(long_case, j % sb.cases[long_case].jobs), 1));
  for (int unsigned j = 0; j < 2; j++)
    batch.push_back(sb.prepare_job(sb.job_of(old_case, j % sb.cases[old_case].jobs), 2));
  foreach (batch[j]) fw.launch(batch[j], j == batch.size() - 1);
  fw.wait_register(REG_STATUS, 32'hF00, 32'(JOB_TABLE_DEPTH) << 8, 2000, reached);
  check(reached, $sformatf("job table fills with %0d jobs", JOB_TABLE_DEPTH));
  fw.reg_read(REG_SQ_HEAD, value);
  check(value == 32'(JOB_TABLE_DEPTH), $sformatf(
        "two descriptors wait unfetched (SQ_HEAD %0d)", value));

  // Commit a different code into slot 2
  for (int unsigned i = 0; i < sb.cases[new_case].table_count; i++)
    entries.push_back(sb.table_words[sb.cases[new_case].table_at+i]);
  note("commit into slot 2 behind the full job table");
  fw.nbl_load_table(2, sb.cases[new_case].geom, entries, entries.size(), load_status);
  check(load_busy_reads > 0, $sformatf("LOAD_STATUS read BUSY %0d times first", load_busy_reads));
  check(load_status[1:0] == LOAD_BAD && load_status[7:4] == 1 && load_status[9:8] == 2, $sformatf(
        "commit refused with SLOT_IN_USE (LOAD_STATUS %h)", load_status));
  fw.reg_read(REG_SLOT_GEOM + 12'd8, value);
  check(value == geom_before, $sformatf("slot 2 keeps its code (%h, was %h)", value, geom_before));
  fw.nbl_drain();

  // Once nothing uses the slot the same commit succeeds
  fw.nbl_load_table(2, sb.cases[new_case].geom, entries, entries.size(), load_status);
  check(load_status[1:0] == LOAD_OK, $sformatf(
        "commit succeeds once slot 2 is free (LOAD_STATUS %h)", load_status));
  fw.reg_read(REG_INT_STATUS, value);
  fw.reg_write(REG_INT_STATUS, INT_LOAD);
  fw.launch(sb.prepare_job(sb.job_of(new_case, 0), 2));
  fw.nbl_drain();
  fw.end_checks();
endtask

// Commit into a slot whose only queued job retires before the commit reaches its fetch point
task automatic test_commit_after_leave();
  int encodes;
  int decodes;
  int new_case;
  int unsigned depth;
  expect_t batch[$];
  logic [31:0] entries[$];
  logic [31:0] value;
  logic [31:0] head;
  logic [31:0] load_status;
  logic [31:0] geom_before;
  logic [31:0] last_descriptor;
  longint encode_done;
  longint last_fetch;
  fw.nbl_init();
  encodes  = committed("enc_g16_z8_r1");
  decodes  = committed("iter12_g32_z10_r1");
  new_case = committed("core_g64_z21");
  if (!case_fits(encodes) || !case_fits(decodes) || !case_fits(new_case)) return;
  fw.load_case_code(encodes, 0);
  fw.load_case_code(decodes, 1);
  fw.reg_read(REG_SLOT_GEOM, geom_before);
  fw.reg_read(REG_CONFIG, value);
  depth = value[31:24];
  check(depth > 0 && depth + 1 < sq_size, $sformatf("CONFIG.JOBS reads %0d", depth));
  if (depth == 0 || depth + 1 >= sq_size) return;

  // Queue one ENCODE on slot 0 and a table's worth of DECODEs on slot 1 with fetching stopped
  fw.reg_write(REG_CTRL, 0);
  batch.push_back(sb.prepare_job(sb.job_of(encodes, 0), 0));
  for (int unsigned j = 0; j < depth; j++)
    batch.push_back(sb.prepare_job(sb.job_of(decodes, j % sb.cases[decodes].jobs), 1));
  note($sformatf(
       "one ENCODE on slot 0 and %0d DECODEs on slot 1 queued with CTRL.ENABLE at 0", depth));
  foreach (batch[j]) fw.launch(batch[j], j == batch.size() - 1);

  // Commit another code into slot 0 while its ENCODE waits unfetched
  for (int unsigned i = 0; i < sb.cases[new_case].table_count; i++)
    entries.push_back(sb.table_words[sb.cases[new_case].table_at+i]);
  note($sformatf("commit of %s into slot 0", sb.cases[new_case].dir));
  fw.nbl_commit_table(0, sb.cases[new_case].geom, entries, entries.size());
  repeat (200) @(posedge clk);
  fw.reg_read(REG_LOAD_STATUS, load_status);
  fw.reg_read(REG_SQ_HEAD, head);
  check(load_status[1:0] == LOAD_BUSY && head == 0, $sformatf(
        "LOAD_STATUS reads BUSY while nothing is fetched (%h, SQ_HEAD %0d)", load_status, head));

  // Enable fetching, so the last DECODE enters the table only once the ENCODE has retired
  note("fetching enabled");
  fw.reg_write(REG_CTRL, 1);
  fw.nbl_load_wait(load_status);
  note($sformatf("LOAD_STATUS %h after %0d BUSY reads", load_status, load_busy_reads));
  check(load_status == 32'h0000_0013, $sformatf(
        "commit refused with BAD_CODE, SLOT_IN_USE, slot 0 (LOAD_STATUS %h, expected 00000013)",
        load_status
        ));
  fw.reg_read(REG_SLOT_GEOM, value);
  check(value == geom_before, $sformatf("slot 0 keeps its code (%h, was %h)", value, geom_before));
  fw.nbl_drain();

  // Confirm that the ENCODE's record came before the fetch of the last descriptor
  last_descriptor = SQ_ADDR + 32'(32 * depth);
  last_fetch = mem.store.last_read_done(last_descriptor, last_descriptor + 31);
  encode_done = sb.finished[sb.finished.size()-batch.size()].done_cycle;
  note($sformatf(
       "ENCODE record written in cycle %0d, last descriptor fetched in cycle %0d",
       encode_done,
       last_fetch
       ));
  check(encode_done > 0 && last_fetch > encode_done,
        "the last DECODE entered the job table after the ENCODE retired");

  // A later ENCODE on slot 0 still uses the old code
  note("ENCODE on slot 0 after the refused commit");
  fw.launch(sb.prepare_job(sb.job_of(encodes, 1), 0));
  fw.nbl_drain();
  fw.end_checks();
endtask

// SLVERR in the middle of an LLR fetch with jobs queued, DECERR at the start of another
task automatic test_axi_err_llr(input string long_name = "awgn_g64_r56_3p5",
                                input string quick_name = "et1_hi_g64_r56");
  int c;
  expect_t batch[$];
  logic [31:0] error_at;
  longint error_done;
  int quick;
  fw.nbl_init();
  c = committed(long_name);
  quick = committed(quick_name);
  if (!case_fits(c) || !case_fits(quick)) return;
  check(same_code(c, quick), "the frames of both cases use one code");
  fw.load_case_code(c, 0);

  // Job 0 decodes ten iterations while job 1 stages; jobs 2 and 3 wait behind
  batch.push_back(sb.prepare_job(sb.job_of(c, 0), 0));
  batch.push_back(sb.prepare_job(sb.job_of(c, 1), 0, 1'b1));
  batch.push_back(sb.prepare_job(sb.job_of(quick, 0), 0));
  batch.push_back(sb.prepare_job(sb.job_of(quick, 1), 0));
  error_at = (batch[1].in_addr & ~32'hF) + 32'(16 * 300);
  mem.store.add_fault(error_at, error_at, RESP_SLVERR, 1'b0);
  mem.store.add_fault(batch[3].in_addr + 32, batch[3].in_addr + 32, RESP_DECERR, 1'b0);
  batch[1].status = AXI_ERR;
  batch[3].status = AXI_ERR;
  note($sformatf(
       "SLVERR at beat 300 of job 1's LLR buffer (%h), DECERR at beat 2 of job 3's", error_at));
  foreach (batch[j]) fw.launch(batch[j], j == batch.size() - 1);
  fw.nbl_drain();
  error_done = mem.store.last_read_done(error_at, error_at);
  check(error_done > 0 && error_done < mem.store.first_write(
        batch[0].out_addr, batch[0].out_addr + batch[0].out_bytes - 1), $sformatf(
        "the error came at cycle %0d, while job 0 decoded", error_done));
  check(mem.store.count_writes(batch[1].out_addr, batch[1].out_addr + batch[1].out_bytes - 1) == 0,
        "the failed job writes no output");
  check(mem.store.count_writes(batch[3].out_addr, batch[3].out_addr + batch[3].out_bytes - 1) == 0,
        "the second failed job writes no output");
  check(mem.store.last_read_done(batch[1].in_addr, batch[1].in_addr + batch[1].in_bytes - 1
        ) <= error_done + 2000, "the failed job stops reading its LLRs");
  mem.store.clear_faults();
  fw.end_checks();
endtask

// Whether SLVERR was sent for an address: on its R beat, or on the B of the write burst that holds it
function automatic bit fault_answered(logic [31:0] addr, bit on_write);
  foreach (mem.store.events[i]) begin
    nbl_bfm_pkg::log_t entry;
    entry = mem.store.events[i];
    if (!on_write && entry.kind == nbl_bfm_pkg::EVENT_R_ERROR && entry.resp == RESP_SLVERR &&
        entry.low <= addr && addr <= entry.high)
      return 1'b1;
    if (on_write && entry.kind == nbl_bfm_pkg::EVENT_AW && entry.resp == RESP_SLVERR &&
        entry.low <= addr && addr <= entry.high &&
        errors_sent(
            nbl_bfm_pkg::EVENT_B_ERROR, RESP_SLVERR, entry.low, entry.low + 15
        ) > 0)
      return 1'b1;
  end
  return 1'b0;
endfunction

// Combining decodes that fail at points across their staging, each followed by a decode of another code
task automatic test_axi_err_stage_next();
  int attempts;
  int decodes;
  int unsigned first_attempt;
  int unsigned round;
  string kinds[3];
  int unsigned points[4];
  fw.nbl_init();
  attempts = committed("harq_g64_z9_r1");
  decodes  = committed("et1_hi_g32_z10_r1");
  if (!case_fits(attempts) || !case_fits(decodes)) return;
  first_attempt = sb.job_of(attempts, 0);
  if (sb.job_harq_out_at[first_attempt] < 0) begin
    check(1'b0, "harq_g64_z9_r1 holds no HARQ write-back of its first attempt");
    return;
  end
  fw.load_case_code(attempts, 0);
  fw.load_case_code(decodes, 1);
  mem.set_stalls(1'b0);

  // Fail the LLR read, the HARQ read or the HARQ write-back at a beat of the buffer. The first point of each
  // kind is the second beat of a read and the first write-back burst, the others spread over the buffer.
  kinds  = '{"LLR read", "HARQ read", "HARQ write-back"};
  points = '{1, 5, 9, 13};
  round  = 0;
  foreach (points[point]) begin
    for (int unsigned kind = 0; kind < 3; kind++) begin
      expect_t failed;
      expect_t next;
      int unsigned beat;
      logic [31:0] fault_at;
      bit on_write;
      longint error_cycle;
      beat = kind == 2 && point == 0 ? 0 : points[point];
      on_write = kind == 2;

      // Give the combining attempt the write-back of the first attempt as its HARQ buffer
      failed = sb.prepare_job(sb.job_of(attempts, 1), 0, 1'b1);
      for (int unsigned i = 0; i < failed.harq_bytes; i++)
      mem.store.write_byte(failed.harq_addr + i,
                           sb.harq_out_pool[sb.job_harq_out_at[first_attempt]+i]);
      failed.status = AXI_ERR;
      next = sb.prepare_job(sb.job_of(decodes, round % sb.cases[decodes].jobs), 1);

      // Plant SLVERR on the beat, then queue both jobs behind one doorbell
      fault_at = (kind == 0 ? failed.in_addr : failed.harq_addr) + 32'(16 * beat);
      mem.store.add_fault(fault_at, fault_at, RESP_SLVERR, on_write);
      note($sformatf(
           "round %0d: SLVERR on beat %0d of the %s of a combining DECODE on slot 0",
           round,
           beat,
           kinds[kind]
           ));
      note($sformatf(
           "round %0d: LLR at %h, HARQ at %h, then a DECODE on slot 1 with LLRs at %h",
           round,
           failed.in_addr,
           failed.harq_addr,
           next.in_addr
           ));
      fw.launch(failed, 1'b0);
      fw.launch(next);
      fw.nbl_drain();
      mem.store.clear_faults();

      // Check that the planted error was answered
      check(fault_answered(fault_at, on_write), $sformatf(
            "round %0d: SLVERR on beat %0d of the %s was answered", round, beat, kinds[kind]));
      error_cycle = first_error_taken(failed, 0);
      note($sformatf(
           "round %0d: error taken in cycle %0d, next LLR read from cycle %0d",
           round,
           error_cycle,
           mem.store.first_read(
               next.in_addr, next.in_addr + next.in_bytes - 1
           )
           ));
      round++;
    end
  end
  mem.set_stalls(stalls);
  fw.end_checks();
endtask

// Error on the B response of an output write, and on a HARQ write-back
task automatic test_axi_err_out();
  int c;
  expect_t batch[$];
  fw.nbl_init();
  c = committed("et1_hi_g64_r56");
  if (!case_fits(c)) return;
  fw.load_case_code(c, 3);
  for (int unsigned j = 0; j < 4; j++)
    batch.push_back(sb.prepare_job(sb.job_of(c, j % sb.cases[c].jobs), 3, j == 2));
  mem.store.add_fault(batch[0].out_addr + 100, batch[0].out_addr + 100, RESP_SLVERR, 1'b1);
  mem.store.add_fault(batch[2].harq_addr + 500, batch[2].harq_addr + 500, RESP_DECERR, 1'b1);
  batch[0].status = AXI_ERR;
  batch[2].status = AXI_ERR;
  note("SLVERR on an output write of job 0, DECERR on a HARQ write-back of job 2");
  foreach (batch[j]) fw.launch(batch[j], j == batch.size() - 1);
  fw.nbl_drain();
  mem.store.clear_faults();
  fw.end_checks();
endtask

// Errors while write bursts are open: every accepted AW still gets all its W beats
task automatic test_axi_err_aw();
  int c;
  int tiny;
  expect_t batch[$];
  longint unsigned early;
  fw.nbl_init();
  c = committed("awgn_g64_r56_3p5");
  tiny = committed("core_g64_z21");
  if (!case_fits(c) || !case_fits(tiny)) return;
  fw.load_case_code(c, 0);
  fw.load_case_code(tiny, 1);

  // Take every AW at once but W beats slowly, and answer late, so bursts stay open between AW and W
  mem.aw_ready_pct = 100;
  mem.w_ready_pct = 10;
  mem.write_latency_min = 60;
  mem.write_latency_max = 200;
  batch.push_back(sb.prepare_job(sb.job_of(c, 0), 0, 1'b1));
  batch.push_back(sb.prepare_job(sb.job_of(c, 1), 0, 1'b1));
  batch.push_back(sb.prepare_job(sb.job_of(tiny, 0), 1, 1'b1));
  batch.push_back(sb.prepare_job(sb.job_of(tiny, 1), 1));
  mem.store.add_fault(batch[0].harq_addr, batch[0].harq_addr, RESP_SLVERR, 1'b1);
  mem.store.add_fault(batch[1].in_addr + batch[1].in_bytes - 200,
                      batch[1].in_addr + batch[1].in_bytes - 200, RESP_SLVERR, 1'b0);
  mem.store.add_fault(batch[2].out_addr, batch[2].out_addr, RESP_SLVERR, 1'b1);
  batch[0].status = AXI_ERR;
  batch[1].status = AXI_ERR;
  batch[2].status = AXI_ERR;
  note(
      "errors on the first HARQ burst, late in an LLR fetch with HARQ write-back open, and on the first output burst");
  early = protocol.zero_strobe_beats;
  foreach (batch[j]) fw.launch(batch[j], j == batch.size() - 1);
  fw.nbl_drain();
  mem.set_stalls(stalls);
  mem.store.clear_faults();
  note($sformatf("%0d write beats with WSTRB clear", protocol.zero_strobe_beats - early));
  check(mem.errors_with_writes_open > 0, $sformatf(
        "%0d errors answered while write bursts waited for beats", mem.errors_with_writes_open));
  fw.end_checks();
endtask

// Reset of the block and its bus models in mid-traffic
task automatic test_reset_mid(input string long_name = "awgn_g64_r56_3p5",
                              input string quick_name = "et1_hi_g64_r56");
  int c;
  expect_t batch[$];
  logic [31:0] value;
  logic [1:0] resp;
  logic [31:0] read_data;
  logic [1:0] read_resp;
  bit read_aborted;
  bit write_aborted;
  logic [31:0] unused;
  logic [11:0] addresses[15];
  longint unsigned staged_start;
  int unsigned open_reads;
  int unsigned open_writes;
  int quick;
  fw.nbl_init();
  c = committed(long_name);
  quick = committed(quick_name);
  if (!case_fits(c) || !case_fits(quick)) return;
  check(same_code(c, quick), "both cases use one code");
  fw.load_case_code(c, 1);
  for (int unsigned j = 0; j < 3; j++) batch.push_back(sb.prepare_job(sb.job_of(c, j), 1, 1'b1));
  foreach (batch[j]) fw.launch(batch[j], j == batch.size() - 1);

  // Wait until job 1 stages while job 0 decodes, ideally with reads and a write open
  staged_start = cycle;
  while (cycle - staged_start < 30000 && !(mem.store.count_reads(
      batch[1].in_addr, batch[1].in_addr + 16
  ) > 0 && mem.open_transfers() > mem.open_writes() && mem.open_writes() > 0))
    @(posedge clk);
  while (cycle - staged_start < 60000 && mem.open_transfers() == 0) @(posedge clk);
  open_reads  = mem.open_transfers() - mem.open_writes();
  open_writes = mem.open_writes();
  note($sformatf("reset with %0d reads and %0d writes open", open_reads, open_writes));
  check(mem.store.count_reads(batch[1].in_addr, batch[1].in_addr + batch[1].in_bytes - 1
        ) > 0 && open_reads + open_writes > 0, $sformatf(
        "traffic open when reset comes (%0d reads, %0d writes)", open_reads, open_writes));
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

  // Access in the first cycle after reset ends
  lite.start_delay_max = 0;
  fork
    lite.access(1'b0, REG_ID, 32'h0, read_data, read_resp, read_aborted);
    begin
      @(posedge clk);
      @(negedge clk);
      check(lite_req.ar_valid, "register read presented in the first cycle after reset");
    end
  join
  lite.start_delay_max = 3;
  check(!read_aborted && read_resp == RESP_OKAY && read_data == ID_VALUE, $sformatf(
        "first read after reset returns ID (%h, resp %0d)", read_data, read_resp));
  lite.access(1'b1, REG_INT_ENABLE, 32'h5, unused, resp, write_aborted);
  fw.reg_read(REG_INT_ENABLE, value);
  check(!write_aborted && resp == RESP_OKAY && value == 32'h5,
        "register write right after reset takes effect");
  fw.reg_write(REG_INT_ENABLE, 0);

  // Reset values
  fw.reg_read(REG_STATUS, value);
  check(value == 32'h1, $sformatf("STATUS after reset reads %h", value));
  fw.reg_read(REG_CQ_TAIL, value);
  check(value == 32'h10000, $sformatf("CQ_TAIL after reset reads %h", value));
  fw.reg_read(REG_LOAD_STATUS, value);
  check(value == 0, $sformatf("LOAD_STATUS after reset reads %h", value));
  for (int unsigned s = 0; s < 4; s++) begin
    fw.reg_read(REG_SLOT_GEOM + 12'(4 * s), value);
    check(value == 0, $sformatf("SLOT_GEOM[%0d] after reset reads %h", s, value));
  end
  addresses = '{
      REG_CTRL,
      REG_INT_STATUS,
      REG_ERR_STATUS,
      REG_ERR_POSITION,
      REG_SQ_BASE,
      REG_SQ_SIZE,
      REG_SQ_TAIL,
      REG_SQ_HEAD,
      REG_CQ_BASE,
      REG_CQ_SIZE,
      REG_CQ_HEAD,
      REG_CODE_GEOM,
      REG_CODE_ENTRIES,
      REG_CODE_INDEX,
      REG_CODE_DATA
  };
  foreach (addresses[r]) begin
    fw.reg_read(addresses[r], value);
    check(value == 0, $sformatf("register %h after reset reads %h", addresses[r], value));
  end

  // A new job completes correctly
  fw.nbl_init();
  fw.load_case_code(c, 1);
  fw.launch(sb.prepare_job(sb.job_of(quick, 0), 1, 1'b1));
  fw.nbl_drain();
  fw.end_checks();
endtask

// SLVERR and DECERR on completion writes: retire stops until firmware clears the error
task automatic test_cpl_err();
  int c;
  expect_t batch[$];
  logic [31:0] value;
  bit got;
  int unsigned tag;
  int unsigned status;
  int unsigned iterations;
  int unsigned changed;
  int unsigned count;
  fw.nbl_init();
  c = committed("core_g64_z21");
  if (!case_fits(c)) return;
  fw.load_case_code(c, 0);
  count = sb.cases[c].jobs;
  for (int unsigned j = 0; j < count; j++) batch.push_back(sb.prepare_job(sb.job_of(c, j), 0));
  mem.store.add_fault(CQ_ADDR + 32'(16 * 2), CQ_ADDR + 32'(16 * 2), RESP_SLVERR, 1'b1, 1);
  mem.store.add_fault(CQ_ADDR + 32'(16 * 5), CQ_ADDR + 32'(16 * 5), RESP_DECERR, 1'b1, 1);
  note("one-shot SLVERR on completion record 2 and DECERR on record 5");
  clear_errors = 1'b0;
  foreach (batch[j]) fw.launch(batch[j], j == batch.size() - 1);
  for (int unsigned round = 0; round < 2; round++) begin
    int unsigned failed_index;
    failed_index = round == 0 ? 2 : 5;

    // Take records until retire stops on the failed one
    while (cq_head < failed_index) begin
      fw.nbl_poll(got, tag, status, iterations, changed);
      if (!got) fw.idle_wait(200);
    end
    value = 0;
    for (int unsigned i = 0; i < 4000 && value == 0; i++) begin
      fw.reg_read(REG_ERR_STATUS, value);
      repeat (20) @(posedge clk);
    end
    check(value == ERR_COMPLETION, $sformatf(
          "ERR_STATUS reads %h after record %0d failed", value, failed_index));
    fw.reg_read(REG_ERR_POSITION, value);
    check(value[31:16] == failed_index, $sformatf("ERR_POSITION.CQ_INDEX reads %0d", value[31:16]));
    fw.reg_read(REG_INT_STATUS, value);
    check(value[1] == 1'b1, "INT_STATUS.ERROR set");
    fw.reg_read(REG_STATUS, value);
    check(value[1] == 1'b1, "STATUS.HALTED set");
    repeat (2000) @(posedge clk);
    fw.reg_read(REG_CQ_TAIL, value);
    check(value[15:0] == failed_index, $sformatf(
          "CQ_TAIL stays at %0d (%0d)", failed_index, value[15:0]));
    fw.nbl_poll(got, tag, status, iterations, changed);
    check(!got, "no record is written while the error is set");

    // Clear the error and let retire continue
    fw.reg_write(REG_INT_STATUS, INT_ERROR);
    fw.reg_write(REG_ERR_STATUS, ERR_COMPLETION);
    fw.reg_read(REG_STATUS, value);
    check(value[1] == 1'b0, "STATUS.HALTED clear after the error bit is cleared");
  end
  clear_errors = 1'b1;
  fw.nbl_drain();
  check(sb.finished.size() == count, $sformatf("%0d records, %0d jobs", sb.finished.size(), count));
  mem.store.clear_faults();
  fw.end_checks();
endtask

// Code load while the completion ring is full: the load task keeps consuming completions
task automatic test_load_cpl_full();
  int c;
  int other;
  expect_t batch[$];
  logic [31:0] entries[$];
  logic [31:0] load_status;
  logic [31:0] value;
  bit reached;
  fw.nbl_init(16, 4);
  c = committed("core_g64_z21");
  other = committed("core_g16_z15");
  if (!case_fits(c) || !case_fits(other)) return;
  fw.load_case_code(c, 0);
  // Three records fill the ring, a full job table waits behind it, and one descriptor more
  for (int unsigned j = 0; j < JOB_TABLE_DEPTH + 4; j++)
    batch.push_back(sb.prepare_job(sb.job_of(c, j % sb.cases[c].jobs), 0));
  foreach (batch[j]) fw.launch(batch[j], j == batch.size() - 1);

  fw.wait_register(REG_CQ_TAIL, 32'hFFFF, 32'h3, 4000, reached);
  check(reached, "completion ring full with three records");
  fw.wait_register(REG_STATUS, 32'hF00, 32'(JOB_TABLE_DEPTH) << 8, 4000, reached);
  check(reached, "job table full behind the full completion ring");
  fw.reg_read(REG_SQ_HEAD, value);
  check(value < JOB_TABLE_DEPTH + 4, $sformatf("descriptors wait unfetched (SQ_HEAD %0d)", value));
  for (int unsigned i = 0; i < sb.cases[other].table_count; i++)
    entries.push_back(sb.table_words[sb.cases[other].table_at+i]);
  note("load into slot 1 with the completion ring full");
  fw.nbl_load_table(1, sb.cases[other].geom, entries, entries.size(), load_status);
  check(load_busy_reads > 0, $sformatf("LOAD_STATUS read BUSY %0d times", load_busy_reads));
  check(load_status[1:0] == LOAD_OK && load_status[9:8] == 1, $sformatf(
        "load resolves OK (%h)", load_status));
  fw.launch(sb.prepare_job(sb.job_of(other, 0), 1));
  fw.nbl_drain();
  fw.end_checks();
endtask

task automatic test_bad_code();
  int c;
  int big;
  int encodes;
  expect_t entry;
  logic [31:0] base[$];
  logic [31:0] altered[$];
  logic [31:0] geom;
  logic [31:0] default_geom;
  byte unsigned descriptor[32];
  fw.nbl_init();
  c = committed("core_g64_z21");
  if (PMAX == 5) c = committed("core_g32_z31");
  big = committed("awgn_g64_r56_3p5");
  encodes = committed("enc_g16_z8_r1");
  if (!case_fits(c) || big < 0 || !case_fits(encodes)) return;
  fw.load_case_code(c, 1);
  for (int unsigned i = 0; i < sb.cases[c].table_count; i++)
    base.push_back(sb.table_words[sb.cases[c].table_at+i]);
  geom = sb.cases[c].geom;

  // Jobs on an empty slot and out-of-code fields, between good jobs
  note("descriptors refused with BAD_CODE between good jobs");
  fw.launch(sb.prepare_job(sb.job_of(c, 0), 1));
  entry = sb.prepare_job(sb.job_of(c, 1), 3);
  entry.status = BAD_CODE;
  fw.launch(entry);
  entry = sb.prepare_job(sb.job_of(encodes, 0), 3);
  entry.status = BAD_CODE;
  fw.launch(entry);
  entry = sb.prepare_job(sb.job_of(c, 1), 1);
  entry.punct_cols = sb.cases[c].cols - sb.cases[c].rows;
  entry.short_syms = 1;
  entry.status = BAD_CODE;
  fw.launch(entry);
  entry = sb.prepare_job(sb.job_of(c, 1), 1);
  entry.short_syms = sb.cases[c].k;
  entry.status = BAD_CODE;
  fw.launch(entry);
  entry = sb.prepare_job(sb.job_of(c, 1), 1);
  entry.max_iter = 0;
  entry.status = BAD_CODE;
  fw.launch(entry);
  entry = sb.prepare_job(sb.job_of(c, 1), 1);
  entry.combine = 1'b1;
  entry.harq_addr = 0;
  entry.status = BAD_CODE;
  fw.launch(entry);
  fw.launch(sb.prepare_job(sb.job_of(c, 3), 1));

  // An op that is neither DECODE nor ENCODE
  entry = sb.prepare_job(sb.job_of(c, 1), 1);
  entry.status = BAD_CODE;
  foreach (descriptor[b]) descriptor[b] = 8'h00;
  descriptor[0] = 8'd2;
  descriptor[1] = 8'h01;
  descriptor[2] = 8'd10;
  descriptor[4] = 8'(next_tag);
  descriptor[5] = 8'(next_tag >> 8);
  fw.put_word(descriptor, 8, entry.in_addr);
  fw.put_word(descriptor, 16, entry.out_addr);
  entry.tag = next_tag;
  next_tag++;
  sb.expected.push_back(entry);
  fw.submit_raw(descriptor);
  fw.launch(sb.prepare_job(sb.job_of(c, 4), 1));
  fw.nbl_drain();

  // Commits refused for their geometry
  note("commits refused for geometry and altered faults");
  fw.refused_commit("p above GF_PMAX", 1, {geom[31:3], 3'(PMAX + 1)}, base, base.size(), 2, 0,
                    1'b0);
  fw.refused_commit("p of 3", 1, {geom[31:3], 3'd3}, base, base.size(), 2, 0, 1'b0);
  fw.refused_commit("Z below LANES", 1, {geom[31:14], 6'(LANES - 1), geom[7:0]}, base, base.size(),
                    3, 0, 1'b0);
  fw.refused_commit("no block rows", 1, {geom[31:20], 4'd0, geom[15:0]}, base, base.size(), 4, 0,
                    1'b0);
  fw.refused_commit("nine block rows", 1, {geom[31:20], 4'd9, geom[15:0]}, base, base.size(), 4, 0,
                    1'b0);
  fw.refused_commit("33 block columns", 1, {2'b00, 6'd33, geom[23:0]}, base, base.size(), 4, 0,
                    1'b0);
  fw.refused_commit("rows not below cols", 1, {2'b00, 6'd8, 4'h0, 4'd8, geom[15:0]}, base,
                    base.size(), 4, 0, 1'b0);
  fw.refused_commit("N above 1512", 1, {2'b00, 6'd25, 4'h0, 4'd2, 2'b00, 6'd63, geom[7:0]}, base,
                    base.size(), 5, 0, 1'b0);
  fw.refused_commit("no entries", 1, geom, base, 0, 6, 0, 1'b0);
  fw.refused_commit("97 entries", 1, geom, base, 97, 6, 0, 1'b0);
  fw.refused_commit("320 check rows", 1, {2'b00, 6'd6, 4'h0, 4'd5, 2'b00, 6'd63, geom[7:0]}, base,
                    base.size(), 7, 0, 1'b0);
  default_geom = sb.cases[big].geom;
  fw.refused_commit("5824 edges", 1, default_geom, base, 91, 8, 0, 1'b0);

  // Commits refused entry by entry
  altered = base;
  altered[3][5:0] = 6'(sb.cases[c].z);
  fw.refused_commit("shift not below Z", 1, geom, altered, altered.size(), 9, 3, 1'b1);
  altered = base;
  altered[5][13:8] = 6'(sb.cases[c].q - 1);
  fw.refused_commit("exponent not below q-1", 1, geom, altered, altered.size(), 9, 5, 1'b1);
  altered = base;
  altered[2][20:16] = 5'(sb.cases[c].cols);
  fw.refused_commit("column not below cols", 1, geom, altered, altered.size(), 9, 2, 1'b1);
  altered = base;
  altered[altered.size()-1][26:24] = 3'(sb.cases[c].rows);
  fw.refused_commit("row not below rows", 1, geom, altered, altered.size(), 9, altered.size() - 1,
                    1'b1);
  altered = base;
  altered[1][20:16] = altered[0][20:16];
  fw.refused_commit("two entries in one column", 1, geom, altered, altered.size(), 11, 1, 1'b1);
  begin
    int unsigned first_of_row1;
    first_of_row1 = 0;
    while (base[first_of_row1][26:24] == 0) first_of_row1++;
    altered = base;
    altered[first_of_row1-1] = base[first_of_row1];
    altered[first_of_row1] = base[first_of_row1-1];
    fw.refused_commit("rows out of order", 1, geom, altered, altered.size(), 10, first_of_row1,
                      1'b1);
    altered = base;
    altered[0][20:16] = 5'(sb.cases[c].cols - 1);
    altered[0][5:0] = 6'd3;
    fw.refused_commit("entry above the diagonal in a parity column", 1, geom, altered,
                      altered.size(), 12, 0, 1'b1);
  end
  altered = base;
  altered[altered.size()-1][5:0] = 6'd4;
  fw.refused_commit("diagonal with a shift", 1, geom, altered, altered.size(), 12,
                    altered.size() - 1, 1'b1);
  altered = base;
  void'(altered.pop_back());
  fw.refused_commit("no diagonal in the last block row", 1, geom, altered, altered.size(), 13,
                    sb.cases[c].rows - 1, 1'b1);

  // The slot still decodes with its code
  fw.launch(sb.prepare_job(sb.job_of(c, 5), 1));
  fw.nbl_drain();
  fw.end_checks();
endtask

// Cycles per codeword without AXI stalls. A tolerance above 0 also bounds the distance from the model's prediction.
task automatic test_throughput(input string name, input int unsigned predicted,
                               input real tolerance = 0.0);
  int c;
  int unsigned count;
  int unsigned plain[$];
  expect_t batch[$];
  longint unsigned first_done;
  longint unsigned last_done;
  real per_codeword;
  mem.set_stalls(1'b0);
  lite.start_delay_max = 0;
  lite.skew_max = 0;
  lite.ready_pct = 100;
  fw.nbl_init();
  c = committed(name);
  if (!case_fits(c)) return;
  fw.load_case_code(c, 0);
  count = frames_limit == 0 ? 3 : frames_limit;
  if (count < 3) count = 3;

  // Take the plain ten-iteration decodes of the case in turn, again from the first when there are too few
  for (int unsigned j = 0; j < sb.cases[c].jobs; j++) begin
    logic [31:0] word;
    int unsigned shortened;
    word = sb.job_word[sb.job_of(c, j)];
    shortened = sb.job_short[sb.job_of(c, j)];
    if (word[0] == 1'b0 && !word[1] && word[15:8] == 10 && word[21:16] == 0 && shortened == 0)
      plain.push_back(j);
  end
  if (plain.size() == 0) begin
    check(1'b0, $sformatf("%s holds no ten-iteration decode without early termination", name));
    return;
  end
  for (int unsigned j = 0; j < count; j++) begin
    batch.push_back(sb.prepare_job(sb.job_of(c, plain[j%plain.size()]), 0));
    check(batch[j].max_iter == 10 && !batch[j].et,
          "throughput job runs 10 iterations without early termination");
  end
  foreach (batch[j]) fw.launch(batch[j], j == count - 1);
  fw.nbl_drain();
  first_done = sb.finished[sb.finished.size()-count+1].done_cycle;
  last_done = sb.finished[sb.finished.size()-1].done_cycle;
  per_codeword = real'(last_done - first_done) / real'(count - 2);
  $display(
      "throughput: first codeword done %0d cycles after submission",
      sb.finished[sb.finished.size()-count].done_cycle - sb.finished[sb.finished.size()-count].submit_cycle);
  $display(
      "throughput: %0.1f cycles per codeword in steady state, jobs 1 to %0d (target %0d, model %0d)",
      per_codeword, count - 1, CYCLES_TARGET, predicted);
  check(per_codeword <= real'(CYCLES_TARGET), $sformatf(
        "%0.1f cycles per codeword within %0d", per_codeword, CYCLES_TARGET));
  if (tolerance > 0.0)
    check(
        predicted > 0 && per_codeword <= real'(predicted) * (1.0 + tolerance) &&
              per_codeword >= real'(predicted) * (1.0 - tolerance),
        $sformatf(
        "%0.1f cycles per codeword within %0.0f%% of the model's %0d",
        per_codeword,
        100.0 * tolerance,
        predicted
        ));
  fw.end_checks();
endtask

// Two attempts on one HARQ buffer, the second combined with the first
task automatic test_harq(input string stream = "harq_g64_z21", input bit from_cases = 1'b0);
  int c;
  expect_t first;
  expect_t second;
  fw.nbl_init();
  c = from_cases ? committed(stream) : generated(stream);
  if (!case_fits(c)) return;
  fw.load_case_code(c, 2);
  for (int unsigned pair = 0; 2 * pair + 1 < sb.cases[c].jobs; pair++) begin
    first = sb.prepare_job(sb.job_of(c, 2 * pair), 2, 1'b1);
    second = sb.prepare_job(sb.job_of(c, 2 * pair + 1), 2, 1'b1);
    second.harq_addr = first.harq_addr;
    first.check_harq = pair % 2;
    check(!first.combine && second.combine, "attempts combine as the case says");
    fw.launch(first);
    if (pair % 2) fw.nbl_drain();
    fw.launch(second);
  end
  fw.nbl_drain();
  fw.end_checks();
endtask

// A short decode right behind a long one, and a long one behind a short one
task automatic test_short_after_long();
  int long_case;
  int quick_case;
  int tiny_case;
  int mid_case;
  expect_t batch[$];
  fw.nbl_init();
  long_case  = committed("awgn_g64_r56_3p5");
  quick_case = committed("et1_hi_g64_r56");
  tiny_case  = committed("core_g16_z8_r1");
  mid_case   = committed("core_g64_z21");
  if (!case_fits(
          long_case
      ) || !case_fits(
          quick_case
      ) || !case_fits(
          tiny_case
      ) || !case_fits(
          mid_case
      ))
    return;
  check(same_code(long_case, quick_case), "both default-code cases share the code");
  fw.load_case_code(long_case, 0);
  fw.load_case_code(tiny_case, 1);
  fw.load_case_code(mid_case, 2);
  batch.push_back(sb.prepare_job(sb.job_of(long_case, 0), 0));
  batch.push_back(sb.prepare_job(sb.job_of(tiny_case, 0), 1));
  batch.push_back(sb.prepare_job(sb.job_of(mid_case, 0), 2));
  batch.push_back(sb.prepare_job(sb.job_of(quick_case, 0), 0));
  batch.push_back(sb.prepare_job(sb.job_of(tiny_case, 1), 1));
  note("default code, one-layer GF(16) code, GF(64) Z=21, default code, one-layer code");
  foreach (batch[j]) fw.launch(batch[j], j == batch.size() - 1);
  fw.nbl_drain();
  fw.end_checks();
endtask

// SLVERR and DECERR on descriptor fetches: fetching halts on the descriptor until firmware clears it
task automatic test_fetch_err();
  int c;
  expect_t batch[$];
  logic [31:0] value;
  bit got;
  int unsigned tag;
  int unsigned status;
  int unsigned iterations;
  int unsigned changed;
  fw.nbl_init();
  c = committed("core_g64_z21");
  if (!case_fits(c)) return;
  fw.load_case_code(c, 0);
  for (int unsigned j = 0; j < 6; j++) batch.push_back(sb.prepare_job(sb.job_of(c, j), 0));
  mem.store.add_fault(SQ_ADDR + 32'(32 * 3 + 8), SQ_ADDR + 32'(32 * 3 + 8), RESP_SLVERR, 1'b0, 1);
  mem.store.add_fault(SQ_ADDR + 32'(32 * 5 + 24), SQ_ADDR + 32'(32 * 5 + 24), RESP_DECERR, 1'b0, 1);
  note("one-shot SLVERR on the fetch of descriptor 3 and DECERR on descriptor 5");
  clear_errors = 1'b0;
  foreach (batch[j]) fw.launch(batch[j], j == batch.size() - 1);
  for (int unsigned round = 0; round < 2; round++) begin
    int unsigned failed_index;
    failed_index = round == 0 ? 3 : 5;

    // Take the jobs before the failed descriptor, then find fetching halted on it
    while (sb.finished.size() < failed_index) begin
      fw.nbl_poll(got, tag, status, iterations, changed);
      if (!got) fw.idle_wait(200);
    end
    value = 0;
    for (int unsigned i = 0; i < 4000 && value == 0; i++) begin
      fw.reg_read(REG_ERR_STATUS, value);
      repeat (20) @(posedge clk);
    end
    check(value == ERR_FETCH, $sformatf(
          "ERR_STATUS reads %h after the fetch of descriptor %0d failed", value, failed_index));
    fw.reg_read(REG_ERR_POSITION, value);
    check(value[15:0] == failed_index, $sformatf("ERR_POSITION.SQ_INDEX reads %0d", value[15:0]));
    fw.reg_read(REG_SQ_HEAD, value);
    check(value == failed_index, $sformatf(
          "SQ_HEAD stays on descriptor %0d (%0d)", failed_index, value));
    fw.reg_read(REG_INT_STATUS, value);
    check(value[1] == 1'b1, "INT_STATUS.ERROR set");
    fw.reg_read(REG_STATUS, value);
    check(value[1] == 1'b1, "STATUS.HALTED set");
    repeat (2000) @(posedge clk);
    fw.nbl_poll(got, tag, status, iterations, changed);
    check(!got, "no job past the failed descriptor completes while the error is set");

    // Clear the error: the same descriptor is fetched again
    fw.reg_write(REG_INT_STATUS, INT_ERROR);
    fw.reg_write(REG_ERR_STATUS, ERR_FETCH);
    fw.reg_read(REG_STATUS, value);
    check(value[1] == 1'b0, "STATUS.HALTED clear after the error bit is cleared");
  end
  clear_errors = 1'b1;
  fw.nbl_drain();
  check(sb.finished.size() == 6, $sformatf("%0d records for 6 jobs", sb.finished.size()));
  mem.store.clear_faults();
  fw.end_checks();
endtask

// Register access rules
task automatic test_regs();
  logic [31:0] value;
  logic [ 1:0] resp;
  note("reset values and refused writes");
  fw.reg_read(REG_ID, value);
  check(value == ID_VALUE, $sformatf("ID reads %h", value));
  fw.reg_read(REG_CQ_TAIL, value);
  check(value == 32'h10000, $sformatf("CQ_TAIL reads %h", value));
  fw.reg_write(REG_ID, 32'h1, RESP_SLVERR);
  fw.reg_write(REG_STATUS, 32'h0, RESP_SLVERR);
  fw.reg_read(12'h058, value, RESP_SLVERR);
  check(value == 0, "unmapped offset reads 0");
  fw.reg_write(12'h0FC, 32'h1, RESP_SLVERR);
  lite.write(REG_INT_ENABLE, 32'h7, resp, 4'b0011);
  fw.reg_read(REG_INT_ENABLE, value);
  check(resp == RESP_SLVERR && value == 0, "partial WSTRB refused and changes nothing");
  fw.reg_write(REG_SQ_SIZE, 1, RESP_SLVERR);
  fw.reg_write(REG_SQ_SIZE, 8);
  fw.reg_write(REG_SQ_TAIL, 8, RESP_SLVERR);
  fw.reg_write(REG_SQ_TAIL, 7);
  fw.reg_read(REG_SQ_TAIL, value);
  check(value == 7, "SQ_TAIL takes an index below SIZE");
  fw.reg_write(REG_SQ_SIZE, 8);
  fw.reg_read(REG_SQ_TAIL, value);
  check(value == 0, "a write to SQ_SIZE clears SQ_TAIL");
  fw.reg_write(REG_SQ_BASE, 32'h8000_003F);
  fw.reg_read(REG_SQ_BASE, value);
  check(value == 32'h8000_0020, $sformatf("SQ_BASE keeps bits 31:5 (%h)", value));
  fw.reg_write(REG_CQ_BASE, 32'h8000_803F);
  fw.reg_read(REG_CQ_BASE, value);
  check(value == 32'h8000_8030, $sformatf("CQ_BASE keeps bits 31:4 (%h)", value));
  fw.reg_write(REG_CTRL, 1);
  fw.reg_write(REG_SQ_BASE, SQ_ADDR, RESP_SLVERR);
  fw.reg_write(REG_CQ_SIZE, 4, RESP_SLVERR);
  fw.reg_write(REG_CTRL, 0);

  // Shadow altered access
  fw.reg_write(REG_CODE_INDEX, 96, RESP_SLVERR);
  fw.reg_write(REG_CODE_INDEX, 94);
  fw.reg_write(REG_CODE_DATA, 32'h0102_0304);
  fw.reg_write(REG_CODE_DATA, 32'h0201_0203);
  fw.reg_read(REG_CODE_INDEX, value);
  check(value == 96, $sformatf("CODE_INDEX increments to 96 (%0d)", value));
  fw.reg_write(REG_CODE_DATA, 32'h0, RESP_SLVERR);
  fw.reg_read(REG_CODE_DATA, value);
  check(value == 0, "CODE_DATA reads 0 at index 96");
  fw.reg_write(REG_CODE_INDEX, 94);
  fw.reg_read(REG_CODE_DATA, value);
  check(value == 32'h0102_0304, $sformatf("CODE_DATA reads back entry 94 (%h)", value));
  fw.reg_read(REG_CODE_INDEX, value);
  check(value == 94, "a CODE_DATA read does not increment CODE_INDEX");

  // Field bits of the build
  fw.reg_read(REG_BUILD, value);
  check(value == {8'h00, 4'(PIPES), 4'(PMAX), 8'(NM), 8'(LANES)}, $sformatf("BUILD reads %h", value
        ));
  fw.reg_write(REG_CODE_GEOM, 32'h0000_3F08);
  fw.reg_read(REG_CODE_GEOM, value);
  check(value[3:0] == 4'd8, $sformatf("CODE_GEOM.P of 8 reads %0d at GF_PMAX %0d", value[3:0], PMAX
        ));
  fw.reg_write(REG_CODE_INDEX, 94);
  fw.reg_write(REG_CODE_DATA, 32'h0102_FE04);
  fw.reg_write(REG_CODE_INDEX, 94);
  fw.reg_read(REG_CODE_DATA, value);
  check(value[15:8] == (PMAX == 8 ? 8'hFE : 8'h3F), $sformatf(
        "CODE_DATA.EXPONENT of FE reads %h at GF_PMAX %0d", value[15:8], PMAX));
  fw.end_checks();
endtask

// Summarize a replay of make sim: frames, bit-exact frames, frame error rates and undetected errors.
// A frame is an error when it does not end OK or its word differs from the information sent.
task automatic replay_summary();
  int c;
  int unsigned frames;
  int unsigned exact;
  int unsigned sent_known;
  int unsigned rtl_errors;
  int unsigned model_errors;
  int unsigned rtl_undetected;
  int unsigned model_undetected;
  int unsigned wanted;
  c = -1;
  foreach (sb.cases[i]) if (sb.cases[i].dir == replay_dir) c = i;
  if (c < 0) begin
    check(1'b0, $sformatf("replay case %s was not read", replay_dir));
    return;
  end
  frames = 0;
  exact = 0;
  sent_known = 0;
  rtl_errors = 0;
  model_errors = 0;
  rtl_undetected = 0;
  model_undetected = 0;
  foreach (sb.finished[i]) begin
    expect_t entry;
    entry = sb.finished[i];
    if (entry.job < 0 || entry.op != DECODE) continue;
    if (sb.job_case[entry.job] != c) continue;
    frames++;
    if (entry.exact) exact++;
    if (entry.has_sent) sent_known++;

    // Count an OK with a wrong word as an error and as undetected
    if (entry.got_status != OK || (entry.has_sent && !entry.rtl_sent_word)) rtl_errors++;
    if (entry.got_status == OK && entry.has_sent && !entry.rtl_sent_word) rtl_undetected++;
    if (entry.status != OK || (entry.has_sent && !entry.model_sent_word)) model_errors++;
    if (entry.status == OK && entry.has_sent && !entry.model_sent_word) model_undetected++;
  end
  wanted = frames_first < sb.cases[c].jobs ? sb.cases[c].jobs - frames_first : 0;
  if (frames_limit != 0 && frames_limit < wanted) wanted = frames_limit;
  check(frames == wanted, $sformatf("%0d of the %0d frames completed", frames, wanted));
  check(sent_known == frames, $sformatf(
        "%0d of the %0d frames carry their information in tx_info.hex", sent_known, frames));
  $display("sim: %0d frames run, %0d bit-exact with the model", frames, exact);
  $display("sim: FER %0.4f RTL (%0d of %0d), %0.4f model (%0d of %0d), counting every frame %s",
           frames == 0 ? 0.0 : real'(rtl_errors) / real'(frames), rtl_errors, frames,
           frames == 0 ? 0.0 : real'(model_errors) / real'(frames), model_errors, frames,
           "not OK or not the word sent");
  $display("sim: undetected errors, OK with a word other than the one sent: %0d RTL, %0d model",
           rtl_undetected, model_undetected);
endtask

// One and two layers with Z = LANES, where a layer reads the variables that the layer before it still writes
task automatic test_layer_hazard();
  string names[4];
  int c[4];
  int ties_gf16;
  int ties_gf32;
  int early_gf64;
  int unsigned jobs[$];
  int unsigned slots[$];
  int unsigned order[$];
  int unsigned mixed_jobs[$];
  int unsigned mixed_slots[$];
  expect_t launched[$];
  fw.nbl_init();
  names = '{"core_g16_z8_r1", "core_g64_z8_r1", "core_g32_z8_r2", "core_g64_z8_r2"};
  foreach (names[s]) begin
    c[s] = committed(names[s]);
    if (!case_fits(c[s])) return;
    fw.load_case_code(c[s], s);
  end

  // Add ties on the GF(16) and GF(32) codes and early stops on the one-layer GF(64) code
  ties_gf16  = committed("tie_g16_z8_r1");
  ties_gf32  = committed("tie_g32_z8_r2");
  early_gf64 = committed("et1_g64_z8_r1");
  if (!case_fits(ties_gf16) || !case_fits(ties_gf32) || !case_fits(early_gf64)) return;
  check(same_code(ties_gf16, c[0]) && same_code(early_gf64, c[1]) && same_code(ties_gf32, c[2]),
        "the cases of a slot share the code");

  // Run each code alone, so job k+1 follows job k on the same rows
  for (int unsigned s = 0; s < 4; s++) begin
    jobs.delete();
    slots.delete();
    case_jobs(c[s], 0, jobs, slots, s);
    if (s == 0) case_jobs(ties_gf16, 0, jobs, slots, 0);
    if (s == 1) case_jobs(early_gf64, 0, jobs, slots, 1);
    if (s == 2) case_jobs(ties_gf32, 0, jobs, slots, 2);
    note($sformatf("%s: %0d jobs back to back", names[s], jobs.size()));
    fw.run_batches(jobs, slots, 8, launched);
  end

  // Interleave the four codes in a random order
  jobs.delete();
  slots.delete();
  foreach (c[s]) case_jobs(c[s], 0, jobs, slots, s);
  foreach (jobs[i]) order.push_back(i);
  order.shuffle();
  foreach (order[i]) begin
    mixed_jobs.push_back(jobs[order[i]]);
    mixed_slots.push_back(slots[order[i]]);
  end
  note($sformatf("%0d jobs of the four codes interleaved", mixed_jobs.size()));
  fw.run_batches(mixed_jobs, mixed_slots, 8, launched);
  fw.end_checks();
endtask

// Codes with a block row of degree 1, which the commit takes like any other, in slots 0 to 2
task automatic test_degree_one_rows();
  string names[3];
  int c[4];
  int unsigned jobs[$];
  int unsigned slots[$];
  int unsigned order[$];
  int unsigned mixed_jobs[$];
  int unsigned mixed_slots[$];
  expect_t launched[$];
  fw.nbl_init();
  names = '{"deg1_last", "deg1_first", "deg1_only"};

  // Load the three codes and a one-layer GF(64) code through the registers
  foreach (names[s]) begin
    c[s] = committed(names[s]);
    if (!case_fits(c[s])) return;
    fw.load_case_code(c[s], s);
  end
  c[3] = committed("core_g64_z8_r1");
  if (!case_fits(c[3])) return;
  fw.load_case_code(c[3], 3);

  // Run the jobs of each code behind one doorbell, with two decodes of slot 3 queued behind the one-row code
  for (int unsigned s = 0; s < 3; s++) begin
    jobs.delete();
    slots.delete();
    case_jobs(c[s], 0, jobs, slots, s);
    if (s == 2) case_jobs(c[3], 2, jobs, slots, 3);
    note($sformatf("%s on slot %0d: %0d jobs", names[s], s, jobs.size()));
    fw.run_batches(jobs, slots, 8, launched);
  end

  // Interleave the first decode of every slot in a random order
  jobs.delete();
  slots.delete();
  for (int unsigned s = 0; s < 4; s++) begin
    jobs.push_back(sb.job_of(c[s], 0));
    slots.push_back(s);
  end
  foreach (jobs[i]) order.push_back(i);
  order.shuffle();
  foreach (order[i]) begin
    mixed_jobs.push_back(jobs[order[i]]);
    mixed_slots.push_back(slots[order[i]]);
  end
  note($sformatf("%0d jobs of the four slots interleaved", mixed_jobs.size()));
  fw.run_batches(mixed_jobs, mixed_slots, 8, launched);
  fw.end_checks();
endtask

// Early termination with the next iteration started, followed at once by another job
task automatic test_early_stop_next();
  int hi_default;
  int mid_default;
  int one_layer;
  int hi_small;
  int mid_small;
  int follower;
  int unsigned queues[4][$];
  int unsigned jobs[$];
  int unsigned slots[$];
  int unsigned staged_before;
  int unsigned early_stops;
  expect_t launched[$];
  fw.nbl_init();
  hi_default = committed("et1_hi_g64_r56");
  mid_default = committed("et1_g64_r56");
  one_layer = committed("et1_g64_z8_r1");
  hi_small = committed("et1_hi_g64_z21");
  mid_small = committed("et1_g64_z21");
  follower = committed("core_g16_z8_r1");
  if (!case_fits(
          hi_default
      ) || !case_fits(
          mid_default
      ) || !case_fits(
          one_layer
      ) || !case_fits(
          hi_small
      ) || !case_fits(
          mid_small
      ) || !case_fits(
          follower
      ))
    return;
  fw.load_case_code(hi_default, 0);
  fw.load_case_code(one_layer, 1);
  fw.load_case_code(hi_small, 2);
  fw.load_case_code(follower, 3);
  check(same_code(hi_default, mid_default) && same_code(hi_small, mid_small),
        "the cases of a slot share the code");

  // Take the jobs of the four slots in turn, then the rest of slot 2 on one code
  for (int unsigned j = 0; j < sb.cases[hi_default].jobs; j++)
    queues[0].push_back(sb.job_of(hi_default, j));
  for (int unsigned j = 0; j < sb.cases[mid_default].jobs; j++)
    queues[0].push_back(sb.job_of(mid_default, j));
  for (int unsigned j = 0; j < sb.cases[one_layer].jobs; j++)
    queues[1].push_back(sb.job_of(one_layer, j));
  for (int unsigned j = 0; j < sb.cases[hi_small].jobs; j++)
    queues[2].push_back(sb.job_of(hi_small, j));
  for (int unsigned j = 0; j < sb.cases[mid_small].jobs; j++)
    queues[2].push_back(sb.job_of(mid_small, j));
  for (int unsigned j = 0; j < sb.cases[follower].jobs; j++)
    queues[3].push_back(sb.job_of(follower, j));
  while (queues[0].size() + queues[1].size() + queues[2].size() + queues[3].size() > 0) begin
    for (int unsigned s = 0; s < 4; s++) begin
      if (queues[s].size() == 0) continue;
      jobs.push_back(queues[s].pop_front());
      slots.push_back(s);
    end
  end

  // Keep staging ahead of the core, so the next job is ready when a decode stops early
  mem.set_stalls(1'b0);
  note($sformatf("%0d jobs, most with et = 1, the slots taken in turn", jobs.size()));
  fw.run_batches(jobs, slots, 8, launched);
  mem.set_stalls(stalls);

  // Count early stops whose successor in the batch was staged before the stop
  staged_before = 0;
  early_stops   = 0;
  for (int unsigned k = 0; k + 1 < launched.size(); k++) begin
    longint staged_done;
    longint output_start;
    if (k % 8 == 7 || !launched[k].et || launched[k].status != OK ||
        launched[k].iterations >= launched[k].max_iter)
      continue;
    early_stops++;
    staged_done = mem.store.last_read_done(launched[k+1].in_addr,
                                           launched[k+1].in_addr + launched[k+1].in_bytes - 1);
    output_start = mem.store.first_write(launched[k].out_addr,
                                         launched[k].out_addr + launched[k].out_bytes - 1);
    if (staged_done > 0 && staged_done < output_start) staged_before++;
  end
  note($sformatf(
       "%0d of %0d early stops had the next job staged before their output",
       staged_before,
       early_stops
       ));
  check(staged_before > 0, "at least one early stop found the next job staged");
  fw.end_checks();
endtask

// APP init of a short job right after a long decode, and of a long job right after a short one
task automatic test_init_lengths();
  int long_default;
  int quick_default;
  int punct_default;
  int long_gf16;
  int short_gf32;
  int tiny;
  int tiny_ties;
  int unsigned jobs[$];
  int unsigned slots[$];
  expect_t launched[$];
  fw.nbl_init();
  long_default = committed("awgn_g64_r56_3p5");
  quick_default = committed("et1_hi_g64_r56");
  punct_default = committed("punct_g64_r56");
  long_gf16 = committed("core_g16_c32");
  short_gf32 = committed("short_g32_z31");
  tiny = committed("core_g16_z8_r1");
  tiny_ties = committed("tie_g16_z8_r1");
  if (!case_fits(
          long_default
      ) || !case_fits(
          quick_default
      ) || !case_fits(
          punct_default
      ) || !case_fits(
          long_gf16
      ) || !case_fits(
          short_gf32
      ) || !case_fits(
          tiny
      ) || !case_fits(
          tiny_ties
      ))
    return;
  check(same_code(long_default, quick_default) && same_code(long_default, punct_default
        ) && same_code(tiny, tiny_ties), "the cases of a slot share the code");
  fw.load_case_code(long_default, 0);
  fw.load_case_code(long_gf16, 1);
  fw.load_case_code(short_gf32, 2);
  fw.load_case_code(tiny, 3);

  // Alternate codes of 1,512, 1,504, 279 and 32 symbols, with puncturing, shortening and ties
  jobs = '{
      sb.job_of(long_default, 0),
      sb.job_of(tiny, 0),
      sb.job_of(long_gf16, 0),
      sb.job_of(short_gf32, 3),
      sb.job_of(quick_default, 0),
      sb.job_of(tiny_ties, 0),
      sb.job_of(punct_default, 0),
      sb.job_of(tiny, 7),
      sb.job_of(long_gf16, 3),
      sb.job_of(short_gf32, 0),
      sb.job_of(long_default, 1),
      sb.job_of(tiny_ties, 1)
  };
  slots = '{0, 3, 1, 2, 0, 3, 0, 3, 1, 2, 0, 3};

  // Keep staging ahead of the core, so every init follows the previous decode at once
  mem.set_stalls(1'b0);
  note("long and short jobs alternating behind one doorbell");
  fw.run_batches(jobs, slots, 12, launched);
  mem.set_stalls(stalls);
  fw.end_checks();
endtask

// GF(16) and GF(32) jobs between GF(64) jobs, the field changing at every job
task automatic test_mixed_fields();
  string names[2][3];
  int quick;
  int slow;
  int middle;
  int default_cases[2][2];
  int unsigned jobs[$];
  int unsigned slots[$];
  expect_t launched[$];
  fw.nbl_init();
  names = '{
      '{"core_g16_z15", "core_g32_z31", "core_g64_z21"},
      '{"core_g16_c32", "core_g32_r8", "core_g64_z8_r2"}
  };
  quick = committed("et1_hi_g64_r56");
  slow = committed("awgn_g64_r56_3p0");
  middle = committed("et1_g64_r56");
  if (!case_fits(quick) || !case_fits(slow) || !case_fits(middle)) return;
  check(same_code(quick, slow) && same_code(quick, middle),
        "the default-code cases share the code");
  default_cases = '{'{quick, slow}, '{middle, quick}};
  fw.load_case_code(quick, 0);
  for (int unsigned round = 0; round < 2; round++) begin
    int c[3];
    for (int unsigned s = 0; s < 3; s++) begin
      c[s] = committed(names[round][s]);
      if (!case_fits(c[s])) return;
      fw.load_case_code(c[s], s + 1);
    end

    // Change the field at every job, with the default code at every other job
    jobs.delete();
    slots.delete();
    for (int unsigned j = 0; j < 2; j++) begin
      jobs.push_back(sb.job_of(default_cases[round][j], 0));
      slots.push_back(0);
      jobs.push_back(sb.job_of(c[0], j));
      slots.push_back(1);
      jobs.push_back(sb.job_of(c[2], j));
      slots.push_back(3);
      jobs.push_back(sb.job_of(c[1], j));
      slots.push_back(2);
    end
    note($sformatf(
         "round %0d: default code, %s, %s and %s in turn",
         round,
         names[round][0],
         names[round][2],
         names[round][1]
         ));
    fw.run_batches(jobs, slots, 8, launched);
  end
  fw.end_checks();
endtask

// A finished decode waits for the retirement of the job before it while a failed job or an encode passes
task automatic test_handover_bubble();
  int decodes;
  int mixed;
  expect_t batch[$];
  fw.nbl_init();
  decodes = committed("core_g64_z21");
  mixed   = committed("mixed_g64_z21");
  if (!case_fits(decodes) || !case_fits(mixed)) return;
  check(same_code(decodes, mixed), "both cases use the same code");
  fw.load_case_code(decodes, 0);

  // Answer writes late, so job 0 stays in retirement while job 1 has finished its decode
  mem.write_latency_min = 3000;
  mem.write_latency_max = 4000;

  // Decode, decode, decode with SLVERR at beat 2 of its LLR fetch, decode
  batch.push_back(sb.prepare_job(sb.job_of(decodes, 0), 0));
  batch.push_back(sb.prepare_job(sb.job_of(decodes, 1), 0));
  batch.push_back(sb.prepare_job(sb.job_of(decodes, 2), 0));
  batch.push_back(sb.prepare_job(sb.job_of(decodes, 3), 0));
  mem.store.add_fault(batch[2].in_addr + 32, batch[2].in_addr + 32, RESP_SLVERR, 1'b0);
  batch[2].status = AXI_ERR;
  note("decode, decode, decode failing in its LLR fetch, decode, with write responses late");
  foreach (batch[j]) fw.launch(batch[j], j == batch.size() - 1);
  fw.nbl_drain();
  mem.store.clear_faults();

  // Decode, decode, encode, decode
  batch.delete();
  batch.push_back(sb.prepare_job(sb.job_of(decodes, 4), 0));
  batch.push_back(sb.prepare_job(sb.job_of(decodes, 5), 0));
  batch.push_back(sb.prepare_job(sb.job_of(mixed, 1), 0));
  batch.push_back(sb.prepare_job(sb.job_of(decodes, 6), 0));
  note("decode, decode, encode, decode, with write responses late");
  foreach (batch[j]) fw.launch(batch[j], j == batch.size() - 1);
  fw.nbl_drain();

  // Wait for the late responses, because the last record is in memory before its write response
  for (int unsigned i = 0; i < 10000 && mem.open_transfers() != 0; i++) @(posedge clk);
  mem.set_stalls(stalls);
  fw.end_checks();
endtask

// Failed jobs of other fields pass execute while an output runs, and the next decode sets another field
task automatic test_bubble_field_change();
  int gf64;
  int gf32;
  int gf16;
  int unsigned bubbles;
  int unsigned field_changes;
  expect_t batch[$];
  fw.nbl_init();
  gf64 = committed("core_g64_z21");
  gf32 = committed("core_g32_z31");
  gf16 = committed("core_g16_z15");
  if (!case_fits(gf64) || !case_fits(gf32) || !case_fits(gf16)) return;
  fw.load_case_code(gf64, 0);
  fw.load_case_code(gf32, 1);
  fw.load_case_code(gf16, 2);

  // Answer writes late, so an output stays in retirement while the next decode finishes
  mem.write_latency_min = 3000;
  mem.write_latency_max = 4000;

  // GF(64), GF(32), GF(16) failing at beat 2 of its LLR fetch, GF(64), GF(32) failing, GF(16)
  batch.push_back(sb.prepare_job(sb.job_of(gf64, 0), 0));
  batch.push_back(sb.prepare_job(sb.job_of(gf32, 0), 1));
  batch.push_back(sb.prepare_job(sb.job_of(gf16, 0), 2));
  batch.push_back(sb.prepare_job(sb.job_of(gf64, 1), 0));
  batch.push_back(sb.prepare_job(sb.job_of(gf32, 1), 1));
  batch.push_back(sb.prepare_job(sb.job_of(gf16, 1), 2));
  mem.store.add_fault(batch[2].in_addr + 32, batch[2].in_addr + 32, RESP_SLVERR, 1'b0);
  mem.store.add_fault(batch[4].in_addr + 32, batch[4].in_addr + 32, RESP_DECERR, 1'b0);
  batch[2].status = AXI_ERR;
  batch[4].status = AXI_ERR;
  note("GF(64), GF(32), failing GF(16), GF(64), failing GF(32), GF(16), with write responses late");
  foreach (batch[j]) fw.launch(batch[j], j == batch.size() - 1);
  fw.nbl_drain();
  mem.store.clear_faults();
  for (int unsigned i = 0; i < 10000 && mem.open_transfers() != 0; i++) @(posedge clk);
  mem.set_stalls(stalls);

  // Take W beats rarely, so each output reads its rows slowly while the next job passes
  mem.w_ready_pct = 5;

  // GF(64), GF(16) failing, GF(32), GF(16), GF(64) failing, GF(32)
  batch.delete();
  batch.push_back(sb.prepare_job(sb.job_of(gf64, 2), 0));
  batch.push_back(sb.prepare_job(sb.job_of(gf16, 2), 2));
  batch.push_back(sb.prepare_job(sb.job_of(gf32, 2), 1));
  batch.push_back(sb.prepare_job(sb.job_of(gf16, 3), 2));
  batch.push_back(sb.prepare_job(sb.job_of(gf64, 3), 0));
  batch.push_back(sb.prepare_job(sb.job_of(gf32, 3), 1));
  mem.store.add_fault(batch[1].in_addr + 32, batch[1].in_addr + 32, RESP_SLVERR, 1'b0);
  mem.store.add_fault(batch[4].in_addr + 32, batch[4].in_addr + 32, RESP_SLVERR, 1'b0);
  batch[1].status = AXI_ERR;
  batch[4].status = AXI_ERR;
  note("GF(64), failing GF(16), GF(32), GF(16), failing GF(64), GF(32), with W beats taken at 5%");
  foreach (batch[j]) fw.launch(batch[j], j == batch.size() - 1);
  fw.nbl_drain();
  mem.store.clear_faults();
  for (int unsigned i = 0; i < 10000 && mem.open_transfers() != 0; i++) @(posedge clk);
  mem.set_stalls(stalls);

  // Check that the cases of the test were reached, where the design keeps its cover counters
`ifndef NBL_GATE
  bubbles = dut.u_host.u_jobs.bubble_during_output_hits;
  field_changes = dut.field_change_during_output_hits;
  check(bubbles > 0, $sformatf(
        "a failed job passed execute while an output started or ran (%0d times)", bubbles));
  check(field_changes > 0, $sformatf(
        "a decode of another field was accepted while an output ran (%0d times)", field_changes));
`endif
  fw.end_checks();
endtask

// The init of the next job against an output that reads the APP slowly, with rows that need no staged LLRs
task automatic test_init_slow_output();
  int long_default;
  int punct_default;
  int short_gf32;
  int tiny;
  int partial_gf16;
  int unsigned jobs[$];
  int unsigned slots[$];
  expect_t launched[$];
  fw.nbl_init();
  long_default = committed("awgn_g64_r56_3p5");
  punct_default = committed("punct_g64_r56");
  short_gf32 = committed("short_g32_z31");
  tiny = committed("core_g16_z8_r1");
  partial_gf16 = committed("core_g16_z15");
  if (!case_fits(
          long_default
      ) || !case_fits(
          punct_default
      ) || !case_fits(
          short_gf32
      ) || !case_fits(
          tiny
      ) || !case_fits(
          partial_gf16
      ))
    return;
  check(same_code(long_default, punct_default), "both default-code cases share the code");
  fw.load_case_code(long_default, 0);
  fw.load_case_code(short_gf32, 1);
  fw.load_case_code(tiny, 2);
  fw.load_case_code(partial_gf16, 3);

  // Take W beats rarely, so the output of each decode still reads the APP while the next init runs
  mem.w_ready_pct = 5;

  // Follow each default-code decode by a punctured, a shortened or a smaller code of another field
  jobs = '{
      sb.job_of(long_default, 2),
      sb.job_of(punct_default, 1),
      sb.job_of(long_default, 3),
      sb.job_of(short_gf32, 4),
      sb.job_of(long_default, 4),
      sb.job_of(tiny, 3),
      sb.job_of(punct_default, 2),
      sb.job_of(partial_gf16, 2)
  };
  slots = '{0, 0, 0, 1, 0, 2, 0, 3};
  note("default-code decodes followed by punctured, shortened and small jobs, W beats taken at 5%");
  fw.run_batches(jobs, slots, 8, launched);
  mem.set_stalls(stalls);
  fw.end_checks();
endtask

task automatic run_test(input string name);
  // Present AW and W together outside regs, which alone checks that the slave takes them in one cycle
  if (name != "regs") lite.skew_max = 0;
  case (name)
    "awgn_decode": begin
      test_awgn_decode();
      if (replay_dir != "") replay_summary();
    end
    "back_to_back": test_back_to_back();
    "small_codes": test_small_codes();
    "encode": test_encode();
    "dec_enc_dec": test_dec_enc_dec();
    "commit_behind_full": test_commit_behind_full();
    "commit_after_leave": test_commit_after_leave();
    "axi_err_llr": test_axi_err_llr();
    "axi_err_stage_next": test_axi_err_stage_next();
    "axi_err_out": test_axi_err_out();
    "axi_err_aw": test_axi_err_aw();
    "reset_mid": test_reset_mid();
    "cpl_err": test_cpl_err();
    "load_cpl_full": test_load_cpl_full();
    "bad_code": test_bad_code();
    "throughput": test_throughput("awgn_g64_r56_3p5", predicted_cycles);
    "harq": test_harq();
    "regs": test_regs();
    "short_after_long": test_short_after_long();
    "fetch_err": test_fetch_err();
    "layer_hazard": test_layer_hazard();
    "degree_one_rows": test_degree_one_rows();
    "early_stop_next": test_early_stop_next();
    "init_lengths": test_init_lengths();
    "mixed_fields": test_mixed_fields();
    "handover_bubble": test_handover_bubble();
    "bubble_field_change": test_bubble_field_change();
    "init_slow_output": test_init_slow_output();
    "axi_err_wstrb": test_axi_err_wstrb();
    "read_limit": test_read_limit();
    "throughput2": test_throughput2();
    "et_alternate": test_et_alternate();
    "dec_enc_dec_dec": test_dec_enc_dec_dec();
    "fields_cpl_full": test_fields_cpl_full();
    "dispatch_beside_output": test_dispatch_beside_output();
    "axi_err_out_cores": test_axi_err_out_cores();
    "stage_err_busy": test_stage_err_busy();
    "reset_busy": test_reset_busy();
    "commit_core1": test_commit_core1();
    "commit_unused": test_commit_unused();
    "gf256_refused": test_gf256_refused();
    "fields256": test_small_codes();
    "gf256_codes": test_field_codes(G256_CASE);
    "gf128_codes": test_field_codes(G128_CASE);
    "throughput256": test_throughput(G256_CASE, predicted_cycles, THROUGHPUT_TOLERANCE);
    "throughput256_g64": test_throughput(G64_NM24_CASE, predicted_g64_cycles);
    "punct256": test_punct256();
    "short256": test_short256();
    "rank256": test_rank256();
    "harq256": test_harq(HARQ256_CASE, 1'b1);
    "mixed256": test_mixed256();
    "axi_err_llr256": test_axi_err_llr(G256_CASE, G256_CASE);
    "reset_mid256": test_reset_mid(G256_CASE, G256_CASE);
    default: check(1'b0, $sformatf("unknown test %s", name));
  endcase
endtask

// Allowances for the abort to reach the AXI ports, which the specification leaves open: beats of the
// failed job with strobes after the error (the beat on the W channel and one behind it), and cycles
// until its last AR or AW
localparam int unsigned ABORT_BEATS = 2;
localparam int unsigned ABORT_REACTION = 16;

function automatic nbl_bfm_pkg::range_t span(logic [31:0] addr, int unsigned bytes);
  nbl_bfm_pkg::range_t range;
  range.low  = addr;
  range.high = addr + bytes - 1;
  return range;
endfunction

// Widen a range to the whole beats that hold it
function automatic nbl_bfm_pkg::range_t beats_of(nbl_bfm_pkg::range_t range);
  range.low  = range.low & ~32'hF;
  range.high = range.high | 32'hF;
  return range;
endfunction

function automatic bit overlaps(logic [31:0] low, logic [31:0] high,
                                ref nbl_bfm_pkg::range_t ranges[$]);
  foreach (ranges[i]) if (low <= ranges[i].high && ranges[i].low <= high) return 1'b1;
  return 1'b0;
endfunction

// Whether a burst touches the ranges
function automatic bit burst_touches(nbl_bfm_pkg::burst_record_t burst,
                                     ref nbl_bfm_pkg::range_t ranges[$]);
  logic [31:0] low;
  low = burst.addr & ~32'hF;
  return overlaps(low, low + 32'(16 * burst.len + 15), ranges);
endfunction

// Output and HARQ buffers of a job, the buffers that the block writes
function automatic void write_buffers(input expect_t entry, ref nbl_bfm_pkg::range_t ranges[$]);
  ranges.push_back(span(entry.out_addr, entry.out_bytes));
  if (entry.harq_addr != 0) ranges.push_back(span(entry.harq_addr, entry.harq_bytes));
endfunction

// First error response of a job taken at the ports since a cycle, -1 when none
function automatic longint first_error_taken(input expect_t entry, input longint unsigned since);
  nbl_bfm_pkg::range_t ranges[$];
  write_buffers(entry, ranges);
  ranges.push_back(span(entry.in_addr, entry.in_bytes));
  foreach (ranges[i]) ranges[i] = beats_of(ranges[i]);
  foreach (mem.store.events[i]) begin
    if (mem.store.events[i].cycle >= since &&
        ((mem.store.events[i].kind == nbl_bfm_pkg::EVENT_B && mem.store.events[i].resp != RESP_OKAY) ||
         mem.store.events[i].kind == nbl_bfm_pkg::EVENT_R_ERROR_TAKEN) &&
        overlaps(
            mem.store.events[i].low, mem.store.events[i].high, ranges
        ))
      return mem.store.events[i].cycle;
  end
  return -1;
endfunction

// One failing job and the job behind it, with every write of the block recorded
task automatic wstrb_case(input string what, input expect_t failed, input expect_t next,
                          input logic [31:0] fault_at, input logic [1:0] resp, input bit on_write,
                          inout int unsigned zero_total);
  nbl_bfm_pkg::range_t failed_ranges[$];
  nbl_bfm_pkg::range_t failed_reads[$];
  nbl_bfm_pkg::range_t allowed[$];
  longint unsigned start;
  longint error_cycle;
  int unsigned first_record;
  int unsigned failed_bursts;
  int unsigned open_at_error;
  int unsigned zero_after;
  int unsigned strobed_after;
  int unsigned late_requests;
  int unsigned short_bursts;
  int unsigned count;
  string first;
  string first_late;
  string first_request;
  longint unsigned last_request;
  longint unsigned last_strobed;

  // Place both jobs, then snapshot memory and ring the doorbell
  note($sformatf("%s, then a job that must complete", what));
  failed.status = AXI_ERR;
  mem.store.add_fault(fault_at, fault_at, resp, on_write);
  first_record = cq_head;
  fw.launch(failed, 1'b0);
  fw.launch(next, 1'b0);
  mem.store.take_snapshot();
  mem.store.start_write_record();
  start = mem.cycle;
  fw.nbl_doorbell();
  fw.nbl_drain();
  for (int unsigned i = 0; i < 20000 && mem.open_transfers() != 0; i++) @(posedge clk);
  mem.store.stop_write_record();
  mem.store.clear_faults();

  // Find the error at the ports
  write_buffers(failed, failed_ranges);
  foreach (failed_ranges[i]) failed_ranges[i] = beats_of(failed_ranges[i]);
  failed_reads.push_back(beats_of(span(failed.in_addr, failed.in_bytes)));
  if (failed.harq_addr != 0 && failed.combine)
    failed_reads.push_back(beats_of(span(failed.harq_addr, failed.harq_bytes)));
  error_cycle = first_error_taken(failed, start);
  check(error_cycle > 0, $sformatf("%s: the error response was taken", what));

  // Sort the beats of the failed job's bursts into those before and after the error
  failed_bursts = 0;
  open_at_error = 0;
  late_requests = 0;
  short_bursts  = 0;
  first_request = "none";
  last_request  = 0;
  last_strobed  = 0;
  foreach (mem.store.bursts_written[b]) begin
    nbl_bfm_pkg::burst_record_t burst;
    burst = mem.store.bursts_written[b];
    if (burst.beats != burst.len + 1) short_bursts++;
    if (!burst_touches(burst, failed_ranges)) continue;
    failed_bursts++;
    if (burst.accepted > last_request) last_request = burst.accepted;
    if (error_cycle > 0 && burst.accepted > error_cycle + ABORT_REACTION) begin
      if (late_requests == 0)
        first_request = $sformatf("AW at %h in cycle %0d", burst.addr, burst.accepted);
      late_requests++;
    end
  end
  zero_after = 0;
  strobed_after = 0;
  first_late = "none";
  for (int unsigned b = 0; b < mem.store.bursts_written.size(); b++) begin
    nbl_bfm_pkg::burst_record_t burst;
    int unsigned before_error;
    burst = mem.store.bursts_written[b];
    if (error_cycle <= 0 || burst.accepted > error_cycle) continue;
    if (!burst_touches(burst, failed_ranges)) continue;
    before_error = 0;
    foreach (mem.store.beats_written[i])
    if (mem.store.beats_written[i].burst == b && mem.store.beats_written[i].taken <= error_cycle)
      before_error++;
    if (before_error < burst.len + 1) open_at_error++;
  end
  foreach (mem.store.beats_written[i]) begin
    nbl_bfm_pkg::beat_record_t beat;
    beat = mem.store.beats_written[i];
    if (error_cycle <= 0 || beat.taken <= error_cycle) continue;
    if (!overlaps(beat.addr, beat.addr + 15, failed_ranges)) continue;
    if (beat.strb == '0) begin
      zero_after++;
    end else begin
      strobed_after++;
      if (beat.presented > last_strobed) last_strobed = beat.presented;
      if (strobed_after == ABORT_BEATS + 1)
        first_late = $sformatf(
            "beat at %h presented in cycle %0d, strobe %h", beat.addr, beat.presented, beat.strb
        );
    end
  end

  // Count the reads of the failed job issued well after the error
  foreach (mem.store.events[i]) begin
    nbl_bfm_pkg::log_t entry;
    entry = mem.store.events[i];
    if (error_cycle <= 0 || entry.kind != nbl_bfm_pkg::EVENT_AR) continue;
    if (!overlaps(entry.low, entry.high, failed_reads)) continue;
    if (entry.cycle > last_request) last_request = entry.cycle;
    if (entry.cycle <= error_cycle + ABORT_REACTION) continue;
    if (late_requests == 0)
      first_request = $sformatf("AR at %h in cycle %0d", entry.low, entry.cycle);
    late_requests++;
  end
  note($sformatf(
       "%s: error taken in cycle %0d, %0d bursts of the failed job, %0d of them short of beats then",
       what,
       error_cycle,
       failed_bursts,
       open_at_error
       ));
  note($sformatf(
       "%s: %0d beats after the error with WSTRB clear and %0d with strobes, the last presented %0d cycles after it",
       what,
       zero_after,
       strobed_after,
       last_strobed == 0 ? 0 : longint'(last_strobed) - error_cycle
       ));
  if (error_cycle > 0)
    note($sformatf(
         "%s: last AR or AW of the failed job %0d cycles after the error",
         what,
         longint'(last_request) - error_cycle
         ));
  zero_total += zero_after;

  // Check the abort at the ports
  check(open_at_error > 0, $sformatf(
        "%s: a write burst of the failed job waited for W beats when the error came (%0d)",
        what,
        open_at_error
        ));
  check(zero_after > 0, $sformatf(
        "%s: a write beat of the failed job after the error has WSTRB clear (%0d)", what, zero_after
        ));
  check(strobed_after <= ABORT_BEATS, $sformatf(
        "%s: at most %0d beats of the failed job after the error set a strobe (%0d do, the first beyond %s)",
        what,
        ABORT_BEATS,
        strobed_after,
        first_late
        ));
  check(late_requests == 0, $sformatf(
        "%s: the failed job issues no AR or AW more than %0d cycles after the error (%0d issued, first %s)",
        what,
        ABORT_REACTION,
        late_requests,
        first_request
        ));
  check(short_bursts == 0, $sformatf(
        "%s: every burst accepted on AW received all its beats (%0d of %0d short)",
        what,
        short_bursts,
        mem.store.bursts_written.size()
        ));

  // Memory outside the buffers of both jobs and their two records is unchanged
  write_buffers(failed, allowed);
  write_buffers(next, allowed);
  for (int unsigned r = 0; r < 2; r++)
    allowed.push_back(span(CQ_ADDR + 32'(16 * ((first_record + r) % cq_size)), 16));
  count = mem.store.changed_outside(allowed, first);
  check(count == 0, $sformatf(
        "%s: memory outside the two jobs' output and HARQ buffers and records unchanged (%0d bytes differ, first %s)",
        what,
        count,
        first
        ));
  count = mem.store.strobed_outside(allowed, first);
  check(count == 0, $sformatf(
        "%s: no byte outside those buffers and records has its strobe set (%0d do, first %s)",
        what,
        count,
        first
        ));
endtask

// Write bursts accepted on AW wait for W beats when an error ends their job: the rest carry WSTRB = 0
task automatic test_axi_err_wstrb();
  int quick;
  int tiny;
  int unsigned zero_total;
  expect_t failed;
  expect_t next;
  fw.nbl_init();
  quick = committed("et1_hi_g64_r56");
  tiny  = committed("core_g64_z21");
  if (!case_fits(quick) || !case_fits(tiny)) return;
  fw.load_case_code(quick, 0);
  fw.load_case_code(tiny, 1);

  // Take AR and AW at once and W beats rarely
  mem.ar_ready_pct = 100;
  mem.aw_ready_pct = 100;
  mem.w_ready_pct = 5;
  mem.b_valid_pct = 100;

  // Hold W from the AR of the failing read, or the last beat of the failing write, until 4 cycles
  // after its error is taken. The HARQ write-back makes one beat in 16 cycles, about the rate of W,
  // so without the hold its two-beat W queue can hold all of its one claimed burst at the error.
  // Responses come at least 100 cycles late, in which every client fills the W queue and claims a
  // burst in its buffer, whose beats must then go out with WSTRB clear.
  mem.hold_w_on_error = 1'b1;
  mem.read_latency_min = 100;
  mem.read_latency_max = 120;
  mem.write_latency_min = 100;
  mem.write_latency_max = 140;
  zero_total = 0;

  // SLVERR on an output burst of a default-code decode, with bursts behind it
  failed = sb.prepare_job(sb.job_of(quick, 0), 0);
  next = sb.prepare_job(sb.job_of(quick, 1), 0);
  wstrb_case("SLVERR on the B of the output burst at byte 256", failed, next, failed.out_addr + 256,
             RESP_SLVERR, 1'b1, zero_total);

  // DECERR on a HARQ write-back burst, with bursts behind it
  failed = sb.prepare_job(sb.job_of(tiny, 0), 1, 1'b1);
  next   = sb.prepare_job(sb.job_of(tiny, 1), 1, 1'b1);
  wstrb_case("DECERR on the B of the HARQ burst at byte 256", failed, next, failed.harq_addr + 256,
             RESP_DECERR, 1'b1, zero_total);

  // SLVERR on a late LLR read while the HARQ write-back trails it
  failed = sb.prepare_job(sb.job_of(tiny, 2), 1, 1'b1);
  next   = sb.prepare_job(sb.job_of(tiny, 3), 1, 1'b1);
  wstrb_case("SLVERR on an LLR read 100 bytes before the end, HARQ write-back open", failed, next,
             failed.in_addr + failed.in_bytes - 100, RESP_SLVERR, 1'b0, zero_total);
  note($sformatf("%0d write beats with WSTRB clear after an error", zero_total));
  mem.hold_w_on_error = 1'b0;
  mem.set_stalls(stalls);
  fw.end_checks();
endtask

// Long read latency on combined decodes behind one doorbell: the block reaches 8 reads outstanding
task automatic test_read_limit();
  int c;
  expect_t first;
  expect_t second;
  int unsigned pairs;
  fw.nbl_init();
  c = generated("harq_g64_z21");
  if (!case_fits(c)) return;
  fw.load_case_code(c, 2);
  mem.ar_ready_pct = 100;
  mem.r_valid_pct = 100;
  mem.read_latency_min = 200;
  mem.read_latency_max = 400;
  pairs = sb.cases[c].jobs / 2;
  note($sformatf("%0d HARQ pairs behind one doorbell, read latency 200 to 400 cycles", pairs));
  for (int unsigned pair = 0; pair < pairs; pair++) begin
    first = sb.prepare_job(sb.job_of(c, 2 * pair), 2, 1'b1);
    second = sb.prepare_job(sb.job_of(c, 2 * pair + 1), 2, 1'b1);
    second.harq_addr = first.harq_addr;
    first.check_harq = 1'b0;
    check(!first.combine && second.combine, "attempts combine as the case says");
    fw.launch(first, 1'b0);
    fw.launch(second, pair == pairs - 1);
  end
  fw.nbl_drain();
  mem.set_stalls(stalls);
  cover_point("reads_at_limit", protocol.reads_at_limit);
  note($sformatf(
       "at most %0d reads outstanding, %0d times at the limit of 8",
       protocol.reads_open_peak,
       protocol.reads_at_limit
       ));
  check(protocol.reads_at_limit > 0, $sformatf(
        "8 reads outstanding reached (peak %0d)", protocol.reads_open_peak));
  check(protocol.reads_open_peak <= 8, $sformatf(
        "never more than 8 reads outstanding (peak %0d)", protocol.reads_open_peak));
  fw.end_checks();
endtask

// Job launch and end-of-test checks

// Write a job's input into host memory and submit it
task automatic launch(input expect_t entry, input bit doorbell = 1'b1);
  sb.stage(entry);
  entry.submit_cycle = cycle;
  nbl_submit(.op(entry.op), .slot(entry.slot), .llr(entry.in_addr), .harq(entry.harq_addr),
             .combine(entry.combine), .punct_cols(entry.punct_cols), .short_syms(entry.short_syms),
             .max_iter(entry.max_iter), .et(entry.et), .out(entry.out_addr), .info(entry.in_addr),
             .doorbell(doorbell));
  entry.tag = last_tag;
  sb.expected.push_back(entry);
  count_slots_in_flight();
  if (entry.job >= 0)
    note($sformatf(
         "submit tag %h: job %0d of %s on slot %0d",
         entry.tag,
         entry.job - sb.cases[sb.job_case[entry.job]].first_job,
         sb.cases[sb.job_case[entry.job]].dir,
         entry.slot
         ));
  last_progress = cycle;
endtask

// Cover: jobs in flight on all four slots
int unsigned four_slots_in_flight = 0;

function automatic void count_slots_in_flight();
  bit [3:0] used;
  used = '0;
  foreach (sb.expected[i]) used[sb.expected[i].slot] = 1'b1;
  if (used == 4'hF) four_slots_in_flight++;
endfunction

// Submit jobs, keeping at most a number in flight
task automatic run_jobs(input int unsigned jobs[$], input int unsigned slots[$],
                        input int unsigned depth, input bit use_harq = 1'b0);
  bit got;
  int unsigned tag;
  int unsigned status;
  int unsigned iterations;
  int unsigned changed;
  foreach (jobs[i]) begin
    while (sb.expected.size() >= depth) begin
      nbl_poll(got, tag, status, iterations, changed);
      if (!got) begin
        idle_wait(300);
        if (irq) service_interrupts();
      end
    end
    launch(sb.prepare_job(jobs[i], slots[i], use_harq && (i % 2 == 0)));
  end
  nbl_drain();
endtask

// Quiescence at the end of a test
task automatic end_checks();
  logic [31:0] value;
  byte unsigned record[16];
  nbl_drain();
  repeat (300) @(posedge clk);
  for (int unsigned b = 0; b < 16; b++)
    record[b] = mem.store.read_byte(CQ_ADDR + 32'(16 * cq_head) + b);
  check(record[8][0] != cq_phase, "no record beyond the jobs submitted");
  reg_read(REG_STATUS, value);
  check(value[0] == 1'b1 && value[1] == 1'b0 && value[11:8] == 0, $sformatf(
        "STATUS reads %h at the end", value));
  check(protocol.idle(), $sformatf("every AXI burst finished: %s", protocol.open_summary()));
  check(mem.open_transfers() == 0, $sformatf("%0d transfers open", mem.open_transfers()));
endtask

// Load the code of a case into a slot and check the slot geometry
task automatic load_case_code(input int c, input int unsigned slot);
  logic [31:0] entries[$];
  logic [31:0] load_status;
  logic [31:0] geom;
  for (int unsigned i = 0; i < sb.cases[c].table_count; i++)
    entries.push_back(sb.table_words[sb.cases[c].table_at+i]);
  nbl_load_table(slot, sb.cases[c].geom, entries, entries.size(), load_status);
  check(load_status[1:0] == LOAD_OK && load_status[9:8] == slot[1:0], $sformatf(
        "load of %s into slot %0d: LOAD_STATUS %h", sb.cases[c].dir, slot, load_status));
  reg_read(REG_SLOT_GEOM + 12'(4 * slot), geom);
  check(geom == {1'b1, sb.cases[c].geom[30:0]}, $sformatf(
        "SLOT_GEOM[%0d] reads %h after load", slot, geom));
endtask

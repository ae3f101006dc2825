// Firmware tasks

// Register offsets
localparam logic [11:0] REG_ID = 12'h000;
localparam logic [11:0] REG_CONFIG = 12'h004;
localparam logic [11:0] REG_CTRL = 12'h008;
localparam logic [11:0] REG_STATUS = 12'h00C;
localparam logic [11:0] REG_INT_STATUS = 12'h010;
localparam logic [11:0] REG_INT_ENABLE = 12'h014;
localparam logic [11:0] REG_ERR_STATUS = 12'h018;
localparam logic [11:0] REG_ERR_POSITION = 12'h01C;
localparam logic [11:0] REG_SQ_BASE = 12'h020;
localparam logic [11:0] REG_SQ_SIZE = 12'h024;
localparam logic [11:0] REG_SQ_TAIL = 12'h028;
localparam logic [11:0] REG_SQ_HEAD = 12'h02C;
localparam logic [11:0] REG_CQ_BASE = 12'h030;
localparam logic [11:0] REG_CQ_SIZE = 12'h034;
localparam logic [11:0] REG_CQ_TAIL = 12'h038;
localparam logic [11:0] REG_CQ_HEAD = 12'h03C;
localparam logic [11:0] REG_CODE_GEOM = 12'h040;
localparam logic [11:0] REG_CODE_ENTRIES = 12'h044;
localparam logic [11:0] REG_CODE_INDEX = 12'h048;
localparam logic [11:0] REG_CODE_DATA = 12'h04C;
localparam logic [11:0] REG_CODE_COMMIT = 12'h050;
localparam logic [11:0] REG_LOAD_STATUS = 12'h054;
localparam logic [11:0] REG_SLOT_GEOM = 12'h060;
localparam logic [11:0] REG_BUILD = 12'h074;

// Depth of the job table as the interface chapter gives it for the build
localparam logic [7:0] JOB_TABLE_DEPTH = (PIPES > 1) ? 8'd8 : 8'd4;

// Firmware state
int unsigned sq_size = 16;
int unsigned cq_size = 16;
int unsigned sq_tail = 0;
int unsigned cq_head = 0;
bit cq_phase = 1'b1;
int unsigned next_tag = 16'h100;
int unsigned last_tag = 0;
int unsigned int_enable = INT_COMPLETION | INT_ERROR | INT_LOAD;
int unsigned load_busy_reads = 0;
int unsigned fetch_errors_seen = 0;
int unsigned completion_errors_seen = 0;
logic [31:0] last_err_position = 0;
bit clear_errors = 1'b1;

// Cover counters
int unsigned load_busy_total = 0;
int unsigned table_full_reads = 0;
int unsigned cq_full_seen = 0;
int unsigned cq_wraps = 0;

// Cover: jobs in flight on all four slots
int unsigned four_slots_in_flight = 0;

// The firmware tasks are the methods of one object, because Verilator inlines a module task at every call
// and a class method once, and the calls of the tests nest them thousands of times
class tb_firmware;

  // Register access with an expected response
  task reg_write(input logic [11:0] addr, input logic [31:0] data,
                 input logic [1:0] expect_resp = RESP_OKAY);
    logic [1:0] resp;
    lite.write(addr, data, resp);
    if (resp != expect_resp)
      check(1'b0, $sformatf("write %h to %h: response %0d, not %0d", data, addr, resp, expect_resp
            ));
  endtask

  task reg_read(input logic [11:0] addr, output logic [31:0] data,
                input logic [1:0] expect_resp = RESP_OKAY);
    logic [1:0] resp;
    lite.read(addr, data, resp);
    if (resp != expect_resp)
      check(1'b0, $sformatf("read of %h answered %0d, expected %0d", addr, resp, expect_resp));
    if (addr == REG_STATUS && resp == RESP_OKAY && data[11:8] == JOB_TABLE_DEPTH[3:0])
      table_full_reads++;
  endtask

  // Wait a number of cycles, or less once the interrupt is high
  task idle_wait(input int unsigned cycles);
    for (int unsigned i = 0; i < cycles && !irq; i++) @(posedge clk);
    @(posedge clk);
  endtask

  task apply_reset(input int unsigned cycles);
    @(negedge clk);
    rst_n = 1'b0;
    repeat (cycles) @(negedge clk);
    rst_n = 1'b1;
    sq_tail = 0;
    cq_head = 0;
    cq_phase = 1'b1;
    last_progress = cycle;
  endtask

  // Bring the block up after reset
  task nbl_init(input int unsigned sq_entries = 16, input int unsigned cq_entries = 16);
    logic [31:0] value;
    reg_read(REG_ID, value);
    if (value != ID_VALUE) check(1'b0, $sformatf("ID reads %h", value));
    reg_read(REG_CONFIG, value);
    if (value != {JOB_TABLE_DEPTH, 4'd4, 4'(PMAX), 8'(NM), 8'(LANES)})
      check(1'b0, $sformatf("CONFIG reads %h", value));
    sq_size = sq_entries;
    cq_size = cq_entries;
    mem.store.fill_value(CQ_ADDR, cq_size * 16, 8'h00);
    mem.store.fill_value(SQ_ADDR, sq_size * 32, 8'h00);
    reg_write(REG_SQ_BASE, SQ_ADDR);
    reg_write(REG_SQ_SIZE, sq_size);
    reg_write(REG_CQ_BASE, CQ_ADDR);
    reg_write(REG_CQ_SIZE, cq_size);
    reg_write(REG_INT_ENABLE, int_enable);
    reg_write(REG_CTRL, 32'h1);
    sq_tail  = 0;
    cq_head  = 0;
    cq_phase = 1'b1;
  endtask

  // Read and clear error status, and restart fetching when allowed
  task service_interrupts();
    logic [31:0] status;
    logic [31:0] errors;
    reg_read(REG_INT_STATUS, status);
    if (status & INT_ERROR) begin
      reg_read(REG_ERR_STATUS, errors);
      reg_read(REG_ERR_POSITION, last_err_position);
      if (errors & ERR_FETCH) fetch_errors_seen++;
      if (errors & ERR_COMPLETION) completion_errors_seen++;
      reg_write(REG_INT_STATUS, INT_ERROR);
      if (clear_errors && errors != 0) reg_write(REG_ERR_STATUS, errors);
    end
    if (status & INT_LOAD) reg_write(REG_INT_STATUS, INT_LOAD);
  endtask

  // Place a raw descriptor in the submission ring
  task submit_raw(input byte unsigned descriptor[32], input bit doorbell = 1'b1);
    logic [31:0] head;
    logic [31:0] address;
    bit got;
    int unsigned tag;
    int unsigned status;
    int unsigned iterations;
    int unsigned changed;
    reg_read(REG_SQ_HEAD, head);
    while ((sq_tail + 1) % sq_size == head) begin
      nbl_poll(got, tag, status, iterations, changed);
      if (!got) idle_wait(200);
      reg_read(REG_SQ_HEAD, head);
    end
    address = SQ_ADDR + 32'(32 * sq_tail);
    for (int unsigned b = 0; b < 32; b++) mem.store.write_byte(address + b, descriptor[b]);
    sq_tail = (sq_tail + 1) % sq_size;
    if (doorbell) reg_write(REG_SQ_TAIL, sq_tail);
  endtask

  task nbl_doorbell();
    reg_write(REG_SQ_TAIL, sq_tail);
  endtask

  function void put_word(ref byte unsigned bytes[32], input int unsigned at,
                         input logic [31:0] value);
    for (int unsigned b = 0; b < 4; b++) bytes[at+b] = value[8*b+:8];
  endfunction

  // Submit a job as firmware does; the tag it gets is left in last_tag
  task nbl_submit(input int unsigned op, input int unsigned slot, input logic [31:0] llr = 0,
                  input logic [31:0] harq = 0, input bit combine = 1'b0,
                  input int unsigned punct_cols = 0, input int unsigned short_syms = 0,
                  input int unsigned max_iter = 10, input bit et = 1'b0, input logic [31:0] out = 0,
                  input logic [31:0] info = 0, input bit doorbell = 1'b1);
    byte unsigned descriptor[32];
    foreach (descriptor[b]) descriptor[b] = 8'h00;
    last_tag = next_tag;
    next_tag = (next_tag + 1) & 16'hFFFF;
    descriptor[0] = 8'(op);
    descriptor[1] = {4'h0, et, combine, 2'(slot)};
    descriptor[2] = 8'(max_iter);
    descriptor[3] = 8'(punct_cols);
    descriptor[4] = last_tag[7:0];
    descriptor[5] = last_tag[15:8];
    descriptor[6] = 8'(short_syms);
    descriptor[7] = 8'(short_syms >> 8);
    put_word(descriptor, 8, op == ENCODE ? info : llr);
    put_word(descriptor, 12, harq);
    put_word(descriptor, 16, out);
    submit_raw(descriptor, doorbell);
  endtask

  // Take one completion record if a new one is waiting
  task nbl_poll(output bit got, output int unsigned tag, output int unsigned status,
                output int unsigned iterations, output int unsigned changed);
    logic [31:0] address;
    byte unsigned record[16];
    int unsigned waiting;
    int unsigned index;
    bit phase;
    got = 1'b0;
    reg_write(REG_INT_STATUS, INT_COMPLETION);
    address = CQ_ADDR + 32'(16 * cq_head);
    foreach (record[b]) record[b] = mem.store.read_byte(address + b);
    if (record[8][0] != cq_phase) return;
    got = 1'b1;

    // Count the new records to see whether the ring is full
    waiting = 0;
    index = cq_head;
    phase = cq_phase;
    while (waiting < cq_size && mem.store.read_byte(
        CQ_ADDR + 32'(16 * index) + 8
    ) == 8'(phase)) begin
      waiting++;
      index = (index + 1) % cq_size;
      if (index == 0) phase = !phase;
    end
    if (waiting == cq_size - 1) cq_full_seen++;

    tag = {record[1], record[0]};
    status = record[2];
    iterations = record[3];
    changed = {record[5], record[4]};
    sb.record(record, cq_head);
    cq_head = (cq_head + 1) % cq_size;
    if (cq_head == 0) begin
      cq_phase = !cq_phase;
      cq_wraps++;
    end
    reg_write(REG_CQ_HEAD, cq_head);
    last_progress = cycle;
  endtask

  // Poll until every expected record has arrived
  task nbl_drain(input int unsigned wait_cycles = 300);
    bit got;
    int unsigned tag;
    int unsigned status;
    int unsigned iterations;
    int unsigned changed;
    while (sb.expected.size() > 0) begin
      nbl_poll(got, tag, status, iterations, changed);
      if (!got) begin
        idle_wait(wait_cycles);
        if (irq) service_interrupts();
      end
    end
  endtask

  // Fill the shadow table and commit it into a slot
  task nbl_commit_table(input int unsigned slot, input logic [31:0] geom,
                        input logic [31:0] entries[$], input int unsigned count);
    reg_write(REG_CODE_GEOM, geom);
    reg_write(REG_CODE_ENTRIES, count);
    reg_write(REG_CODE_INDEX, 0);
    foreach (entries[i]) reg_write(REG_CODE_DATA, entries[i]);
    reg_write(REG_CODE_COMMIT, slot);
  endtask

  // Commit a base matrix and wait for the result while consuming completions
  task nbl_load_table(input int unsigned slot, input logic [31:0] geom,
                      input logic [31:0] entries[$], input int unsigned count,
                      output logic [31:0] load_status);
    nbl_commit_table(slot, geom, entries, count);
    nbl_load_wait(load_status);
  endtask

  // Read LOAD_STATUS until the commit resolves, consuming completions meanwhile
  task nbl_load_wait(output logic [31:0] load_status);
    bit got;
    int unsigned tag;
    int unsigned status;
    int unsigned iterations;
    int unsigned changed;
    load_busy_reads = 0;
    forever begin
      reg_read(REG_LOAD_STATUS, load_status);
      if (load_status[1:0] != LOAD_BUSY) break;
      load_busy_reads++;
      load_busy_total++;
      nbl_poll(got, tag, status, iterations, changed);
      if (!got) begin
        idle_wait(100);
        if (irq) service_interrupts();
      end
    end
    last_progress = cycle;
  endtask

  // Load a code table file into a slot
  task nbl_load_code(input int unsigned slot, input int unsigned gf, input int unsigned z,
                     input int unsigned rows, input int unsigned cols, input string table_file,
                     output logic [31:0] load_status);
    logic [31:0] entries[$];
    logic [31:0] geom;
    int unsigned p;
    p = $clog2(gf);
    if (read_hex(table_file, entries) <= 0) begin
      check(1'b0, $sformatf("cannot read code table %s", table_file));
      load_status = '0;
      return;
    end
    geom = {2'b00, 6'(cols), 4'h0, 4'(rows), 2'b00, 6'(z), 4'h0, 4'(p)};
    nbl_load_table(slot, geom, entries, entries.size(), load_status);
  endtask

  // Write a job's input into host memory and submit it
  task launch(input expect_t entry, input bit doorbell = 1'b1);
    sb.stage(entry);
    entry.submit_cycle = cycle;
    nbl_submit(.op(entry.op), .slot(entry.slot), .llr(entry.in_addr), .harq(entry.harq_addr),
               .combine(entry.combine), .punct_cols(entry.punct_cols),
               .short_syms(entry.short_syms), .max_iter(entry.max_iter), .et(entry.et),
               .out(entry.out_addr), .info(entry.in_addr), .doorbell(doorbell));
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

  function void count_slots_in_flight();
    bit [3:0] used;
    used = '0;
    foreach (sb.expected[i]) used[sb.expected[i].slot] = 1'b1;
    if (used == 4'hF) four_slots_in_flight++;
  endfunction

  // Submit jobs, keeping at most a number in flight
  task run_jobs(input int unsigned jobs[$], input int unsigned slots[$], input int unsigned depth,
                input bit use_harq = 1'b0);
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
  task end_checks();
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
  task load_case_code(input int c, input int unsigned slot);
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

  // Wait for a register field to reach a value, consuming nothing
  task wait_register(input logic [11:0] addr, input logic [31:0] mask, input logic [31:0] value,
                     input int unsigned limit, output bit reached);
    logic [31:0] data;
    reached = 1'b0;
    for (int unsigned i = 0; i < limit; i++) begin
      reg_read(addr, data);
      if ((data & mask) == value) begin
        reached = 1'b1;
        return;
      end
      repeat (50) @(posedge clk);
    end
  endtask

  // Refused commits: the expected reason and index, and the slot unchanged
  task refused_commit(input string what, input int unsigned slot, input logic [31:0] geom,
                      input logic [31:0] entries[$], input int unsigned count,
                      input int unsigned reason, input int unsigned index, input bit check_index);
    logic [31:0] load_status;
    logic [31:0] previous;
    logic [31:0] after;
    reg_read(REG_SLOT_GEOM + 12'(4 * slot), previous);
    nbl_load_table(slot, geom, entries, count, load_status);
    reg_read(REG_SLOT_GEOM + 12'(4 * slot), after);
    check(
        load_status[1:0] == LOAD_BAD && load_status[7:4] == reason && load_status[9:8] == slot &&
            (!check_index || load_status[22:16] == index) && after == previous,
        $sformatf(
        "%s: LOAD_STATUS %h, expected reason %0d index %0d; slot %h, was %h",
        what,
        load_status,
        reason,
        index,
        after,
        previous
        ));
  endtask

  // Submit jobs in batches behind one doorbell each, and take every record of a batch before the next
  task run_batches(input int unsigned jobs[$], input int unsigned slots[$], input int unsigned size,
                   output expect_t launched[$]);
    launched.delete();
    for (int unsigned first = 0; first < jobs.size(); first += size) begin
      int unsigned last;
      last = first + size < jobs.size() ? first + size : jobs.size();
      note($sformatf("jobs %0d to %0d of %0d behind one doorbell", first, last - 1, jobs.size()));
      for (int unsigned i = first; i < last; i++) begin
        expect_t entry;
        entry = sb.prepare_job(jobs[i], slots[i]);
        launched.push_back(entry);
        launch(entry, i == last - 1);
      end
      nbl_drain();
    end
  endtask

endclass

tb_firmware fw = new;

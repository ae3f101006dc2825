// Decode core testbench

`timescale 1ns / 1ps

module tb_core;

  parameter int unsigned LANES = 8;
  parameter int unsigned NM = 16;
  parameter int unsigned PMAX = 6;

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

  localparam int unsigned SLOTS = nbl_pkg::SLOTS;
  localparam int unsigned SYM_W = nbl_pkg::SYM_W;
  localparam int unsigned ITER_W = nbl_pkg::ITER_W;
  localparam int unsigned VEC_W = $bits(vec_t);
  localparam int unsigned FULL_W = $bits(full_t);
  localparam int unsigned CHAN_SYMS = (LANES >= 8) ? 2 : 1;
  localparam int unsigned FIELD_W = nbl_pkg::FIELD_W;
  localparam int unsigned POLY_W = nbl_pkg::P_MAX;
  // Case words hold up to a GF(256) vector of NM 24 (399 bits) or a full GF(256) vector
  localparam int unsigned CASE_W = 512;
  localparam int unsigned WIDE_W = 256 * nbl_pkg::LLR_W;
  localparam int unsigned THROUGHPUT_TARGET = 32000;
  localparam int unsigned WATCHDOG = 400000;
  localparam int unsigned COMMIT_WATCHDOG = 10000;

  // Clock and reset
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  longint unsigned cycle = 0;

  always #5 clk = !clk;

  always @(posedge clk) cycle <= cycle + 1;

  // DUT ports
  nbl_pkg::geom_t [SLOTS-1:0] slot_geom;
  nbl_pkg::table_t [SLOTS-1:0] slot_table;
  logic table_req_valid;
  logic [nbl_pkg::SLOT_W-1:0] table_req_slot;
  logic [nbl_pkg::CIRC_W-1:0] table_req_index;
  logic table_rsp_valid = 1'b0;
  nbl_pkg::entry_t table_rsp_entry;
  logic commit_valid = 1'b0;
  logic [nbl_pkg::SLOT_W-1:0] commit_slot = '0;
  logic commit_busy;
  logic job_valid = 1'b0;
  logic job_ready;
  nbl_pkg::job_t job;
  logic chan_valid = 1'b0;
  logic [SYM_W-1:0] chan_sym = '0;
  full_t [CHAN_SYMS-1:0] chan_value;
  logic chan_last = 1'b0;
  logic done_valid;
  logic done_ready = 1'b0;
  nbl_pkg::status_e done_status;
  logic [ITER_W-1:0] done_iterations;
  logic out_valid = 1'b0;
  logic out_ready;
  logic [SYM_W-1:0] out_row = '0;
  logic out_rsp_valid;
  logic [LANES-1:0][POLY_W-1:0] out_poly;
  logic [LANES-1:0] out_changed;

  nbl_core #(
      .CFG(CFG)
  ) dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .slot_geom      (slot_geom),
      .table_req_valid(table_req_valid),
      .table_req_slot (table_req_slot),
      .table_req_index(table_req_index),
      .table_rsp_valid(table_rsp_valid),
      .table_rsp_entry(table_rsp_entry),
      .commit_valid   (commit_valid),
      .commit_slot    (commit_slot),
      .commit_busy    (commit_busy),
      .job_valid      (job_valid),
      .job_ready      (job_ready),
      .job            (job),
      .chan_valid     (chan_valid),
      .chan_sym       (chan_sym),
      .chan_value     (chan_value),
      .chan_last      (chan_last),
      .done_valid     (done_valid),
      .done_ready     (done_ready),
      .done_status    (done_status),
      .done_iterations(done_iterations),
      .out_valid      (out_valid),
      .out_ready      (out_ready),
      .out_row        (out_row),
      .out_rsp_valid  (out_rsp_valid),
      .out_poly       (out_poly),
      .out_changed    (out_changed)
  );

  // Code port of the slot tables: the address is registered, then the entry, as in nbl_host
  logic table_addr_valid = 1'b0;
  logic [nbl_pkg::SLOT_W-1:0] table_addr_slot;
  logic [nbl_pkg::CIRC_W-1:0] table_addr_index;
  longint unsigned table_reads = 0;
  longint unsigned derive_waits = 0;

  // Count the cycles in which the derivation of a commit waits for a walking stream
  always @(posedge clk) begin
    if (rst_n && dut.u_code.derive_issue && !dut.u_code.derive_go) derive_waits <= derive_waits + 1;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      table_addr_valid <= 1'b0;
      table_rsp_valid  <= 1'b0;
    end else begin
      table_addr_valid <= table_req_valid;
      table_rsp_valid  <= table_addr_valid;
      if (table_req_valid) begin
        table_addr_slot <= table_req_slot;
        table_addr_index <= table_req_index;
        table_reads <= table_reads + 1;
      end
      if (table_addr_valid) table_rsp_entry <= slot_table[table_addr_slot][table_addr_index];
    end
  end

  // Case contents
  string case_dir;
  string case_name;
  int code_p;
  int code_z;
  int code_rows;
  int code_cols;
  int code_n;
  int code_k;
  int case_nm;
  nbl_pkg::entry_t entries[$];
  logic [CASE_W-1:0] jobs_words[$];
  logic [CASE_W-1:0] short_words[$];
  logic [CASE_W-1:0] expect_words[$];
  logic [CASE_W-1:0] app0_words[$];
  logic [CASE_W-1:0] chdec_words[$];
  logic [WIDE_W-1:0] chan_words[$];
  logic [CASE_W-1:0] out_words[$];
  logic [CASE_W-1:0] iter_words[$];
  logic [CASE_W-1:0] out_words_zero[$];

  // Progress
  int passed = 0;
  int failed = 0;
  int throughput_check = 0;
  int slot = 1;
  int second_slot = 2;
  int alternate = 1;
  int job_limit = 1 << 30;
  int reset_after = 0;
  int zero_iter = 0;

  // Field tables of the testbench
  int tb_alog[256];
  int tb_log[256];

  // Output rows returned by the core
  logic [LANES-1:0][POLY_W-1:0] rsp_poly[$];
  logic [LANES-1:0] rsp_changed[$];

  always @(negedge clk) begin
    if (rst_n && out_rsp_valid) begin
      rsp_poly.push_back(out_poly);
      rsp_changed.push_back(out_changed);
    end
  end

  // Count phase-1 slots lost, by cause, for the cycle report
  longint unsigned stall_app = 0;
  longint unsigned stall_state = 0;
  longint unsigned stall_cnu = 0;
  longint unsigned stall_empty = 0;
  longint unsigned p2_idle = 0;
  int issued_per_iter[256];

  always @(negedge clk) begin
    if (rst_n && dut.u_ctrl.ctrl_state == 3'd2 && !dut.u_ctrl.stopping) begin
      if (dut.u_ctrl.slot_cycle == 2'd3) begin
        if (!dut.u_ctrl.w1_valid) stall_empty++;
        else if (dut.u_ctrl.u_lock.look_app_hit) stall_app++;
        else if (dut.u_ctrl.look_group_first && dut.u_ctrl.u_lock.state_pending[dut.u_ctrl.u_lock.look_state_addr])
          stall_state++;
        else if (dut.u_ctrl.look_group_first && dut.u_ctrl.u_issue.cnu_checks >= 2) stall_cnu++;
      end
      if (dut.u_ctrl.slot_cycle == 2'd2 && dut.u_ctrl.w2_valid && !dut.u_ctrl.issue2) p2_idle++;
      if (dut.u_ctrl.issue1) issued_per_iter[dut.u_ctrl.w1_iter]++;
    end
  end

  // Measure the pipeline depths: P1 from APP read to CNU input, P2 from re-read to the last
  // APP write, and the CNU latency from a row's last vector to its state
  longint unsigned issue1_times[$];
  longint unsigned issue2_times[$];
  longint unsigned last_times[$];
  int depth_p1 = 0;
  int depth_p2 = 0;
  int depth_basis = 0;
  int depth_basis_min = 1 << 30;
  logic state_seen = 1'b0;

  always @(negedge clk) begin
    longint unsigned depth;
    int extra;
    if (!rst_n) begin
      issue1_times = {};
      issue2_times = {};
      last_times   = {};
      state_seen   = 1'b0;
    end else begin
      if (dut.u_ctrl.issue1) issue1_times.push_back(cycle);
      if (dut.u_ctrl.issue2) issue2_times.push_back(cycle);
      if (dut.u_ctrl.pop1 && issue1_times.size() > 0) begin
        depth = cycle - issue1_times.pop_front();
        if (int'(depth) > depth_p1) depth_p1 = int'(depth);
      end
      if (dut.u_ctrl.u_write.perm_wr_out_valid && issue2_times.size() > 0) begin
        extra = dut.u_ctrl.u_write.single ? 0 : 1;
        depth = cycle + longint'(extra) - issue2_times.pop_front();
        if (int'(depth) > depth_p2) depth_p2 = int'(depth);
      end
      if (dut.cnu_in_valid[0] && dut.cnu_in_ready[0] && dut.cnu_in_last)
        last_times.push_back(cycle);
      if (dut.cnu_out_valid[0] && !state_seen && last_times.size() > 0) begin
        depth = cycle - last_times.pop_front();
        if (int'(depth) > depth_basis) depth_basis = int'(depth);
        if (int'(depth) < depth_basis_min) depth_basis_min = int'(depth);
      end
      state_seen = dut.cnu_out_valid[0] && !dut.cnu_out_ready[0];
      if (dut.u_ctrl.code_flush) begin
        issue1_times = {};
        issue2_times = {};
        last_times   = {};
        state_seen   = 1'b0;
      end
    end
  end

  // End the test when a wait outlasts its limit, so a hung core fails in bounded time
  function automatic void watchdog_check(longint unsigned start, string what,
                                         int unsigned limit = WATCHDOG);
    if (cycle - start > limit) begin
      $display("[%s] FAIL: watchdog, no %s within %0d cycles", case_name, what, limit);
      failed++;
      $display("%0d passed, %0d failed", passed, failed);
      $fatal(1, "tb_core: watchdog");
    end
  endfunction

  // End the run at the first failed check when +stop_first=1 is given
  bit stop_first = 0;

  initial void'($value$plusargs("stop_first=%d", stop_first));

  always @(failed) begin
    if (stop_first && failed != 0) begin
      $display("%0d passed, %0d failed", passed, failed);
      $fatal(1, "tb_core: stopped at the first failed check");
    end
  end

  // Read one value per line, skipping comments
  task automatic read_hex(input string path, output logic [CASE_W-1:0] words[$],
                          input bit required = 1);
    int fd;
    string line;
    logic [CASE_W-1:0] value;
    words = {};
    fd = $fopen(path, "r");
    if (fd == 0) begin
      if (required) begin
        $display("[%s] FAIL: cannot open %s", case_name, path);
        failed++;
      end
      return;
    end
    while ($fgets(
        line, fd
    )) begin
      if (line.len() < 1 || line.substr(0, 1) == "//" || line[0] == "\n") continue;
      if ($sscanf(line, "%h", value) == 1) words.push_back(value);
    end
    $fclose(fd);
  endtask

  task automatic read_wide_hex(input string path, output logic [WIDE_W-1:0] words[$]);
    int fd;
    string line;
    logic [WIDE_W-1:0] value;
    words = {};
    fd = $fopen(path, "r");
    if (fd == 0) begin
      $display("[%s] FAIL: cannot open %s", case_name, path);
      failed++;
      return;
    end
    while ($fgets(
        line, fd
    )) begin
      if (line.len() < 1 || line.substr(0, 1) == "//" || line[0] == "\n") continue;
      if ($sscanf(line, "%h", value) == 1) words.push_back(value);
    end
    $fclose(fd);
  endtask

  function automatic void build_field(int p);
    int element = 1;
    int q = 1 << p;
    int poly;
    case (p)
      4: poly = 'b10011;
      5: poly = 'b100101;
      7: poly = 'b10000011;
      8: poly = 'b100011101;
      default: poly = 'b1000011;
    endcase
    tb_alog[0] = 0;
    tb_log[0]  = 0;
    for (int i = 1; i < q; i++) begin
      tb_alog[i] = element;
      tb_log[element] = i;
      element = element << 1;
      if (element & q) element = element ^ poly;
    end
  endfunction

  // Multiply power index x by alpha^e
  function automatic int tb_scale(int x, int e);
    int q = 1 << code_p;
    if (x == 0) return 0;
    return ((x - 1 + e) % (q - 1)) + 1;
  endfunction

  task automatic load_case();
    logic [CASE_W-1:0] words[$];
    read_hex({case_dir, "/geom.hex"}, words);
    code_p = int'(words[0][3:0]);
    code_z = int'(words[0][13:8]);
    code_rows = int'(words[0][19:16]);
    code_cols = int'(words[0][29:24]);
    code_n = code_cols * code_z;
    code_k = (code_cols - code_rows) * code_z;
    read_hex({case_dir, "/code.hex"}, words);
    entries = {};
    foreach (words[i]) begin
      nbl_pkg::entry_t entry;
      entry.shift = words[i][5:0];
      entry.exponent = nbl_pkg::EXP_W'(words[i][15:8]);
      entry.column = words[i][20:16];
      entry.row = words[i][26:24];
      entries.push_back(entry);
    end
    read_hex({case_dir, "/nm.hex"}, words);
    case_nm = int'(words[0]);
    read_hex({case_dir, "/jobs.hex"}, jobs_words);
    read_hex({case_dir, "/short.hex"}, short_words);
    read_hex({case_dir, "/expect.hex"}, expect_words);
    read_hex({case_dir, "/app0.hex"}, app0_words);
    read_hex({case_dir, "/chdec.hex"}, chdec_words);
    read_wide_hex({case_dir, "/chan.hex"}, chan_words);
    read_hex({case_dir, "/out.hex"}, out_words);
    read_hex({case_dir, "/iter_dec.hex"}, iter_words, 0);
    build_field(code_p);
    $display("[%s] code GF(%0d) Z=%0d %0dx%0d, %0d circulants, N=%0d; %0d jobs", case_name,
             1 << code_p, code_z, code_rows, code_cols, entries.size(), code_n, jobs_words.size());
  endtask

  // Commit the code into a slot and wait for its orders
  task automatic commit_code(int target);
    longint unsigned start;
    slot_geom[target] = '0;
    slot_table[target] = '0;
    slot_geom[target].valid = 1'b1;
    slot_geom[target].p = FIELD_W'(code_p);
    slot_geom[target].z = 6'(code_z);
    slot_geom[target].rows = 4'(code_rows);
    slot_geom[target].cols = 6'(code_cols);
    slot_geom[target].entries = 7'(entries.size());
    foreach (entries[i]) slot_table[target][i] = entries[i];
    @(negedge clk);
    commit_valid = 1'b1;
    commit_slot  = 2'(target);
    @(negedge clk);
    commit_valid = 1'b0;
    start = cycle;
    while (commit_busy) begin
      watchdog_check(start, "end of commit", COMMIT_WATCHDOG);
      @(negedge clk);
    end
    $display("[%s] code committed to slot %0d at cycle %0d", case_name, target, cycle);
    check_orders(target);
  endtask

  // Compare the derived edge orders with the model's
  task automatic check_orders(int target);
    logic [CASE_W-1:0] words[$];
    int errors = 0;
    read_hex({case_dir, "/orders_", $sformatf("%0d", LANES), ".hex"}, words);
    if (words.size() != 2 * entries.size()) begin
      $display("[%s] FAIL: orders file holds %0d values for %0d entries", case_name, words.size(),
               entries.size());
      failed++;
      return;
    end
    // Rebuild each layer's two orders from the bits of the slot: stream 1 puts the fed entries
    // last, stream 2 the feeding entries first, each part in table order
    for (int first = 0; first < entries.size();) begin
      int last = first;
      int next1 = first;
      int next2 = first;
      while (last + 1 < entries.size() && entries[last+1].row == entries[first].row) last++;
      if (int'(dut.u_code.lay_start[target][entries[first].row]) != first ||
          int'(dut.u_code.lay_dc[target][entries[first].row]) != last - first + 1)
        errors++;
      for (int part = 0; part < 2; part++) begin
        for (int t = first; t <= last; t++) begin
          if (dut.u_code.fed[target][t] == (part == 1)) begin
            if (int'(words[next1]) != t - first) errors++;
            next1++;
          end
          if (dut.u_code.feeds[target][t] == (part == 0)) begin
            if (int'(words[entries.size()+next2]) != t - first) errors++;
            next2++;
          end
        end
      end
      first = last + 1;
    end
    if (errors == 0) begin
      passed++;
      $display("[%s] slot %0d edge orders match the model (pass)", case_name, target);
    end else begin
      failed++;
      $display("[%s] FAIL: slot %0d edge orders differ from the model in %0d places", case_name,
               target, errors);
    end
  endtask

  // Job bookkeeping
  typedef struct {
    int index;
    int short_syms;
    int status;
    int iterations;
    int changed;
    int out_at;
    int chdec_at;
    int iter_at;
    bit ok_check;
  } expect_t;

  // Model output byte of an information symbol; out_at < 0 selects the channel decisions
  function automatic int model_output(int out_at, int symbol);
    if (out_at < 0) return int'(out_words_zero[symbol]);
    return int'(out_words[out_at+symbol]);
  endfunction

  function automatic int current_max_iter(int j);
    return (int'(jobs_words[j]) >> 8) & 'hff;
  endfunction

  // Read every output row of a finished job and check it
  task automatic read_outputs(expect_t expected, ref int rows_read);
    int rows = (code_n + LANES - 1) / LANES;
    int count = code_k - expected.short_syms;
    int changed = 0;
    int errors = 0;
    int decisions[$];
    longint unsigned start;
    rsp_poly = {};
    rsp_changed = {};
    rows_read = 0;
    for (int r = 0; r < rows; r++) begin
      out_valid = 1'b1;
      out_row = SYM_W'(r);
      start = cycle;
      #1;
      while (!out_ready) begin
        watchdog_check(start, "out_ready");
        @(negedge clk);
        #1;
      end
      @(negedge clk);
      rows_read = r + 1;
    end
    out_valid = 1'b0;
    start = cycle;
    while (rsp_poly.size() < rows) begin
      watchdog_check(start, "output response");
      @(negedge clk);
    end

    // Compare the information symbols and the changed count
    for (int s = 0; s < code_n; s++) begin
      int poly = int'(rsp_poly[s/LANES][s%LANES]);
      decisions.push_back(tb_log[poly]);
      if (s < count) begin
        if (rsp_changed[s/LANES][s%LANES]) changed++;
        if (poly != model_output(expected.out_at, s)) begin
          if (errors < 5)
            $display(
                "[%s] job %0d symbol %0d: output %02x, model %02x",
                case_name,
                expected.index,
                s,
                poly,
                model_output(
                    expected.out_at, s
                )
            );
          errors++;
        end
      end
    end
    if (changed != expected.changed) begin
      $display("[%s] job %0d: %0d symbols changed, model %0d", case_name, expected.index, changed,
               expected.changed);
      errors++;
    end

    // Compare every decision with the model's last iteration
    if (expected.iter_at >= 0 && expected.iterations > 0) begin
      int base = expected.iter_at + (expected.iterations - 1) * code_n;
      int wrong = 0;
      for (int s = 0; s < code_n; s++) begin
        if (decisions[s] != int'(iter_words[base+s])) begin
          if (wrong < 5)
            $display(
                "[%s] job %0d symbol %0d: decision %0d, model %0d",
                case_name,
                expected.index,
                s,
                decisions[s],
                int'(iter_words[base+s])
            );
          wrong++;
        end
      end
      errors += wrong;
    end

    // Check H c = 0 on every OK, independently of the model
    if (expected.status == 0) begin
      int unsatisfied = 0;
      for (int row = 0; row < code_rows; row++) begin
        for (int k = 0; k < code_z; k++) begin
          int sum = 0;
          foreach (entries[i]) begin
            if (int'(entries[i].row) == row) begin
              int symbol = int'(entries[i].column) * code_z + (k + int'(entries[i].shift)) % code_z;
              sum = sum ^ tb_alog[tb_scale(decisions[symbol], int'(entries[i].exponent))];
            end
          end
          if (sum != 0) unsatisfied++;
        end
      end
      if (unsatisfied != 0) begin
        $display("[%s] job %0d: OK with %0d unsatisfied checks", case_name, expected.index,
                 unsatisfied);
        errors++;
      end
    end

    if (errors == 0) begin
      passed++;
      $display("[%s] job %0d outputs: pass (%0d symbols, %0d changed)", case_name, expected.index,
               count, changed);
    end else begin
      failed++;
      $display("[%s] job %0d outputs: FAIL (%0d mismatches)", case_name, expected.index, errors);
    end
  endtask

  // Check every APP init row that the lanes deliver against the model's truncated vectors
  int init_app_at = 0;
  int init_chdec_at = 0;
  int init_rows_seen = 0;
  longint unsigned init_first_cycle = 0;

  always @(negedge clk) begin
    if (rst_n && dut.init_fire) begin
      int row;
      int mismatches;
      row = int'(dut.init_row);
      mismatches = 0;
      if (row != init_rows_seen) begin
        $display("[%s] FAIL: init row %0d written, row %0d expected", case_name, row,
                 init_rows_seen);
        failed++;
      end
      for (int lane = 0; lane < LANES; lane++) begin
        int s;
        s = row * LANES + lane;
        if (s < code_n && (dut.init_vec[lane] !== vec_t'(app0_words[init_app_at+s][VEC_W-1:0])
            || dut.init_chdec[lane] !== P'(chdec_words[init_chdec_at+s]))) begin
          if (mismatches == 0)
            $display(
                "[%s] FAIL: init symbol %0d got %h dec %0d, model %h dec %0d",
                case_name,
                s,
                dut.init_vec[lane],
                dut.init_chdec[lane],
                vec_t'(app0_words[init_app_at+s][VEC_W-1:0]),
                P'(chdec_words[init_chdec_at+s])
            );
          mismatches++;
        end
      end
      if (mismatches != 0) failed++;
      if (init_rows_seen == 0) init_first_cycle = cycle;
      init_rows_seen++;
    end
  end

  // Send the channel vectors of each row after the previous job's output read of that row,
  // then wait until the lanes have delivered the last row
  task automatic write_init(int app_at, int chdec_at, ref int rows_read, input bit wait_reads,
                            output longint unsigned first_cycle);
    int rows = (code_n + LANES - 1) / LANES;
    longint unsigned start;
    init_app_at = app_at;
    init_chdec_at = chdec_at;
    init_rows_seen = 0;
    for (int r = 0; r < rows; r++) begin
      if (wait_reads && rows_read <= r) begin
        chan_valid = 1'b0;
        start = cycle;
        while (rows_read <= r) begin
          watchdog_check(start, "output read of the row");
          @(negedge clk);
        end
      end
      for (int group = 0; group < LANES; group += CHAN_SYMS) begin
        chan_valid = 1'b1;
        chan_sym   = SYM_W'(r * LANES + group);
        for (int j = 0; j < CHAN_SYMS; j++) begin
          int s = r * LANES + group + j;
          chan_value[j] = (s < code_n) ? full_t'(chan_words[app_at+s][FULL_W-1:0]) : '0;
        end
        chan_last = (r == rows - 1) && (group + CHAN_SYMS == LANES);
        @(negedge clk);
      end
    end
    chan_valid = 1'b0;
    chan_last = 1'b0;
    start = cycle;
    while (init_rows_seen < rows) begin
      watchdog_check(start, "init rows from the lanes");
      @(negedge clk);
    end
    first_cycle = init_first_cycle;
  endtask

  // Run every DECODE job of the case back to back
  task automatic run_jobs();
    int app_at = 0;
    int chdec_at = 0;
    int out_at = 0;
    int iter_at = 0;
    int rows_read = 0;
    bit have_previous = 0;
    expect_t previous;
    longint unsigned total_cycles = 0;
    int total_iterations = 0;
    int decodes = 0;
    int decodes_started = 0;
    longint unsigned start;

    for (int j = 0; j < jobs_words.size() && decodes_started < job_limit; j++) begin
      int word = int'(jobs_words[j]);
      int op = word & 1;
      int et = (word >> 1) & 1;
      int max_iter = (word >> 8) & 'hff;
      int punct = (word >> 16) & 'h3f;
      int short_syms = int'(short_words[j]);
      int expect_word = int'(expect_words[j]);
      expect_t current;
      nbl_pkg::job_t request;
      longint unsigned t_job;
      longint unsigned reads_at_job;
      longint unsigned t_init;
      longint unsigned t_done;

      if (op != 0) begin
        out_at += code_n - punct * code_z - short_syms;
        continue;
      end

      current.index = j;
      current.short_syms = short_syms;
      current.status = expect_word & 3;
      current.iterations = (expect_word >> 8) & 'hff;
      current.changed = (expect_word >> 16) & 'hffff;
      current.out_at = out_at;
      current.chdec_at = chdec_at;
      current.iter_at = (iter_words.size() > 0) ? iter_at : -1;

      // Submit at once; the previous job's outputs are read while this one loads
      request = '0;
      request.tag = 16'(j);
      request.op = nbl_pkg::OP_DECODE;
      request.slot = 2'((alternate && (decodes_started % 2 == 1)) ? second_slot : slot);
      request.et = 1'(et);
      request.max_iter = 8'(max_iter);
      request.punct_cols = 6'(punct);
      request.short_syms = SYM_W'(short_syms);
      request.p = FIELD_W'(code_p);
      request.z = 6'(code_z);
      request.rows = 4'(code_rows);
      request.cols = 6'(code_cols);
      job = request;
      job_valid = 1'b1;
      start = cycle;
      #1;
      while (!job_ready) begin
        watchdog_check(start, "job_ready");
        @(negedge clk);
        #1;
      end
      t_job = cycle;
      reads_at_job = table_reads;
      @(negedge clk);
      job_valid = 1'b0;

      // Commit the same code into a second slot while the first job decodes, so that the
      // derivation shares the code port with the walk
      if (alternate && decodes_started == 0) begin
        fork
          begin
            longint unsigned waits_before;
            wait (dut.decoding);
            waits_before = derive_waits;
            commit_code(second_slot);
            $display("[%s] derivation of slot %0d waited %0d cycles for the walk", case_name,
                     second_slot, derive_waits - waits_before);
            if (dut.decoding) begin
              if (derive_waits > waits_before) passed++;
              else begin
                failed++;
                $display("[%s] FAIL: derivation never met the walk on the code port", case_name);
              end
            end
          end
        join_none
      end
      decodes_started++;

      // Overlap the output read with the next init, except when measuring throughput
      rows_read = 0;
      if (throughput_check) begin
        if (have_previous) read_outputs(previous, rows_read);
        write_init(app_at, chdec_at, rows_read, 0, t_init);
      end else begin
        fork
          begin
            if (have_previous) read_outputs(previous, rows_read);
          end
          begin
            write_init(app_at, chdec_at, rows_read, have_previous, t_init);
          end
        join
      end

      // Wait for the verdict
      start = cycle;
      #1;
      while (!done_valid) begin
        watchdog_check(start, "done");
        @(negedge clk);
        #1;
      end
      t_done = cycle;

      if ((int'(done_status) == current.status) && (int'(done_iterations) == current.iterations)) begin
        passed++;
        $display(
            "[%s] job %0d on slot %0d: status %0d after %0d iterations, %0d cycles from first init row (pass)",
            case_name, j, request.slot, current.status, current.iterations, t_done - t_init);
      end else begin
        failed++;
        $display("[%s] job %0d: FAIL status %0d iterations %0d, model status %0d iterations %0d",
                 case_name, j, done_status, done_iterations, current.status, current.iterations);
      end

      // Measure cycles per codeword at 10 iterations without early termination
      $display("[%s] job %0d read %0d code-port entries in %0d cycles from its start", case_name,
               j, table_reads - reads_at_job, cycle - t_job);
      $display(
          "[%s] job %0d phase-1 slots lost: %0d to pending variables, %0d to check states, %0d to CNU credit, %0d without a window; phase-2 slots waiting: %0d",
          case_name, j, stall_app, stall_state, stall_cnu, stall_empty, p2_idle);
      if (done_iterations < current_max_iter(j))
        $display(
            "[%s] job %0d stopped early: %0d phase-1 windows of iteration %0d abandoned",
            case_name,
            j,
            issued_per_iter[int'(done_iterations)+1],
            int'(done_iterations) + 1
        );
      foreach (issued_per_iter[i]) issued_per_iter[i] = 0;
      stall_app = 0;
      stall_state = 0;
      stall_cnu = 0;
      stall_empty = 0;
      p2_idle = 0;
      if (throughput_check && et == 0 && current.iterations == 10) begin
        total_cycles += t_done - t_init;
        total_iterations += current.iterations;
        decodes++;
      end

      done_ready = 1'b1;
      @(negedge clk);
      done_ready = 1'b0;

      app_at += code_n;
      chdec_at += code_n;
      out_at += code_k - short_syms;
      iter_at += current.iterations * code_n;
      previous = current;
      have_previous = 1;
    end

    if (have_previous) read_outputs(previous, rows_read);

    if (throughput_check) begin
      if (decodes == 0) begin
        failed++;
        $display("[%s] throughput: FAIL, no 10-iteration decode without early termination",
                 case_name);
      end else if (LANES < 8) begin
        passed++;
        $display(
            "[%s] throughput: %0d cycles per codeword (%0d per iteration) over %0d decodes, no target at LANES %0d",
            case_name, total_cycles / decodes, total_cycles / total_iterations, decodes, LANES);
      end else if (total_cycles / decodes <= THROUGHPUT_TARGET) begin
        passed++;
        $display(
            "[%s] throughput: %0d cycles per codeword (%0d per iteration) over %0d decodes, target %0d (pass)",
            case_name, total_cycles / decodes, total_cycles / total_iterations, decodes,
            THROUGHPUT_TARGET);
      end else begin
        failed++;
        $display("[%s] throughput: FAIL, %0d cycles per codeword over %0d decodes, target %0d",
                 case_name, total_cycles / decodes, decodes, THROUGHPUT_TARGET);
      end
    end
  endtask

  // Reset the core while the first job decodes, then commit in the first cycle after reset
  task automatic reset_during_decode(int after_cycles);
    nbl_pkg::job_t request;
    int rows_read = 0;
    longint unsigned t_init;
    int word = int'(jobs_words[0]);
    longint unsigned start;
    request = '0;
    request.op = nbl_pkg::OP_DECODE;
    request.slot = 2'(slot);
    request.max_iter = 8'((word >> 8) & 'hff);
    request.p = FIELD_W'(code_p);
    request.z = 6'(code_z);
    request.rows = 4'(code_rows);
    request.cols = 6'(code_cols);
    job = request;
    job_valid = 1'b1;
    start = cycle;
    #1;
    while (!job_ready) begin
      watchdog_check(start, "job_ready");
      @(negedge clk);
      #1;
    end
    @(negedge clk);
    job_valid = 1'b0;
    write_init(0, 0, rows_read, 0, t_init);
    repeat (after_cycles) @(negedge clk);
    $display("[%s] reset at cycle %0d, %0d cycles into the decode", case_name, cycle, after_cycles);
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    commit_valid = 1'b1;
    commit_slot = 2'(slot);
    @(negedge clk);
    commit_valid = 1'b0;
    start = cycle;
    while (commit_busy) begin
      watchdog_check(start, "end of commit", COMMIT_WATCHDOG);
      @(negedge clk);
    end
    if (done_valid || !job_ready || dut.init_ready) begin
      $display("[%s] FAIL: core not idle after reset", case_name);
      failed++;
    end else begin
      passed++;
      $display("[%s] core idle after reset, code recommitted from the first cycle (pass)",
               case_name);
    end
  endtask

  // Run frame 0 with max_iter 0: MAX_ITER after 0 iterations, the channel decisions as output
  task automatic zero_iteration_job();
    nbl_pkg::job_t request;
    expect_t expected;
    int rows_read = 0;
    longint unsigned t_init;
    longint unsigned start;
    request = '0;
    request.op = nbl_pkg::OP_DECODE;
    request.slot = 2'(slot);
    request.max_iter = '0;
    request.p = FIELD_W'(code_p);
    request.z = 6'(code_z);
    request.rows = 4'(code_rows);
    request.cols = 6'(code_cols);
    job = request;
    job_valid = 1'b1;
    start = cycle;
    #1;
    while (!job_ready) begin
      watchdog_check(start, "job_ready");
      @(negedge clk);
      #1;
    end
    @(negedge clk);
    job_valid = 1'b0;
    write_init(0, 0, rows_read, 0, t_init);
    start = cycle;
    #1;
    while (!done_valid) begin
      watchdog_check(start, "done");
      @(negedge clk);
      #1;
    end
    if (done_status == nbl_pkg::STATUS_MAX_ITER && done_iterations == '0) begin
      passed++;
      $display("[%s] max_iter 0: MAX_ITER after 0 iterations (pass)", case_name);
    end else begin
      failed++;
      $display("[%s] FAIL: max_iter 0 gives status %0d after %0d iterations", case_name,
               done_status, done_iterations);
    end
    done_ready = 1'b1;
    @(negedge clk);
    done_ready = 1'b0;

    // Expect the channel decisions of frame 0 on every symbol
    out_words_zero = {};
    for (int s = 0; s < code_n; s++)
      out_words_zero.push_back(CASE_W'(tb_alog[int'(chdec_words[s])]));
    expected.index = -1;
    expected.short_syms = int'(short_words[0]);
    expected.status = 1;
    expected.iterations = 0;
    expected.changed = 0;
    expected.out_at = -1;
    expected.chdec_at = 0;
    expected.iter_at = -1;
    read_outputs(expected, rows_read);
  endtask

  initial begin
    slot_geom = '0;
    slot_table = '0;
    job = '0;
    chan_value = '0;
    if (!$value$plusargs("case=%s", case_dir)) $fatal(1, "tb_core: +case=DIR missing");
    if (!$value$plusargs("name=%s", case_name)) case_name = case_dir;
    void'($value$plusargs("slot=%d", slot));
    void'($value$plusargs("throughput=%d", throughput_check));
    void'($value$plusargs("alternate=%d", alternate));
    void'($value$plusargs("jobs=%d", job_limit));
    void'($value$plusargs("reset_after=%d", reset_after));
    void'($value$plusargs("zero_iter=%d", zero_iter));

    load_case();
    if (case_nm != NM || code_p > PMAX || code_z < LANES) begin
      $display("[%s] FAIL: case needs NM=%0d GF(%0d) Z=%0d, build has NM=%0d GF_PMAX=%0d LANES=%0d",
               case_name, case_nm, 1 << code_p, code_z, NM, PMAX, LANES);
      failed++;
    end else if (failed == 0) begin
      repeat (3) @(negedge clk);
      rst_n = 1'b1;
      repeat (2) @(negedge clk);
      commit_code(slot);
      if (reset_after > 0) reset_during_decode(reset_after);
      if (zero_iter) zero_iteration_job();
      run_jobs();
    end

    // Give the limits of the default build's schedule, which the deeper GF(256) units exceed
    if (PMAX <= 6)
      $display(
          "[%s] depths: P1 %0d cycles (limit 16), P2 %0d cycles (limit 20), CNU last vector to state %0d to %0d cycles (limit 44)",
          case_name,
          depth_p1,
          depth_p2,
          depth_basis_min,
          depth_basis
      );
    else
      $display(
          "[%s] depths: P1 %0d cycles, P2 %0d cycles, CNU last vector to state %0d to %0d cycles",
          case_name,
          depth_p1,
          depth_p2,
          depth_basis_min,
          depth_basis
      );
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "tb_core: %0d checks failed", failed);
    $finish;
  end

endmodule

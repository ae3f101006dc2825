// Variable-node unit testbench

module tb_vnu;

  parameter int unsigned LANES = 8;
  parameter int unsigned NM = 16;
  parameter int unsigned PMAX = 6;
  parameter int unsigned MAX_RECORDS = 4096;
  parameter int unsigned WATCHDOG = 400000;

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
  /* verilator lint_off UNUSEDPARAM */
  `include "nbl_types.svh"
  /* verilator lint_on UNUSEDPARAM */

  localparam int unsigned EDGE_W = nbl_pkg::EDGE_W;
  localparam int unsigned LLR_W = nbl_pkg::LLR_W;
  localparam int unsigned SIDE_W = 16;
  localparam int unsigned FIELD_BITS = nbl_pkg::FIELD_W;
  localparam int unsigned SYM_W = (PMAX > 6) ? PMAX : 6;

  typedef struct packed {
    logic [FIELD_BITS-1:0] field;
    logic [SYM_W-1:0] exponent;
    logic [EDGE_W-1:0] edge_pos;
    logic [SYM_W-1:0] y_old;
    logic first;
    state_t state;
    vec_t app;
  } p1_in_t;

  typedef struct packed {
    vec_t u;
    logic [SYM_W-1:0] y;
    logic [SYM_W-1:0] app_dec;
  } p1_out_t;

  typedef struct packed {
    logic [FIELD_BITS-1:0] field;
    logic [SYM_W-1:0] exponent;
    logic [EDGE_W-1:0] edge_pos;
    logic [SYM_W-1:0] y_old;
    logic first;
    state_t state_old;
    state_t state_new;
    vec_t app;
  } p2_in_t;

  typedef struct packed {
    vec_t app_new;
    logic [SYM_W-1:0] y_new;
    logic flip;
  } p2_out_t;

  typedef struct packed {
    logic [FIELD_BITS-1:0] field;
    full_t value;
  } init_in_t;

  typedef struct packed {
    vec_t vec;
    logic [SYM_W-1:0] dec;
  } init_out_t;

  logic clk;
  logic rst_n;
  logic [FIELD_BITS-1:0] field_p;
  logic p1_valid;
  logic p2_valid;
  vec_t in_app;
  logic [SYM_W-1:0] in_exponent;
  logic [EDGE_W-1:0] in_edge;
  logic [SYM_W-1:0] in_y_old;
  logic in_first;
  state_t in_state_old;
  state_t in_state_new;
  logic [SIDE_W-1:0] in_side;
  logic init_valid;
  full_t init_value;
  logic [SIDE_W-1:0] init_side;
  logic p1_out_valid;
  logic p2_out_valid;
  logic init_out_valid;
  vec_t out_vec;
  logic [SYM_W-1:0] out_y;
  logic [SYM_W-1:0] out_dec;
  logic [SYM_W-1:0] out_app_dec;
  logic out_flip;
  logic [SIDE_W-1:0] out_side;

  logic [$bits(p1_in_t)-1:0] p1_in_mem[MAX_RECORDS];
  logic [$bits(p1_out_t)-1:0] p1_out_mem[MAX_RECORDS];
  logic [$bits(p2_in_t)-1:0] p2_in_mem[MAX_RECORDS];
  logic [$bits(p2_out_t)-1:0] p2_out_mem[MAX_RECORDS];
  logic [$bits(init_in_t)-1:0] init_in_mem[MAX_RECORDS];
  logic [$bits(init_out_t)-1:0] init_out_mem[MAX_RECORDS];
  logic [31:0] counts[4];
  int unsigned p1_count;
  int unsigned p2_count;
  int unsigned init_count;
  int unsigned cycle;
  int unsigned p1_issue[MAX_RECORDS];
  int unsigned p2_issue[MAX_RECORDS];
  int unsigned init_issue[MAX_RECORDS];
  int unsigned p1_expected;
  int unsigned p2_expected;
  int unsigned init_expected;
  int unsigned p1_seen;
  int unsigned p2_seen;
  int unsigned init_seen;
  int unsigned passed;
  int unsigned failed;
  bit checking;

  nbl_vnu #(
      .CFG   (CFG),
      .SIDE_W(SIDE_W)
  ) dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .field_p       (field_p),
      .p1_valid      (p1_valid),
      .p2_valid      (p2_valid),
      .in_app        (in_app),
      .in_exponent   (in_exponent),
      .in_edge       (in_edge),
      .in_y_old      (in_y_old),
      .in_first      (in_first),
      .in_state_old  (in_state_old),
      .in_state_new  (in_state_new),
      .in_side       (in_side),
      .init_valid    (init_valid),
      .init_value    (init_value),
      .init_side     (init_side),
      .p1_out_valid  (p1_out_valid),
      .p2_out_valid  (p2_out_valid),
      .init_out_valid(init_out_valid),
      .out_vec       (out_vec),
      .out_y         (out_y),
      .out_dec       (out_dec),
      .out_app_dec   (out_app_dec),
      .out_flip      (out_flip),
      .out_side      (out_side)
  );

  // Clock and cycle count
  initial clk = 1'b0;
  always #5 clk = ~clk;

  always @(negedge clk) cycle <= cycle + 1;

  // Stop a hung run
  always @(negedge clk) begin
    if (cycle > WATCHDOG) begin
      $display("tb_vnu: watchdog expired after %0d cycles", cycle);
      $display("%0d passed, %0d failed", passed, failed + 1);
      $fatal(1, "tb_vnu: watchdog");
    end
  end

  // Fill idle inputs with noise so that only valid data counts
  task automatic idle_decode();
    p1_valid = 1'b0;
    p2_valid = 1'b0;
    in_app = vec_t'({$urandom, $urandom, $urandom, $urandom, $urandom, $urandom});
    in_state_old = state_t'({$urandom, $urandom, $urandom, $urandom, $urandom});
    in_state_new = state_t'({$urandom, $urandom, $urandom, $urandom, $urandom});
    in_exponent = SYM_W'($urandom);
    in_edge = EDGE_W'($urandom);
    in_y_old = SYM_W'($urandom);
    in_first = 1'($urandom);
    in_side = SIDE_W'($urandom);
  endtask

  task automatic idle_init();
    init_valid = 1'b0;
    for (int unsigned x = 0; x < Q; x++) init_value[x] = LLR_W'($urandom);
    init_side = SIDE_W'($urandom);
  endtask

  // Drive one record for one cycle, the caller steps the clock
  task automatic drive_p1(input int unsigned index);
    p1_in_t record;
    record = p1_in_t'(p1_in_mem[index]);
    p1_valid = 1'b1;
    in_app = record.app;
    in_state_old = record.state;
    in_exponent = record.exponent;
    in_edge = record.edge_pos;
    in_y_old = record.y_old;
    in_first = record.first;
    in_side = SIDE_W'(index);
    p1_issue[index] = cycle;
    p1_expected++;
  endtask

  task automatic drive_p2(input int unsigned index);
    p2_in_t record;
    record = p2_in_t'(p2_in_mem[index]);
    p2_valid = 1'b1;
    in_app = record.app;
    in_state_old = record.state_old;
    in_state_new = record.state_new;
    in_exponent = record.exponent;
    in_edge = record.edge_pos;
    in_y_old = record.y_old;
    in_first = record.first;
    in_side = SIDE_W'(index);
    p2_issue[index] = cycle;
    p2_expected++;
  endtask

  task automatic drive_init(input int unsigned index);
    init_in_t record;
    record = init_in_t'(init_in_mem[index]);
    init_valid = 1'b1;
    init_value = record.value;
    init_side = SIDE_W'(index);
    init_issue[index] = cycle;
    init_expected++;
  endtask

  // Compare the outputs with the model once out of reset
  always @(negedge clk) begin
    if (checking && rst_n && (32'(p1_out_valid) + 32'(p2_out_valid) + 32'(init_out_valid) > 1)) begin
      failed++;
      $display("tb_vnu: FAIL several output kinds in one cycle (cycle %0d)", cycle);
    end
    if (checking && rst_n && p1_out_valid && p1_seen >= p1_expected) begin
      failed++;
      $display("tb_vnu: FAIL unexpected phase-1 output (cycle %0d)", cycle);
    end else if (checking && rst_n && p1_out_valid) begin
      p1_out_t want;
      int unsigned index;
      index = 32'(out_side);
      want  = p1_out_t'(p1_out_mem[index]);
      p1_seen++;
      if (out_vec !== want.u || out_y !== want.y || out_app_dec !== want.app_dec
          || cycle - p1_issue[index] != dut.VNU_LAT) begin
        failed++;
        $display("tb_vnu: FAIL phase 1 record %0d latency %0d", index, cycle - p1_issue[index]);
        $display("  got  u %h y %0d app_dec %0d", out_vec, out_y, out_app_dec);
        $display("  want u %h y %0d app_dec %0d", want.u, want.y, want.app_dec);
      end else begin
        passed++;
      end
    end
    if (checking && rst_n && p2_out_valid && p2_seen >= p2_expected) begin
      failed++;
      $display("tb_vnu: FAIL unexpected phase-2 output (cycle %0d)", cycle);
    end else if (checking && rst_n && p2_out_valid) begin
      p2_out_t want;
      int unsigned index;
      index = 32'(out_side);
      want  = p2_out_t'(p2_out_mem[index]);
      p2_seen++;
      if (out_vec !== want.app_new || out_y !== want.y_new || out_flip !== want.flip
          || cycle - p2_issue[index] != dut.VNU_LAT) begin
        failed++;
        $display("tb_vnu: FAIL phase 2 record %0d latency %0d", index, cycle - p2_issue[index]);
        $display("  got  app %h y_new %0d flip %0d", out_vec, out_y, out_flip);
        $display("  want app %h y_new %0d flip %0d", want.app_new, want.y_new, want.flip);
      end else begin
        passed++;
      end
    end
    if (checking && rst_n && init_out_valid && init_seen >= init_expected) begin
      failed++;
      $display("tb_vnu: FAIL unexpected channel-vector output (cycle %0d)", cycle);
    end else if (checking && rst_n && init_out_valid) begin
      init_out_t   want;
      int unsigned index;
      index = 32'(out_side);
      want  = init_out_t'(init_out_mem[index]);
      init_seen++;
      if (out_vec !== want.vec || out_dec !== want.dec || cycle - init_issue[index] != dut.INIT_LAT)
      begin
        failed++;
        $display("tb_vnu: FAIL channel vector record %0d latency %0d", index,
                 cycle - init_issue[index]);
        $display("  got  vec %h dec %0d", out_vec, out_dec);
        $display("  want vec %h dec %0d", want.vec, want.dec);
      end else begin
        passed++;
      end
    end
  end

  // Wait until every vector sent has come out
  task automatic drain();
    int unsigned waited;
    waited = 0;
    while ((p1_seen != p1_expected || p2_seen != p2_expected || init_seen != init_expected)
           && waited < 100) begin
      @(negedge clk);
      waited++;
    end
    if (p1_seen != p1_expected || p2_seen != p2_expected || init_seen != init_expected) begin
      failed++;
      $display("tb_vnu: FAIL %0d phase-1, %0d phase-2 and %0d channel-vector outputs missing",
               p1_expected - p1_seen, p2_expected - p2_seen, init_expected - init_seen);
      p1_seen   = p1_expected;
      p2_seen   = p2_expected;
      init_seen = init_expected;
    end
    repeat (dut.VNU_LAT + 2) @(negedge clk);
  endtask

  // Field of a record, held in its top bits
  function automatic logic [FIELD_BITS-1:0] p1_field(input int unsigned index);
    return p1_in_mem[index][$bits(p1_in_t)-1-:FIELD_BITS];
  endfunction

  function automatic logic [FIELD_BITS-1:0] p2_field(input int unsigned index);
    return p2_in_mem[index][$bits(p2_in_t)-1-:FIELD_BITS];
  endfunction

  function automatic logic [FIELD_BITS-1:0] init_field(input int unsigned index);
    return init_in_mem[index][$bits(init_in_t)-1-:FIELD_BITS];
  endfunction

  // Find the end of the records of one field
  function automatic int unsigned p1_group_end(input int unsigned start);
    int unsigned index;
    index = start;
    while (index < p1_count && p1_field(index) == p1_field(start)) index++;
    return index;
  endfunction

  function automatic int unsigned p2_group_end(input int unsigned start);
    int unsigned index;
    index = start;
    while (index < p2_count && p2_field(index) == p2_field(start)) index++;
    return index;
  endfunction

  function automatic int unsigned init_group_end(input int unsigned start);
    int unsigned index;
    index = start;
    while (index < init_count && init_field(index) == init_field(start)) index++;
    return index;
  endfunction

  // Run both phases on the slot schedule, phase 1 in cycle 0 and phase 2 in cycle 2, with random
  // empty slots on either phase
  task automatic run_decode(input int unsigned p1_first, input int unsigned p1_last,
                            input int unsigned p2_first, input int unsigned p2_last,
                            input int unsigned skip_percent);
    int unsigned p1_next;
    int unsigned p2_next;
    p1_next = p1_first;
    p2_next = p2_first;
    while (p1_next < p1_last || p2_next < p2_last) begin
      if (p1_next < p1_last && ($urandom % 100) >= skip_percent) begin
        drive_p1(p1_next);
        p1_next++;
      end
      @(negedge clk);
      idle_decode();
      @(negedge clk);
      if (p2_next < p2_last && ($urandom % 100) >= skip_percent) begin
        drive_p2(p2_next);
        p2_next++;
      end
      @(negedge clk);
      idle_decode();
      @(negedge clk);
    end
  endtask

  // Send channel vectors every second cycle, with random longer gaps
  task automatic run_init(input int unsigned first_index, input int unsigned last_index);
    for (int unsigned index = first_index; index < last_index; index++) begin
      drive_init(index);
      @(negedge clk);
      idle_init();
      repeat (($urandom % 4 == 0) ? 1 + $urandom % 3 : 1) @(negedge clk);
    end
  endtask

  // Apply reset in mid-traffic, then send vectors in the first cycle after it
  task automatic reset_test();
    $display("tb_vnu: reset with vectors in flight");
    checking = 1'b0;
    drive_p1(0);
    @(negedge clk);
    idle_decode();
    @(negedge clk);
    drive_p2(0);
    @(negedge clk);
    idle_decode();
    repeat (5) @(negedge clk);
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    p1_expected = 0;
    p2_expected = 0;
    init_expected = 0;
    p1_seen = 0;
    p2_seen = 0;
    init_seen = 0;
    checking = 1'b1;
    rst_n = 1'b1;
    drive_p1(1);
    @(negedge clk);
    idle_decode();
    @(negedge clk);
    drive_p2(1);
    @(negedge clk);
    idle_decode();
    drain();
    checking = 1'b0;
    run_init(0, 2);
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    init_expected = 0;
    init_seen = 0;
    checking = 1'b1;
    rst_n = 1'b1;
    run_init(2, 4);
    drain();
  endtask

  initial begin
    string dir;
    int unsigned p1_start;
    int unsigned p2_start;
    int unsigned init_start;
    int unsigned p1_end;
    int unsigned p2_end;
    int unsigned init_end;

    cycle = 0;
    passed = 0;
    failed = 0;
    p1_expected = 0;
    p2_expected = 0;
    init_expected = 0;
    p1_seen = 0;
    p2_seen = 0;
    init_seen = 0;
    checking = 1'b1;
    if (!$value$plusargs("vectors=%s", dir)) $fatal(1, "tb_vnu: +vectors=DIR missing");
    if ($test$plusargs("trace")) begin
      $dumpfile("tb_vnu.vcd");
      $dumpvars(0, tb_vnu);
    end
    $readmemh({dir, "/counts.hex"}, counts);
    p1_count   = counts[0];
    p2_count   = counts[1];
    init_count = counts[3];
    if (p1_count == 0 || p2_count == 0 || init_count == 0 || p1_count > MAX_RECORDS
        || p2_count > MAX_RECORDS || init_count > MAX_RECORDS) begin
      $display("0 passed, 1 failed");
      $fatal(1, "tb_vnu: bad record counts %0d %0d %0d", p1_count, p2_count, init_count);
    end
    $readmemh({dir, "/p1_in.hex"}, p1_in_mem, 0, p1_count - 1);
    $readmemh({dir, "/p1_out.hex"}, p1_out_mem, 0, p1_count - 1);
    $readmemh({dir, "/p2_in.hex"}, p2_in_mem, 0, p2_count - 1);
    $readmemh({dir, "/p2_out.hex"}, p2_out_mem, 0, p2_count - 1);
    $readmemh({dir, "/init_in.hex"}, init_in_mem, 0, init_count - 1);
    $readmemh({dir, "/init_out.hex"}, init_out_mem, 0, init_count - 1);
    $display(
        "tb_vnu: NM=%0d GF_PMAX=%0d, %0d phase-1, %0d phase-2 and %0d channel-vector records, latencies %0d and %0d",
        NM, PMAX, p1_count, p2_count, init_count, dut.VNU_LAT, dut.INIT_LAT);

    // Reset with noise on every input
    rst_n = 1'b0;
    idle_decode();
    idle_init();
    field_p = p1_field(0);
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    repeat (2) @(negedge clk);

    reset_test();

    // Run each field: both phases in full slots, then with empty slots, then the channel vectors
    p1_start   = 0;
    p2_start   = 0;
    init_start = 0;
    while (p1_start < p1_count || p2_start < p2_count) begin
      int unsigned p1_mid;
      int unsigned p2_mid;
      p1_end   = p1_group_end(p1_start);
      p2_end   = p2_group_end(p2_start);
      init_end = init_group_end(init_start);
      p1_mid   = (p1_start + p1_end) / 2;
      p2_mid   = (p2_start + p2_end) / 2;
      field_p  = p1_field(p1_start);
      if (init_field(init_start) != field_p) $fatal(1, "tb_vnu: record files out of step");
      $display("tb_vnu: GF(%0d), phase-1 records %0d to %0d, phase-2 records %0d to %0d",
               1 << field_p, p1_start, p1_end - 1, p2_start, p2_end - 1);
      @(negedge clk);
      run_decode(p1_start, p1_mid, p2_start, p2_mid, 0);
      run_decode(p1_mid, p1_end, p2_mid, p2_end, 25);
      drain();
      $display("tb_vnu: GF(%0d), channel-vector records %0d to %0d", 1 << field_p, init_start,
               init_end - 1);
      run_init(init_start, init_end);
      drain();
      $display("tb_vnu: %0d passed, %0d failed so far", passed, failed);
      p1_start   = p1_end;
      p2_start   = p2_end;
      init_start = init_end;
    end

    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "tb_vnu: failures");
    $finish;
  end

endmodule

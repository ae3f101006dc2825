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
      LITE_DATA_W: 32
  };
  localparam int unsigned P = PMAX;
  localparam int unsigned Q = 1 << P;
  /* verilator lint_off UNUSEDPARAM */
  `include "nbl_types.svh"
  /* verilator lint_on UNUSEDPARAM */

  localparam int unsigned EDGE_W = nbl_pkg::EDGE_W;
  localparam int unsigned SIDE_W = 16;

  typedef struct packed {
    logic [2:0] field;
    logic [5:0] exponent;
    logic [EDGE_W-1:0] edge_pos;
    logic [5:0] y_old;
    logic first;
    state_t state;
    vec_t app;
  } p1_in_t;

  typedef struct packed {
    vec_t u;
    logic [5:0] y;
    logic [5:0] app_dec;
  } p1_out_t;

  typedef struct packed {
    logic [2:0] field;
    logic [5:0] exponent;
    logic [EDGE_W-1:0] edge_pos;
    logic [5:0] y_old;
    logic first;
    state_t state_old;
    state_t state_new;
    vec_t app;
  } p2_in_t;

  typedef struct packed {
    vec_t app_new;
    logic [5:0] y_new;
    logic flip;
  } p2_out_t;

  logic clk;
  logic rst_n;
  logic [2:0] field_p;

  logic p1_valid;
  vec_t p1_app;
  logic [5:0] p1_exponent;
  logic [EDGE_W-1:0] p1_edge;
  logic [5:0] p1_y_old;
  logic p1_first;
  state_t p1_state;
  logic [SIDE_W-1:0] p1_side;
  logic p1_out_valid;
  vec_t p1_u;
  logic [5:0] p1_y;
  logic [5:0] p1_app_dec;
  logic [SIDE_W-1:0] p1_out_side;

  logic p2_valid;
  vec_t p2_app;
  logic [5:0] p2_exponent;
  logic [EDGE_W-1:0] p2_edge;
  logic [5:0] p2_y_old;
  logic p2_first;
  state_t p2_state_old;
  state_t p2_state_new;
  logic [SIDE_W-1:0] p2_side;
  logic p2_out_valid;
  vec_t p2_app_new;
  logic [5:0] p2_y_new;
  logic p2_flip;
  logic [SIDE_W-1:0] p2_out_side;

  logic [$bits(p1_in_t)-1:0] p1_in_mem[MAX_RECORDS];
  logic [$bits(p1_out_t)-1:0] p1_out_mem[MAX_RECORDS];
  logic [$bits(p2_in_t)-1:0] p2_in_mem[MAX_RECORDS];
  logic [$bits(p2_out_t)-1:0] p2_out_mem[MAX_RECORDS];
  logic [31:0] counts[3];

  int unsigned p1_count;
  int unsigned p2_count;
  int unsigned cycle;
  int unsigned p1_issue[MAX_RECORDS];
  int unsigned p2_issue[MAX_RECORDS];
  int unsigned p1_expected;
  int unsigned p2_expected;
  int unsigned p1_seen;
  int unsigned p2_seen;
  int unsigned passed;
  int unsigned failed;
  bit checking;

  nbl_vnu #(
      .CFG   (CFG),
      .SIDE_W(SIDE_W)
  ) dut (
      .clk         (clk),
      .rst_n       (rst_n),
      .field_p     (field_p),
      .p1_valid    (p1_valid),
      .p1_app      (p1_app),
      .p1_exponent (p1_exponent),
      .p1_edge     (p1_edge),
      .p1_y_old    (p1_y_old),
      .p1_first    (p1_first),
      .p1_state    (p1_state),
      .p1_side     (p1_side),
      .p1_out_valid(p1_out_valid),
      .p1_u        (p1_u),
      .p1_y        (p1_y),
      .p1_app_dec  (p1_app_dec),
      .p1_out_side (p1_out_side),
      .p2_valid    (p2_valid),
      .p2_app      (p2_app),
      .p2_exponent (p2_exponent),
      .p2_edge     (p2_edge),
      .p2_y_old    (p2_y_old),
      .p2_first    (p2_first),
      .p2_state_old(p2_state_old),
      .p2_state_new(p2_state_new),
      .p2_side     (p2_side),
      .p2_out_valid(p2_out_valid),
      .p2_app_new  (p2_app_new),
      .p2_y_new    (p2_y_new),
      .p2_flip     (p2_flip),
      .p2_out_side (p2_out_side)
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
  task automatic idle_p1();
    p1_valid = 1'b0;
    p1_app = vec_t'({$urandom, $urandom, $urandom, $urandom, $urandom, $urandom});
    p1_state = state_t'({$urandom, $urandom, $urandom, $urandom, $urandom});
    p1_exponent = 6'($urandom);
    p1_edge = EDGE_W'($urandom);
    p1_y_old = 6'($urandom);
    p1_first = 1'($urandom);
    p1_side = SIDE_W'($urandom);
  endtask

  task automatic idle_p2();
    p2_valid = 1'b0;
    p2_app = vec_t'({$urandom, $urandom, $urandom, $urandom, $urandom, $urandom});
    p2_state_old = state_t'({$urandom, $urandom, $urandom, $urandom, $urandom});
    p2_state_new = state_t'({$urandom, $urandom, $urandom, $urandom, $urandom});
    p2_exponent = 6'($urandom);
    p2_edge = EDGE_W'($urandom);
    p2_y_old = 6'($urandom);
    p2_first = 1'($urandom);
    p2_side = SIDE_W'($urandom);
  endtask

  // Drive one phase-1 record for one cycle
  task automatic send_p1(input int unsigned index);
    p1_in_t record;
    record = p1_in_t'(p1_in_mem[index]);
    p1_valid = 1'b1;
    p1_app = record.app;
    p1_state = record.state;
    p1_exponent = record.exponent;
    p1_edge = record.edge_pos;
    p1_y_old = record.y_old;
    p1_first = record.first;
    p1_side = SIDE_W'(index);
    p1_issue[index] = cycle;
    p1_expected++;
    @(negedge clk);
    idle_p1();
  endtask

  task automatic send_p2(input int unsigned index);
    p2_in_t record;
    record = p2_in_t'(p2_in_mem[index]);
    p2_valid = 1'b1;
    p2_app = record.app;
    p2_state_old = record.state_old;
    p2_state_new = record.state_new;
    p2_exponent = record.exponent;
    p2_edge = record.edge_pos;
    p2_y_old = record.y_old;
    p2_first = record.first;
    p2_side = SIDE_W'(index);
    p2_issue[index] = cycle;
    p2_expected++;
    @(negedge clk);
    idle_p2();
  endtask

  // Leave 3 to 6 idle cycles after a vector, mostly the minimum
  task automatic gap();
    int unsigned extra;
    extra = ($urandom % 4 == 0) ? $urandom % 4 : 0;
    repeat (3 + extra) @(negedge clk);
  endtask

  // Feed a range of records on one phase
  task automatic drive_p1(input int unsigned first_index, input int unsigned last_index);
    repeat ($urandom % 4) @(negedge clk);
    for (int unsigned i = first_index; i < last_index; i++) begin
      send_p1(i);
      gap();
    end
  endtask

  task automatic drive_p2(input int unsigned first_index, input int unsigned last_index);
    repeat ($urandom % 4) @(negedge clk);
    for (int unsigned i = first_index; i < last_index; i++) begin
      send_p2(i);
      gap();
    end
  endtask

  // Compare the outputs with the model once out of reset
  always @(negedge clk) begin
    if (checking && rst_n && p1_out_valid && p1_seen >= p1_expected) begin
      failed++;
      $display("tb_vnu: FAIL unexpected phase-1 output (cycle %0d)", cycle);
    end else if (checking && rst_n && p1_out_valid) begin
      p1_out_t want;
      int unsigned index;
      index = 32'(p1_out_side);
      want  = p1_out_t'(p1_out_mem[index]);
      p1_seen++;
      if (p1_u !== want.u || p1_y !== want.y || p1_app_dec !== want.app_dec
          || cycle - p1_issue[index] != dut.P1_LAT) begin
        failed++;
        $display("tb_vnu: FAIL phase 1 record %0d latency %0d", index, cycle - p1_issue[index]);
        $display("  got  u %h y %0d app_dec %0d", p1_u, p1_y, p1_app_dec);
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
      index = 32'(p2_out_side);
      want  = p2_out_t'(p2_out_mem[index]);
      p2_seen++;
      if (p2_app_new !== want.app_new || p2_y_new !== want.y_new || p2_flip !== want.flip
          || cycle - p2_issue[index] != dut.P2_LAT) begin
        failed++;
        $display("tb_vnu: FAIL phase 2 record %0d latency %0d", index, cycle - p2_issue[index]);
        $display("  got  app %h y_new %0d flip %0d", p2_app_new, p2_y_new, p2_flip);
        $display("  want app %h y_new %0d flip %0d", want.app_new, want.y_new, want.flip);
      end else begin
        passed++;
      end
    end
  end

  // Wait until every vector sent has come out
  task automatic drain();
    int unsigned waited;
    waited = 0;
    while ((p1_seen != p1_expected || p2_seen != p2_expected) && waited < 100) begin
      @(negedge clk);
      waited++;
    end
    if (p1_seen != p1_expected || p2_seen != p2_expected) begin
      failed++;
      $display("tb_vnu: FAIL %0d phase-1 and %0d phase-2 outputs missing", p1_expected - p1_seen,
               p2_expected - p2_seen);
      p1_seen = p1_expected;
      p2_seen = p2_expected;
    end
    repeat (dut.P2_LAT + 2) @(negedge clk);
  endtask

  // Field of a record, held in its top bits
  function automatic logic [2:0] p1_field(input int unsigned index);
    return p1_in_mem[index][$bits(p1_in_t)-1-:3];
  endfunction

  function automatic logic [2:0] p2_field(input int unsigned index);
    return p2_in_mem[index][$bits(p2_in_t)-1-:3];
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

  // Apply reset in mid-traffic, then send vectors in the first cycle after it
  task automatic reset_test(input int unsigned p1_index, input int unsigned p2_index);
    $display("tb_vnu: reset with vectors in flight");
    checking = 1'b0;
    fork
      begin
        send_p1(p1_index);
        gap();
        send_p1(p1_index + 1);
      end
      begin
        @(negedge clk);
        send_p2(p2_index);
      end
    join
    repeat (2) @(negedge clk);
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    p1_expected = 0;
    p2_expected = 0;
    p1_seen = 0;
    p2_seen = 0;
    checking = 1'b1;
    rst_n = 1'b1;
    fork
      send_p1(p1_index + 2);
      send_p2(p2_index + 1);
    join
    drain();
  endtask

  initial begin
    string dir;
    int unsigned p1_start;
    int unsigned p2_start;
    int unsigned p1_end;
    int unsigned p2_end;

    cycle = 0;
    passed = 0;
    failed = 0;
    p1_expected = 0;
    p2_expected = 0;
    p1_seen = 0;
    p2_seen = 0;
    checking = 1'b1;
    if (!$value$plusargs("vectors=%s", dir)) $fatal(1, "tb_vnu: +vectors=DIR missing");
    if ($test$plusargs("trace")) begin
      $dumpfile("tb_vnu.vcd");
      $dumpvars(0, tb_vnu);
    end
    $readmemh({dir, "/counts.hex"}, counts);
    p1_count = counts[0];
    p2_count = counts[1];
    if (p1_count == 0 || p2_count == 0 || p1_count > MAX_RECORDS || p2_count > MAX_RECORDS) begin
      $display("0 passed, 1 failed");
      $fatal(1, "tb_vnu: bad record counts %0d %0d", p1_count, p2_count);
    end
    $readmemh({dir, "/p1_in.hex"}, p1_in_mem, 0, p1_count - 1);
    $readmemh({dir, "/p1_out.hex"}, p1_out_mem, 0, p1_count - 1);
    $readmemh({dir, "/p2_in.hex"}, p2_in_mem, 0, p2_count - 1);
    $readmemh({dir, "/p2_out.hex"}, p2_out_mem, 0, p2_count - 1);
    $display(
        "tb_vnu: NM=%0d GF_PMAX=%0d, %0d phase-1 and %0d phase-2 records, latencies %0d and %0d",
        NM, PMAX, p1_count, p2_count, dut.P1_LAT, dut.P2_LAT);

    // Reset with noise on every input
    rst_n = 1'b0;
    idle_p1();
    idle_p2();
    field_p = p1_field(0);
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    repeat (2) @(negedge clk);

    reset_test(0, 0);

    // Run each field with both phases streaming independently
    p1_start = 0;
    p2_start = 0;
    while (p1_start < p1_count || p2_start < p2_count) begin
      p1_end  = p1_group_end(p1_start);
      p2_end  = p2_group_end(p2_start);
      field_p = p1_field(p1_start);
      $display("tb_vnu: GF(%0d), phase-1 records %0d to %0d, phase-2 records %0d to %0d",
               1 << field_p, p1_start, p1_end - 1, p2_start, p2_end - 1);
      @(negedge clk);
      fork
        drive_p1(p1_start, p1_end);
        drive_p2(p2_start, p2_end);
      join
      drain();
      $display("tb_vnu: %0d passed, %0d failed so far", passed, failed);
      p1_start = p1_end;
      p2_start = p2_end;
    end

    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "tb_vnu: failures");
    $finish;
  end

endmodule

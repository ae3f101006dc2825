// Radix select and pack testbench at one vector every two cycles

module tb_rsel;

  parameter int unsigned LANES = 8;
  parameter int unsigned NM = 16;
  parameter int unsigned PMAX = 6;
  parameter int unsigned MAX_RECORDS = 4096;
  parameter int unsigned WATCHDOG = 100000;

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

  localparam int unsigned SIDE_W = 16;
  localparam int unsigned FIELD_BITS = nbl_pkg::FIELD_W;
  localparam int unsigned SYM_W = (PMAX > 6) ? PMAX : 6;

  typedef struct packed {
    logic [FIELD_BITS-1:0] field;
    logic [SYM_W-1:0] rotate;
    full_t value;
  } select_in_t;

  typedef struct packed {
    logic [Q-1:0] mask;
    logic [SYM_W-1:0] dec;
    vec_t vec;
  } select_out_t;

  logic clk;
  logic rst_n;
  logic in_valid;
  logic [FIELD_BITS-1:0] field_p;
  logic [Q-1:0] field_set;
  logic [SYM_W-1:0] in_rotate;
  full_t in_value;
  logic [SIDE_W-1:0] in_side;
  logic select_valid;
  logic [Q-1:0] select_mask;
  logic [SYM_W-1:0] select_dec;
  logic [Q/2-1:0] select_half_listed;
  logic [Q/2-1:0][nbl_pkg::LLR_W-1:0] select_half_value;
  logic [SIDE_W-1:0] select_side;
  logic [FIELD_BITS-1:0] select_field;
  logic pack_valid;
  vec_t pack_vec;
  logic [SIDE_W-1:0] pack_side;

  logic [$bits(select_in_t)-1:0] in_mem[MAX_RECORDS];
  logic [$bits(select_out_t)-1:0] out_mem[MAX_RECORDS];
  logic [31:0] counts[4];
  int unsigned count;
  int unsigned cycle;
  int unsigned issue[MAX_RECORDS];
  int unsigned sent;
  int unsigned selected;
  int unsigned packed_count;
  int unsigned passed;
  int unsigned failed;

  // Mark the symbols of the field for the select
  always_comb begin
    for (int unsigned x = 0; x < Q; x++)
    field_set[x] = nbl_pkg::in_field(x, nbl_pkg::FIELD_W'(field_p));
  end

  nbl_rsel #(
      .CFG   (CFG),
      .SIDE_W(SIDE_W + FIELD_BITS)
  ) dut_select (
      .clk            (clk),
      .rst_n          (rst_n),
      .in_valid       (in_valid),
      .field_p        (field_p),
      .field_set      (field_set),
      .in_rotate      (in_rotate),
      .in_value       (in_value),
      .in_floor       ('0),
      .in_side        ({field_p, in_side}),
      .out_valid      (select_valid),
      .out_mask       (select_mask),
      .out_dec        (select_dec),
      .out_side       ({select_field, select_side}),
      .out_half_listed(select_half_listed),
      .out_half_value (select_half_value)
  );

  nbl_vec_pack #(
      .CFG   (CFG),
      .SIDE_W(SIDE_W)
  ) dut_pack (
      .clk           (clk),
      .rst_n         (rst_n),
      .in_valid      (select_valid),
      .field_p       (select_field),
      .in_mask       (select_mask),
      .in_dec        (select_dec),
      .in_floor      ('0),
      .in_side       (select_side),
      .in_half_listed(select_half_listed),
      .in_half_value (select_half_value),
      .out_valid     (pack_valid),
      .out_vec       (pack_vec),
      .out_side      (pack_side)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  always @(negedge clk) cycle <= cycle + 1;

  // Stop a hung run
  always @(negedge clk) begin
    if (cycle > WATCHDOG) begin
      $display("tb_rsel: watchdog expired after %0d cycles", cycle);
      $display("%0d passed, %0d failed", passed, failed + 1);
      $fatal(1, "tb_rsel: watchdog");
    end
  end

  // Compare the mask and decision, then the packed vector, once out of reset
  always @(negedge clk) begin
    if (rst_n && select_valid) begin
      select_out_t want;
      int unsigned index;
      index = 32'(select_side);
      want  = select_out_t'(out_mem[index]);
      selected++;
      if (select_mask !== want.mask || select_dec !== want.dec
          || cycle - issue[index] != dut_select.RSEL_LAT) begin
        failed++;
        $display("tb_rsel: FAIL select record %0d latency %0d", index, cycle - issue[index]);
        $display("  got  mask %h dec %0d", select_mask, select_dec);
        $display("  want mask %h dec %0d", want.mask, want.dec);
      end else begin
        passed++;
      end
    end
    if (rst_n && pack_valid) begin
      select_out_t want;
      int unsigned index;
      index = 32'(pack_side);
      want  = select_out_t'(out_mem[index]);
      packed_count++;
      if (pack_vec !== want.vec
          || cycle - issue[index] != dut_select.RSEL_LAT + dut_pack.PACK_LAT) begin
        failed++;
        $display("tb_rsel: FAIL pack record %0d latency %0d", index, cycle - issue[index]);
        $display("  got  %h", pack_vec);
        $display("  want %h", want.vec);
      end else begin
        passed++;
      end
    end
  end

  initial begin
    string dir;
    select_in_t record;

    cycle = 0;
    passed = 0;
    failed = 0;
    sent = 0;
    selected = 0;
    packed_count = 0;
    if (!$value$plusargs("vectors=%s", dir)) $fatal(1, "tb_rsel: +vectors=DIR missing");
    $readmemh({dir, "/counts.hex"}, counts);
    count = counts[2];
    if (count == 0 || count > MAX_RECORDS) begin
      $display("0 passed, 1 failed");
      $fatal(1, "tb_rsel: bad record count %0d", count);
    end
    $readmemh({dir, "/sel_in.hex"}, in_mem, 0, count - 1);
    $readmemh({dir, "/sel_out.hex"}, out_mem, 0, count - 1);
    $display("tb_rsel: NM=%0d GF_PMAX=%0d, %0d records", NM, PMAX, count);

    rst_n = 1'b0;
    in_valid = 1'b0;
    in_value = full_t'({$urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom});
    in_rotate = SYM_W'($urandom);
    in_side = '0;
    field_p = FIELD_BITS'(4);
    repeat (4) @(negedge clk);
    rst_n = 1'b1;

    // Send every second cycle, with a longer gap now and then
    for (int unsigned i = 0; i < count; i++) begin
      record = select_in_t'(in_mem[i]);
      in_valid = 1'b1;
      field_p = record.field;
      in_rotate = record.rotate;
      in_value = record.value;
      in_side = SIDE_W'(i);
      issue[i] = cycle;
      sent++;
      @(negedge clk);
      in_valid  = 1'b0;
      in_value  = full_t'({$urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom});
      in_rotate = SYM_W'($urandom);
      @(negedge clk);
      if ($urandom % 8 == 0) @(negedge clk);
      if (i % 100 == 99) $display("tb_rsel: %0d records sent", i + 1);
    end
    repeat (10) @(negedge clk);
    if (selected != sent || packed_count != sent) begin
      failed++;
      $display("tb_rsel: FAIL %0d sent, %0d selected, %0d packed", sent, selected, packed_count);
    end

    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "tb_rsel: failures");
    $finish;
  end

endmodule

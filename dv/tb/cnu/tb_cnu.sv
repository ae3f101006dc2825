// Check-node unit testbench

module tb_cnu #(
    parameter int unsigned NM   = 16,
    parameter int unsigned PMAX = 6
);

  localparam int unsigned LANES = nbl_pkg::CFG_DEFAULT.LANES;
  localparam nbl_pkg::cfg_t CFG = '{
      LANES: LANES,
      NM: NM,
      GF_PMAX: PMAX,
      AXI_ADDR_W: nbl_pkg::CFG_DEFAULT.AXI_ADDR_W,
      AXI_DATA_W: nbl_pkg::CFG_DEFAULT.AXI_DATA_W,
      AXI_ID_W: nbl_pkg::CFG_DEFAULT.AXI_ID_W,
      LITE_ADDR_W: nbl_pkg::CFG_DEFAULT.LITE_ADDR_W,
      LITE_DATA_W: nbl_pkg::CFG_DEFAULT.LITE_DATA_W,
      SLOTS: nbl_pkg::CFG_DEFAULT.SLOTS,
      SLOT_ENTRIES: nbl_pkg::CFG_DEFAULT.SLOT_ENTRIES,
      PIPES: nbl_pkg::CFG_DEFAULT.PIPES
  };
  localparam int unsigned P = PMAX;
  localparam int unsigned Q = 1 << P;
  /* verilator lint_off UNUSEDPARAM */
  `include "nbl_types.svh"
  /* verilator lint_on UNUSEDPARAM */

  localparam int unsigned LLR_W = nbl_pkg::LLR_W;
  localparam int unsigned EDGE_W = nbl_pkg::EDGE_W;
  localparam int unsigned VEC_W = $bits(vec_t);
  localparam int unsigned STATE_W = $bits(state_t);
  localparam int unsigned EDGE_REC_W = VEC_W + 14;
  localparam int unsigned ROW_REC_W = STATE_W + 36;
  localparam int unsigned CHECK_REC_W = Q * LLR_W + 29;
  localparam int unsigned MAX_ROWS = 1024;
  localparam int unsigned MAX_EDGES = 16384;
  localparam int unsigned MAX_CHECKS = 8192;
  localparam int unsigned SLICE = Q / 4;
  localparam int unsigned MODE_GAPS = 1;
  localparam int unsigned MODE_BACKPRESSURE = 2;
  localparam int unsigned MODE_MEASURE = 4;
  localparam int unsigned NO_FLUSH = 63;
  localparam int unsigned WATCHDOG = 4000;
  localparam int unsigned FIELD_W = nbl_pkg::FIELD_W;
  // Limit the basis latency at GF_PMAX 8 to the 64 cycles of a row of degree 16, the smallest
  // degree at which a GF(256) row must not stall the lane
  localparam int unsigned LATENCY_LIMIT = (P > 6) ? 64 : 44;

  // Vectors
  logic [EDGE_REC_W-1:0] edge_mem[MAX_EDGES];
  logic [ROW_REC_W-1:0] row_mem[MAX_ROWS];
  logic [CHECK_REC_W-1:0] check_mem[MAX_CHECKS];
  logic [31:0] count_mem[3];
  int unsigned row_count;
  int unsigned edge_count;
  int unsigned check_count;

  // Device under test
  logic clk;
  logic rst_n;
  logic [FIELD_W-1:0] field_p;
  logic flush;
  logic in_valid;
  logic in_ready;
  vec_t in_u;
  logic [P-1:0] in_y;
  logic [EDGE_W-1:0] in_edge;
  logic in_last;
  logic out_valid;
  logic out_ready;
  state_t out_state;

  nbl_cnu #(
      .CFG(CFG)
  ) u_dut (
      .clk      (clk),
      .rst_n    (rst_n),
      .field_p  (field_p),
      .flush    (flush),
      .in_valid (in_valid),
      .in_ready (in_ready),
      .in_u     (in_u),
      .in_y     (in_y),
      .in_edge  (in_edge),
      .in_last  (in_last),
      .out_valid(out_valid),
      .out_ready(out_ready),
      .out_state(out_state)
  );

  // Recovery, whole vector and quarter slices
  logic [FIELD_W-1:0] rec_field;
  state_t rec_state;
  logic [P-1:0] rec_y;
  logic [EDGE_W-1:0] rec_edge;
  logic [P-1:0] rec_base;
  logic [Q-1:0][LLR_W-1:0] rec_full;
  logic [SLICE-1:0][LLR_W-1:0] rec_slice;

  nbl_recover #(
      .CFG(CFG)
  ) u_recover_full (
      .field_p (rec_field),
      .state   (rec_state),
      .y_index (rec_y),
      .edge_pos(rec_edge),
      .sym_base('0),
      .c2v     (rec_full)
  );

  nbl_recover #(
      .CFG  (CFG),
      .WIDTH(SLICE)
  ) u_recover_slice (
      .field_p (rec_field),
      .state   (rec_state),
      .y_index (rec_y),
      .edge_pos(rec_edge),
      .sym_base(rec_base),
      .c2v     (rec_slice)
  );

  // Scoreboard
  int unsigned passed;
  int unsigned failed;
  int unsigned dropped;
  int unsigned expect_queue[$];
  longint unsigned cycle;
  longint unsigned last_progress;
  longint unsigned first_accept[MAX_ROWS];
  longint unsigned last_accept[MAX_ROWS];
  longint unsigned out_cycle[MAX_ROWS];
  logic backpressure_seen[MAX_ROWS];
  logic received[MAX_ROWS];
  int unsigned current_row;
  logic random_ready;
  int unsigned max_latency;
  int unsigned max_latency_row;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // Row record fields, indexed by int although records are fewer
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic state_t row_state(int unsigned row);
    return state_t'(row_mem[row][STATE_W-1:0]);
  endfunction

  function automatic int unsigned row_first_edge(int unsigned row);
    return 32'(row_mem[row][STATE_W+:16]);
  endfunction

  function automatic int unsigned row_mode(int unsigned row);
    return 32'(row_mem[row][STATE_W+16+:4]);
  endfunction

  function automatic int unsigned row_flush_at(int unsigned row);
    return 32'(row_mem[row][STATE_W+20+:6]);
  endfunction

  function automatic int unsigned row_dc(int unsigned row);
    return 32'(row_mem[row][STATE_W+26+:6]);
  endfunction

  function automatic logic [FIELD_W-1:0] row_field(int unsigned row);
    return FIELD_W'(row_mem[row][STATE_W+32+:4]);
  endfunction

  /* verilator lint_on UNUSEDSIGNAL */

  // Count a check
  task automatic check(input logic ok, input string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      if (failed <= 20) $display("FAIL %s", what);
    end
  endtask

  // Cycle count, handshakes and output scoreboard
  initial
    forever begin
      @(posedge clk);
      cycle <= cycle + 1;
      if (rst_n && in_valid && in_ready) begin
        last_progress <= cycle;
        if (current_row < MAX_ROWS) begin
          if (first_accept[current_row] == 0) first_accept[current_row] <= cycle;
          last_accept[current_row] <= cycle;
        end
      end
      if (rst_n && out_valid && !out_ready && expect_queue.size() != 0) begin
        backpressure_seen[expect_queue[0]] <= 1'b1;
      end
      if (rst_n && out_valid && out_ready) begin
        last_progress <= cycle;
        if (expect_queue.size() == 0) begin
          check(1'b0, $sformatf("unexpected output state %h", out_state));
        end else begin
          int unsigned row;
          row = expect_queue.pop_front();
          received[row]  <= 1'b1;
          out_cycle[row] <= cycle;
          check(out_state == row_state(row), $sformatf(
                "row %0d (p=%0d dc=%0d): state %h, expected %h",
                row,
                row_field(
                    row
                ),
                row_dc(
                    row
                ),
                out_state,
                row_state(
                    row
                )
                ));
        end
      end
      if (rst_n && flush) begin
        dropped += expect_queue.size();
        expect_queue.delete();
      end
    end

  // Output backpressure
  always @(negedge clk) begin
    out_ready <= !random_ready || ($urandom_range(0, 99) < 60);
  end

  // Cycle watchdog
  initial
    forever begin
      @(posedge clk);
      if (rst_n && cycle > last_progress + 64'(WATCHDOG)) begin
        $display("FAIL watchdog: no progress for %0d cycles at cycle %0d", WATCHDOG, cycle);
        failed++;
        $display("%0d passed, %0d failed", passed, failed);
        $fatal(1, "watchdog");
      end
    end

  // Wait until every expected state has come out and the unit is idle
  task automatic drain();
    while (expect_queue.size() != 0) @(negedge clk);
    repeat (8) @(negedge clk);
  endtask

  // Present one edge and wait for its acceptance
  /* verilator lint_off UNUSEDSIGNAL */
  task automatic send_edge(input int unsigned index);
    logic [EDGE_REC_W-1:0] record;
    record   = edge_mem[index];
    in_u     = vec_t'(record[VEC_W-1:0]);
    in_edge  = record[VEC_W+:EDGE_W];
    in_y     = P'(record[VEC_W+5+:8]);
    in_last  = record[VEC_W+13];
    in_valid = 1'b1;
    do @(posedge clk); while (!(in_valid && in_ready));
    @(negedge clk);
    in_valid = 1'b0;
  endtask
  /* verilator lint_on UNUSEDSIGNAL */

  // Send one row, flushing it part way when the record says so
  task automatic send_row(input int unsigned row);
    int unsigned dc;
    int unsigned mode;
    int unsigned flush_at;
    int unsigned first;
    dc = row_dc(row);
    mode = row_mode(row);
    flush_at = row_flush_at(row);
    first = row_first_edge(row);
    current_row = row;
    random_ready = ((mode & MODE_BACKPRESSURE) != 0);
    for (int unsigned j = 0; j < dc; j++) begin
      if (flush_at != NO_FLUSH && j == flush_at) begin
        repeat ($urandom_range(0, 5)) @(negedge clk);
        flush = 1'b1;
        @(negedge clk);
        flush = 1'b0;
        return;
      end
      if ((mode & MODE_GAPS) != 0) repeat ($urandom_range(0, 6)) @(negedge clk);
      send_edge(first + j);
    end
    expect_queue.push_back(row);
  endtask

  // Recovery checks against the model's state
  task automatic run_checks();
    for (int unsigned c = 0; c < check_count; c++) begin
      logic [CHECK_REC_W-1:0] record;
      int unsigned row;
      logic [Q-1:0][LLR_W-1:0] expected;
      record = check_mem[c];
      expected = record[Q*LLR_W-1:0];
      rec_edge = record[Q*LLR_W+:EDGE_W];
      rec_y = P'(record[Q*LLR_W+5+:8]);
      row = 32'(record[Q*LLR_W+13+:16]);
      rec_field = row_field(row);
      rec_state = row_state(row);
      rec_base = '0;
      #1;
      check(rec_full == expected, $sformatf(
            "recover row %0d edge %0d y %0d: %h, expected %h",
            row,
            rec_edge,
            rec_y,
            rec_full,
            expected
            ));
      for (int unsigned s = 0; s < 4; s++) begin
        rec_base = P'(s * SLICE);
        #1;
        check(rec_slice == expected[s*SLICE+:SLICE], $sformatf(
              "recover slice %0d row %0d edge %0d: %h", s, row, rec_edge, rec_slice));
      end
    end
  endtask

  // Throughput and latency of the measured rows
  task automatic report_figures();
    int unsigned measured;
    int unsigned slow;
    int unsigned field_latency[P+1];
    for (int unsigned p = 0; p <= P; p++) field_latency[p] = 0;
    for (int unsigned row = 0; row < row_count; row++) begin
      if (received[row] && !backpressure_seen[row] && row_dc(
              row
          ) >= 12 && (row_mode(
              row
          ) & MODE_BACKPRESSURE) == 0 && (row == 0 || (row_mode(
              row - 1
          ) & MODE_BACKPRESSURE) == 0)) begin
        int unsigned latency;
        latency = 32'(out_cycle[row] - last_accept[row]);
        if (latency > field_latency[row_field(row)]) field_latency[row_field(row)] = latency;
        if (latency > max_latency) begin
          max_latency = latency;
          max_latency_row = row;
        end
      end
      if ((row_mode(
              row
          ) & MODE_MEASURE) != 0 && row + 1 < row_count && (row_mode(
              row + 1
          ) & MODE_MEASURE) != 0 && row_field(
              row + 1
          ) == row_field(
              row
          )) begin
        int unsigned spacing;
        spacing = 32'(first_accept[row+1] - first_accept[row]);
        measured++;
        if (spacing > 4 * row_dc(row)) begin
          slow++;
          $display("tb_cnu: row %0d GF(%0d) dc=%0d took %0d cycles", row, 1 << row_field(row),
                   row_dc(row), spacing);
        end
      end
    end
    for (int unsigned p = nbl_pkg::GF_PMIN; p <= P; p++) begin
      if (field_latency[p] != 0) begin
        $display("tb_cnu: latency at GF(%0d): max %0d cycles", 1 << p, field_latency[p]);
      end
    end
    $display("tb_cnu: latency from last accepted vector to state taken: max %0d cycles (row %0d)",
             max_latency, max_latency_row);
    check(max_latency <= LATENCY_LIMIT, $sformatf(
          "latency %0d above %0d", max_latency, LATENCY_LIMIT));
    $display("tb_cnu: throughput: %0d of %0d measured rows within 4*dc cycles", measured - slow,
             measured);
    check(slow == 0, "throughput below one row per 4*dc cycles");
  endtask

  // Reset in mid-row, then rows that must come out clean
  task automatic reset_test(input int unsigned first_row);
    int unsigned first;
    first = row_first_edge(first_row);
    current_row = MAX_ROWS;
    if (row_field(first_row) != field_p) begin
      field_p = row_field(first_row);
      @(negedge clk);
    end
    for (int unsigned j = 0; j < row_dc(first_row) / 2; j++) send_edge(first + j);
    rst_n = 1'b0;
    dropped += expect_queue.size();
    expect_queue.delete();
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);
    for (int unsigned row = first_row; row < first_row + 3; row++) send_row(row);
    drain();
  endtask

  initial begin
    string dir;
    int unsigned measure_first;
    if (!$value$plusargs("vectors=%s", dir)) $fatal(1, "tb_cnu: +vectors=DIR missing");
    $readmemh({dir, "/counts.hex"}, count_mem);
    row_count   = count_mem[0];
    edge_count  = count_mem[1];
    check_count = count_mem[2];
    if (row_count == 0 || row_count > MAX_ROWS || edge_count > MAX_EDGES
        || check_count > MAX_CHECKS)
      $fatal(1, "tb_cnu: bad vector counts %0d %0d %0d", row_count, edge_count, check_count);
    $readmemh({dir, "/rows.hex"}, row_mem, 0, row_count - 1);
    $readmemh({dir, "/edges.hex"}, edge_mem, 0, edge_count - 1);
    $readmemh({dir, "/checks.hex"}, check_mem, 0, check_count - 1);
    $display("tb_cnu: NM=%0d GF_PMAX=%0d, %0d rows, %0d edges, %0d recovery checks", NM, P,
             row_count, edge_count, check_count);

    passed = 0;
    failed = 0;
    dropped = 0;
    cycle = 0;
    last_progress = 0;
    max_latency = 0;
    max_latency_row = 0;
    random_ready = 1'b0;
    current_row = MAX_ROWS;
    measure_first = row_count;
    for (int unsigned row = 0; row < MAX_ROWS; row++) begin
      first_accept[row] = 0;
      last_accept[row] = 0;
      out_cycle[row] = 0;
      received[row] = 1'b0;
      backpressure_seen[row] = 1'b0;
    end
    rst_n = 1'b0;
    flush = 1'b0;
    in_valid = 1'b0;
    in_u = '0;
    in_y = '0;
    in_edge = '0;
    in_last = 1'b0;
    field_p = row_field(0);
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);

    // Rows in file order, draining before each change of field
    for (int unsigned row = 0; row < row_count; row++) begin
      if (row_field(row) != field_p) begin
        drain();
        $display("tb_cnu: GF(%0d) done at cycle %0d, %0d passed, %0d failed", 1 << field_p, cycle,
                 passed, failed);
        field_p = row_field(row);
        // Give the lane's copy of the field a cycle to follow
        @(negedge clk);
      end
      if ((row_mode(row) & MODE_MEASURE) != 0 && measure_first == row_count) measure_first = row;
      send_row(row);
    end
    drain();
    $display("tb_cnu: GF(%0d) done at cycle %0d, %0d passed, %0d failed", 1 << field_p, cycle,
             passed, failed);
    report_figures();

    $display("tb_cnu: reset in mid-row");
    reset_test(measure_first);

    $display("tb_cnu: recovery checks");
    run_checks();
    $display("tb_cnu: %0d states dropped by flush or reset as intended", dropped);
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "tb_cnu: failures");
    $finish;
  end

endmodule

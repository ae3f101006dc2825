// DMA unit testbench

module tb_dma #(
    parameter int unsigned N_RD = 3,
    parameter int unsigned N_WR = 4,
    parameter int unsigned MAX_BURST = 8,
    parameter int unsigned RD_BUF_BEATS = 16,
    parameter int unsigned WR_BUF_BEATS = 16,
    parameter int unsigned REQUESTS = 120,
    parameter bit BLOCK_BUILD = 1'b0
);

  localparam nbl_pkg::cfg_t CFG = nbl_pkg::CFG_DEFAULT;
  localparam int unsigned DATA_W = CFG.AXI_DATA_W;
  localparam int unsigned ADDR_W = CFG.AXI_ADDR_W;
  localparam int unsigned BYTE_W = 8;
  localparam int unsigned BEAT_BYTES = DATA_W / BYTE_W;
  localparam int unsigned BYTES_W = 16;
  localparam int unsigned MAX_READS = 8;

  // Give client 0 of each engine a 2-beat buffer, as the descriptor fetch and the completion
  // writes have in the block, so that its bursts stay within 2 beats
  localparam int unsigned SMALL_BEATS = 2;
  localparam int unsigned RD_CLIENT_BEATS[N_RD] = '{0: SMALL_BEATS, default: RD_BUF_BEATS};
  localparam int unsigned WR_CLIENT_BEATS[N_WR] = '{0: SMALL_BEATS, default: WR_BUF_BEATS};
  localparam int unsigned GUARD = 48;
  localparam longint unsigned WATCHDOG_CYCLES = 4_000_000;
  localparam longint unsigned STALL_CYCLES = 100_000;
  localparam int unsigned LATE_LIMIT = 2;
  localparam int unsigned CANCEL_NONE = 0;
  localparam int unsigned CANCEL_AT_RANDOM = 1;
  localparam int unsigned CANCEL_ON_LAST = 2;
  localparam int unsigned HELD_RD = N_RD - 1;
  localparam int unsigned OTHER_RD = N_RD - 2;
  localparam int unsigned HELD_WR = N_WR - 1;
  localparam int unsigned OTHER_WR = N_WR - 2;
  localparam int unsigned FILL_CYCLES = 5000;
  localparam int unsigned ROUND_TRIP_CYCLES = 6;

  // Clock and reset
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = !clk;

  // Bus
  nbl_pkg::axi_req_t axi_req;
  nbl_pkg::axi_rsp_t axi_rsp;

  // Read clients
  logic [N_RD-1:0] rd_req_valid = '0;
  logic [N_RD-1:0] rd_req_ready;
  logic [N_RD-1:0][ADDR_W-1:0] rd_req_addr = '0;
  logic [N_RD-1:0][BYTES_W-1:0] rd_req_bytes = '0;
  logic [N_RD-1:0] rd_data_valid;
  logic [N_RD-1:0] rd_data_ready = '0;
  logic [N_RD-1:0][DATA_W-1:0] rd_data;
  logic [N_RD-1:0] rd_data_last;
  logic [N_RD-1:0] rd_done_valid;
  logic [N_RD-1:0] rd_done_err;
  logic [N_RD-1:0] rd_cancel = '0;

  // Write clients
  logic [N_WR-1:0] wr_req_valid = '0;
  logic [N_WR-1:0] wr_req_ready;
  logic [N_WR-1:0][ADDR_W-1:0] wr_req_addr = '0;
  logic [N_WR-1:0][BYTES_W-1:0] wr_req_bytes = '0;
  logic [N_WR-1:0] wr_data_valid = '0;
  logic [N_WR-1:0] wr_data_ready;
  logic [N_WR-1:0][DATA_W-1:0] wr_data = '0;
  logic [N_WR-1:0] wr_done_valid;
  logic [N_WR-1:0] wr_done_err;
  logic [N_WR-1:0] wr_cancel = '0;

  nbl_dma #(
      .CFG(CFG),
      .axi_req_t(nbl_pkg::axi_req_t),
      .axi_rsp_t(nbl_pkg::axi_rsp_t),
      .N_RD(N_RD),
      .N_WR(N_WR),
      .MAX_BURST(MAX_BURST),
      .MAX_RD_OUT(MAX_READS),
      .RD_CLIENT_BEATS(RD_CLIENT_BEATS),
      .WR_CLIENT_BEATS(WR_CLIENT_BEATS)
  ) u_dma (
      .clk(clk),
      .rst_n(rst_n),
      .axi_req(axi_req),
      .axi_rsp(axi_rsp),
      .rd_req_valid(rd_req_valid),
      .rd_req_ready(rd_req_ready),
      .rd_req_addr(rd_req_addr),
      .rd_req_bytes(rd_req_bytes),
      .rd_data_valid(rd_data_valid),
      .rd_data_ready(rd_data_ready),
      .rd_data(rd_data),
      .rd_data_last(rd_data_last),
      .rd_done_valid(rd_done_valid),
      .rd_done_err(rd_done_err),
      .rd_cancel(rd_cancel),
      .wr_req_valid(wr_req_valid),
      .wr_req_ready(wr_req_ready),
      .wr_req_addr(wr_req_addr),
      .wr_req_bytes(wr_req_bytes),
      .wr_data_valid(wr_data_valid),
      .wr_data_ready(wr_data_ready),
      .wr_data(wr_data),
      .wr_done_valid(wr_done_valid),
      .wr_done_err(wr_done_err),
      .wr_cancel(wr_cancel)
  );

  tb_dma_axi_mem #(
      .axi_req_t(nbl_pkg::axi_req_t),
      .axi_rsp_t(nbl_pkg::axi_rsp_t),
      .BEAT_BYTES(BEAT_BYTES),
      .MAX_LEN(MAX_BURST),
      .MAX_READS(MAX_READS)
  ) u_mem (
      .clk(clk),
      .rst_n(rst_n),
      .axi_req(axi_req),
      .axi_rsp(axi_rsp)
  );

  // Scoreboard
  int unsigned passed = 0;
  int unsigned failed = 0;
  longint unsigned cycle = 0;
  longint unsigned last_progress = 0;
  byte unsigned expect_mem[logic [ADDR_W-1:0]];
  bit abort = 1'b0;
  int unsigned threads = 0;
  int unsigned error_pct = 0;
  int unsigned cancel_pct = 0;
  int unsigned client_ready_pct = 70;
  int unsigned client_valid_pct = 70;
  bit rd_hold[N_RD] = '{default: 1'b0};
  int unsigned wr_stop_at[N_WR] = '{default: '1};
  int unsigned gap_max = 12;
  int unsigned max_bytes = 9000;

  // Requests in flight, for the monitors and for reset
  bit [N_RD-1:0] rd_busy = '0;
  bit [N_WR-1:0] wr_busy = '0;
  logic [ADDR_W-1:0] wr_flight_addr[N_WR];
  int unsigned wr_flight_bytes[N_WR];
  bit [N_WR-1:0] wr_flight = '0;

  // Statistics
  int unsigned rd_errors_seen = 0;
  int unsigned wr_errors_seen = 0;
  int unsigned cancels_seen = 0;
  int unsigned resets_done = 0;
  int unsigned resets_mid_burst = 0;
  int unsigned crossings = 0;

  function automatic void fail(string text);
    failed++;
    $display("tb_dma: cycle %0d: FAIL %s", cycle, text);
  endfunction

  function automatic bit chance(int unsigned pct);
    return ($urandom_range(99) < pct);
  endfunction

  function automatic byte unsigned memory_byte(logic [ADDR_W-1:0] addr);
    if (u_mem.mem.exists(addr)) return u_mem.mem[addr];
    return u_mem.pattern(addr);
  endfunction

  function automatic byte unsigned expected_byte(logic [ADDR_W-1:0] addr);
    if (expect_mem.exists(addr)) return expect_mem[addr];
    return u_mem.pattern(addr);
  endfunction

  // Bursts open at once when every read client fills its buffer from one beat below a burst
  // boundary: a single beat, then bursts of up to MAX_BURST beats within the buffer
  function automatic int unsigned reads_reachable();
    int unsigned total = 0;
    for (int unsigned c = 0; c < N_RD; c++) begin
      int unsigned burst;
      burst = (RD_CLIENT_BEATS[c] < MAX_BURST) ? RD_CLIENT_BEATS[c] : MAX_BURST;
      total += 1 + (RD_CLIENT_BEATS[c] - 1 + burst - 1) / burst;
    end
    return (total < MAX_READS) ? total : MAX_READS;
  endfunction

  // Compare the bench build with the DMA build of the block
  function automatic bit block_build();
    if (N_RD != nbl_pkg::DMA_RD_CLIENTS || N_WR != nbl_pkg::DMA_WR_CLIENTS) return 1'b0;
    if (MAX_BURST != nbl_pkg::DMA_BURST_BEATS) return 1'b0;
    for (int unsigned c = 0; c < N_RD; c++) begin
      if (RD_CLIENT_BEATS[c] != nbl_pkg::DMA_RD_BEATS[c]) return 1'b0;
    end
    for (int unsigned c = 0; c < N_WR; c++) begin
      if (WR_CLIENT_BEATS[c] != nbl_pkg::DMA_WR_BEATS[c]) return 1'b0;
    end
    return 1'b1;
  endfunction

  // Pick a length from one byte to several KB, with the edge cases favoured
  function automatic int unsigned pick_bytes();
    int unsigned edges [13] = '{1, 15, 16, 17, 31, 32, 33, 255, 256, 257, 4095, 4096, 4097};
    int unsigned kind;
    int unsigned bytes;
    kind = $urandom_range(9);
    case (kind)
      0: bytes = $urandom_range(16, 1);
      1: bytes = $urandom_range(64, 1);
      2: bytes = edges[$urandom_range(12)];
      3, 4, 5, 6: bytes = $urandom_range(1024, 1);
      7, 8: bytes = $urandom_range(4096, 1);
      default: bytes = $urandom_range(max_bytes, 4096);
    endcase
    if (bytes > max_bytes) bytes = max_bytes;
    return bytes;
  endfunction

  // Pick an address in a 1 MB region, often just below a 4 KB boundary
  function automatic logic [ADDR_W-1:0] pick_addr(logic [ADDR_W-1:0] base);
    logic [ADDR_W-1:0] page;
    page = base + ($urandom_range(200) << 12);
    if (chance(40)) return page + 4096 - $urandom_range(96, 1);
    return page + $urandom_range(4095);
  endfunction

  function automatic logic [ADDR_W-1:0] rd_base(int unsigned client);
    return 32'h1000_0000 + client * 32'h0100_0000;
  endfunction

  function automatic logic [ADDR_W-1:0] wr_base(int unsigned client);
    return 32'h8000_0000 + client * 32'h0100_0000;
  endfunction

  // Plant an error response on one memory beat inside a request
  function automatic int unsigned plant_error(logic [ADDR_W-1:0] addr, int unsigned bytes);
    logic [ADDR_W-1:0] first_beat;
    int unsigned beats;
    int unsigned index;
    first_beat = addr & ~ADDR_W'(BEAT_BYTES - 1);
    beats = ((addr % BEAT_BYTES) + bytes + BEAT_BYTES - 1) / BEAT_BYTES;
    index = $urandom_range(beats - 1);
    u_mem.error_beat[first_beat+index*BEAT_BYTES] = chance(50) ? nbl_pkg::AXI_RESP_SLVERR :
        nbl_pkg::AXI_RESP_DECERR;
    return index;
  endfunction

  function automatic void unplant_error(logic [ADDR_W-1:0] addr, int unsigned index);
    u_mem.error_beat.delete((addr & ~ADDR_W'(BEAT_BYTES - 1)) + index * BEAT_BYTES);
  endfunction

  // One read request on client c, checked beat by beat
  task automatic read_request(int unsigned c, logic [ADDR_W-1:0] addr, int unsigned bytes,
                              bit with_error, int unsigned cancel_mode, bit at_once);
    int unsigned beats;
    int unsigned got;
    int unsigned error_index;
    int unsigned cancel_at;
    int unsigned waited;
    bit accepted;
    bit cancelled;
    bit bad;
    longint unsigned start;

    beats = (bytes + BEAT_BYTES - 1) / BEAT_BYTES;
    error_index = with_error ? plant_error(addr, bytes) : 0;
    cancel_at = $urandom_range(2 * beats + 8);
    if ((addr % 4096) + bytes > 4096) crossings++;

    // Offer the request
    if (!at_once) begin
      int unsigned gap;
      gap = $urandom_range(gap_max);
      repeat (gap + 1) begin
        @(negedge clk);
        if (abort) return;
      end
    end
    rd_req_valid[c] = 1'b1;
    rd_req_addr[c] = addr;
    rd_req_bytes[c] = BYTES_W'(bytes);
    accepted = 1'b0;
    while (!accepted) begin
      @(posedge clk);
      if (abort) return;
      accepted = rd_req_ready[c];
      @(negedge clk);
      if (abort) return;
    end
    rd_req_valid[c] = 1'b0;
    rd_busy[c] = 1'b1;
    rd_watch[c] = 1'b0;
    rd_late_bursts[c] = 0;
    start = cycle;

    // Take the data beats and the done
    got = 0;
    waited = 0;
    cancelled = 1'b0;
    bad = 1'b0;
    forever begin
      rd_data_ready[c] = !rd_hold[c] && chance(client_ready_pct);
      rd_cancel[c] = (cancel_mode == CANCEL_AT_RANDOM) && (waited == cancel_at);

      // Cancel in the cycle that takes the last beat
      if (cancel_mode == CANCEL_ON_LAST && rd_data_valid[c] && rd_data_last[c]) begin
        rd_data_ready[c] = 1'b1;
        rd_cancel[c] = 1'b1;
      end
      @(posedge clk);
      if (abort) return;
      if (rd_cancel[c] && !rd_done_valid[c]) begin
        cancelled = 1'b1;
        if (!rd_watch[c]) begin
          rd_watch[c] = 1'b1;
          rd_watch_at[c] = cycle;
        end
      end
      if (rd_data_valid[c] && rd_data_ready[c]) begin
        if (got >= beats) begin
          fail($sformatf("read client %0d: beat %0d beyond %0d beats", c, got, beats));
          bad = 1'b1;
        end
        if (rd_data_last[c] != (got == beats - 1)) begin
          fail($sformatf(
               "read client %0d: last flag %0d on beat %0d of %0d", c, rd_data_last[c], got, beats
               ));
          bad = 1'b1;
        end
        for (int unsigned b = 0; b < BEAT_BYTES && !bad; b++) begin
          int unsigned  index;
          byte unsigned want;
          byte unsigned seen;
          index = got * BEAT_BYTES + b;
          want  = (index < bytes) ? memory_byte(addr + index) : 8'h00;
          seen  = rd_data[c][8*b+:8];
          if (with_error && got >= error_index && seen != 8'h00) begin
            fail($sformatf("read client %0d: beat %0d above the error is not zero", c, got));
            bad = 1'b1;
          end else if (seen != want && !((with_error || cancelled) && seen == 8'h00)) begin
            fail($sformatf(
                 "read client %0d: addr %h bytes %0d beat %0d byte %0d got %h want %h",
                 c,
                 addr,
                 bytes,
                 got,
                 b,
                 seen,
                 want
                 ));
            bad = 1'b1;
          end
        end
        got++;
      end
      if (rd_done_valid[c]) begin
        if (got != beats) begin
          fail($sformatf("read client %0d: done above %0d of %0d beats", c, got, beats));
          bad = 1'b1;
        end
        if (rd_open[c] != 0) begin
          fail($sformatf("read client %0d: done with %0d bursts open", c, rd_open[c]));
          bad = 1'b1;
        end
        if (rd_late_bursts[c] > LATE_LIMIT) begin
          fail($sformatf("read client %0d: %0d bursts issued after the error", c, rd_late_bursts[c]
               ));
          bad = 1'b1;
        end
        if (rd_done_err[c] != (with_error || cancelled)) begin
          fail($sformatf(
               "read client %0d: addr %h bytes %0d done_err %0d, error %0d cancel %0d",
               c,
               addr,
               bytes,
               rd_done_err[c],
               with_error,
               cancelled
               ));
          bad = 1'b1;
        end
        break;
      end
      waited++;
      @(negedge clk);
      if (abort) return;
    end
    @(negedge clk);
    rd_data_ready[c] = 1'b0;
    rd_cancel[c] = 1'b0;
    rd_busy[c] = 1'b0;
    if (with_error) begin
      unplant_error(addr, error_index);
      rd_errors_seen++;
    end
    if (cancelled) cancels_seen++;
    if (!bad) passed++;
    last_progress = cycle;
  endtask

  // One write request on client c, checked in memory above its done
  task automatic write_request(int unsigned c, logic [ADDR_W-1:0] addr, int unsigned bytes,
                               bit with_error, int unsigned cancel_mode, bit at_once);
    byte unsigned payload[];
    int unsigned beats;
    int unsigned sent;
    int unsigned error_index;
    int unsigned cancel_at;
    int unsigned waited;
    bit accepted;
    bit cancelled;
    bit bad;
    bit err;
    bit taken;

    beats   = (bytes + BEAT_BYTES - 1) / BEAT_BYTES;
    payload = new[beats * BEAT_BYTES];
    foreach (payload[i]) payload[i] = BYTE_W'($urandom);
    error_index = with_error ? plant_error(addr, bytes) : 0;
    cancel_at   = $urandom_range(2 * beats + 8);
    if ((addr % 4096) + bytes > 4096) crossings++;
    wr_flight_addr[c] = addr;
    wr_flight_bytes[c] = bytes;
    wr_flight[c] = 1'b1;

    // Offer the request
    if (!at_once) begin
      int unsigned gap;
      gap = $urandom_range(gap_max);
      repeat (gap + 1) begin
        @(negedge clk);
        if (abort) return;
      end
    end
    wr_req_valid[c] = 1'b1;
    wr_req_addr[c] = addr;
    wr_req_bytes[c] = BYTES_W'(bytes);
    accepted = 1'b0;
    while (!accepted) begin
      @(posedge clk);
      if (abort) return;
      accepted = wr_req_ready[c];
      @(negedge clk);
      if (abort) return;
    end
    wr_req_valid[c] = 1'b0;
    wr_busy[c] = 1'b1;
    wr_watch[c] = 1'b0;
    wr_late_bursts[c] = 0;
    wr_late_strobes[c] = 0;

    // Send the packed stream, holding each beat until it is taken
    sent = 0;
    waited = 0;
    cancelled = 1'b0;
    bad = 1'b0;
    err = 1'b0;
    forever begin
      if (!wr_data_valid[c] && sent < beats && sent < wr_stop_at[c] && chance(
              client_valid_pct
          )) begin
        wr_data_valid[c] = 1'b1;
        for (int unsigned b = 0; b < BEAT_BYTES; b++)
        wr_data[c][8*b+:8] = payload[sent*BEAT_BYTES+b];
      end
      wr_cancel[c] = ((cancel_mode == CANCEL_AT_RANDOM) && (waited == cancel_at)) ||
          ((cancel_mode == CANCEL_ON_LAST) && (sent == beats) && !wr_cancel[c] && !cancelled);
      @(posedge clk);
      if (abort) return;
      taken = wr_data_valid[c] && wr_data_ready[c];
      if (wr_cancel[c] && !wr_done_valid[c]) begin
        cancelled = 1'b1;
        if (!wr_watch[c]) begin
          wr_watch[c] = 1'b1;
          wr_watch_at[c] = cycle;
        end
      end
      if (wr_done_valid[c]) begin
        err = wr_done_err[c];
        if (sent != beats || taken) begin
          fail($sformatf("write client %0d: done above %0d of %0d beats", c, sent, beats));
          bad = 1'b1;
        end
        if (wr_open[c] != 0) begin
          fail($sformatf("write client %0d: done with %0d bursts open", c, wr_open[c]));
          bad = 1'b1;
        end
        if (wr_late_bursts[c] > LATE_LIMIT || wr_late_strobes[c] > LATE_LIMIT) begin
          fail($sformatf(
               "write client %0d: %0d bursts and %0d enabled beats after the error",
               c,
               wr_late_bursts[c],
               wr_late_strobes[c]
               ));
          bad = 1'b1;
        end
        if (wr_done_err[c] != (with_error || cancelled)) begin
          fail($sformatf(
               "write client %0d: addr %h bytes %0d done_err %0d, error %0d cancel %0d",
               c,
               addr,
               bytes,
               wr_done_err[c],
               with_error,
               cancelled
               ));
          bad = 1'b1;
        end
        break;
      end
      if (taken) sent++;
      waited++;
      @(negedge clk);
      if (abort) return;
      if (taken) wr_data_valid[c] = 1'b0;
    end

    // Compare the buffer and its guard bytes with the expected image
    for (int unsigned i = 0; i < GUARD; i++) begin
      logic [ADDR_W-1:0] below;
      logic [ADDR_W-1:0] above;
      below = addr - GUARD + i;
      above = addr + bytes + i;
      if (memory_byte(
              below
          ) != expected_byte(
              below
          ) || memory_byte(
              above
          ) != expected_byte(
              above
          )) begin
        if (!bad)
          fail($sformatf(
               "write client %0d: addr %h bytes %0d wrote outside the buffer", c, addr, bytes));
        bad = 1'b1;
      end
    end
    for (int unsigned i = 0; i < bytes; i++) begin
      if (!err && memory_byte(addr + i) != payload[i]) begin
        if (!bad) begin
          fail($sformatf(
               "write client %0d: addr %h bytes %0d byte %0d got %h want %h",
               c,
               addr,
               bytes,
               i,
               memory_byte(
                   addr + i
               ),
               payload[i]
               ));
        end
        bad = 1'b1;
      end
      expect_mem[addr+i] = memory_byte(addr + i);
    end

    @(negedge clk);
    wr_data_valid[c] = 1'b0;
    wr_cancel[c] = 1'b0;
    wr_busy[c] = 1'b0;
    wr_flight[c] = 1'b0;
    if (with_error) begin
      unplant_error(addr, error_index);
      wr_errors_seen++;
    end
    if (cancelled) cancels_seen++;
    if (!bad) passed++;
    last_progress = cycle;
  endtask

  function automatic int unsigned pick_cancel();
    if (!chance(cancel_pct)) return CANCEL_NONE;
    return chance(30) ? CANCEL_ON_LAST : CANCEL_AT_RANDOM;
  endfunction

  // Client loops
  task automatic read_client(int unsigned c, int unsigned count);
    for (int unsigned k = 0; k < count && !abort; k++) begin
      read_request(c, pick_addr(rd_base(c)), pick_bytes(), chance(error_pct), pick_cancel(), 1'b0);
    end
    threads--;
  endtask

  task automatic write_client(int unsigned c, int unsigned count);
    for (int unsigned k = 0; k < count && !abort; k++) begin
      write_request(c, pick_addr(wr_base(c)), pick_bytes(), chance(error_pct), pick_cancel(), 1'b0);
    end
    threads--;
  endtask

  task automatic start_traffic(int unsigned count);
    for (int unsigned c = 0; c < N_RD; c++) begin
      automatic int unsigned client = c;
      threads++;
      fork
        read_client(client, count);
      join_none
    end
    for (int unsigned c = 0; c < N_WR; c++) begin
      automatic int unsigned client = c;
      threads++;
      fork
        write_client(client, count);
      join_none
    end
  endtask

  task automatic wait_traffic();
    wait (threads == 0);
    @(negedge clk);
  endtask

  // Memory timing presets
  task automatic bus_random();
    u_mem.ar_ready_pct = 70;
    u_mem.aw_ready_pct = 70;
    u_mem.w_ready_pct = 70;
    u_mem.r_valid_pct = 80;
    u_mem.b_valid_pct = 80;
    u_mem.r_latency_min = 1;
    u_mem.r_latency_max = 24;
    u_mem.b_latency_min = 1;
    u_mem.b_latency_max = 16;
    u_mem.interleave = 1'b1;
  endtask

  task automatic bus_fast();
    u_mem.ar_ready_pct = 100;
    u_mem.aw_ready_pct = 100;
    u_mem.w_ready_pct = 100;
    u_mem.r_valid_pct = 100;
    u_mem.b_valid_pct = 100;
    u_mem.r_latency_min = 0;
    u_mem.r_latency_max = 0;
    u_mem.b_latency_min = 0;
    u_mem.b_latency_max = 0;
    u_mem.interleave = 1'b0;
  endtask

  // Reset the DMA and the memory model together
  task automatic reset_all(int unsigned cycles);
    @(negedge clk);
    if (mid_burst()) resets_mid_burst++;
    rst_n = 1'b0;
    abort = 1'b1;
    wait (threads == 0);
    rd_req_valid = '0;
    rd_data_ready = '0;
    rd_cancel = '0;
    wr_req_valid = '0;
    wr_data_valid = '0;
    wr_cancel = '0;
    rd_busy = '0;
    wr_busy = '0;

    // Writes cut by the reset leave their buffers undefined
    for (int unsigned c = 0; c < N_WR; c++) begin
      if (wr_flight[c]) begin
        for (int unsigned i = 0; i < wr_flight_bytes[c]; i++) begin
          expect_mem[wr_flight_addr[c]+i] = memory_byte(wr_flight_addr[c] + i);
        end
      end
    end
    wr_flight = '0;
    u_mem.error_beat.delete();
    repeat (cycles) @(negedge clk);
    abort = 1'b0;
    rst_n = 1'b1;
  endtask

  // A read buffer streams at full rate only if it covers the round trip of the engine without
  // latency, and a write buffer of one burst refills only after its claim
  function automatic real read_floor();
    if (RD_BUF_BEATS >= ROUND_TRIP_CYCLES) return 0.95;
    return 0.95 * real'(RD_BUF_BEATS) / real'(ROUND_TRIP_CYCLES);
  endfunction

  function automatic real write_floor();
    return (WR_BUF_BEATS > MAX_BURST) ? 0.95 : 0.45;
  endfunction

  // Measure beats per cycle of one long transfer on an idle bus
  task automatic measure(string name, bit read, int unsigned c, logic [ADDR_W-1:0] addr,
                         int unsigned bytes, real floor);
    longint unsigned beats_before;
    longint unsigned first;
    longint unsigned last;
    longint unsigned count;
    real rate;
    first = 0;
    last  = 0;
    count = 0;
    fork
      begin
        if (read) read_request(c, addr, bytes, 1'b0, CANCEL_NONE, 1'b1);
        else write_request(c, addr, bytes, 1'b0, CANCEL_NONE, 1'b1);
      end
      begin
        beats_before = read ? u_mem.r_beats : u_mem.w_beats;
        forever begin
          @(posedge clk);
          if ((read && axi_rsp.r_valid && axi_req.r_ready) || (!read && axi_req.w_valid && axi_rsp.w_ready)) begin
            if (count == 0) first = cycle;
            last = cycle;
            count++;
          end
          if ((read && rd_done_valid[c]) || (!read && wr_done_valid[c])) break;
        end
      end
    join
    rate = real'(count) / real'(last - first + 1);
    $display("tb_dma: throughput %s: %0d beats in %0d cycles, %.3f beats per cycle", name, count,
             last - first + 1, rate);
    if (floor < 0.0) return;
    if (rate < floor) fail($sformatf("throughput %s %.3f below %.3f", name, rate, floor));
    else passed++;
  endtask

  // Measure the read and write channels together with every client busy, each moving data in
  // proportion to its buffer
  longint unsigned r_first = 0;
  longint unsigned r_last = 0;
  longint unsigned r_count = 0;
  longint unsigned w_first = 0;
  longint unsigned w_last = 0;
  longint unsigned w_count = 0;

  always @(posedge clk) begin
    if (axi_rsp.r_valid && axi_req.r_ready) begin
      if (r_count == 0) r_first <= cycle;
      r_last  <= cycle;
      r_count <= r_count + 1;
    end
    if (axi_req.w_valid && axi_rsp.w_ready) begin
      if (w_count == 0) w_first <= cycle;
      w_last  <= cycle;
      w_count <= w_count + 1;
    end
  end

  task automatic measure_all(real floor);
    real r_rate;
    real w_rate;
    @(negedge clk);
    r_count = 0;
    w_count = 0;
    for (int unsigned c = 0; c < N_RD; c++) begin
      automatic int unsigned client = c;
      threads++;
      fork
        begin
          read_request(client, rd_base(client) + 32'h0000_0100,
                       8192 * RD_CLIENT_BEATS[client] / RD_BUF_BEATS, 1'b0, CANCEL_NONE, 1'b1);
          threads--;
        end
      join_none
    end
    for (int unsigned c = 0; c < N_WR; c++) begin
      automatic int unsigned client = c;
      threads++;
      fork
        begin
          write_request(client, wr_base(client) + 32'h0004_0000,
                        8192 * WR_CLIENT_BEATS[client] / WR_BUF_BEATS, 1'b0, CANCEL_NONE, 1'b1);
          threads--;
        end
      join_none
    end
    wait_traffic();
    r_rate = real'(r_count) / real'(r_last - r_first + 1);
    w_rate = real'(w_count) / real'(w_last - w_first + 1);
    $display(
        "tb_dma: throughput all clients: read %0d beats in %0d cycles, %.3f, write %0d beats in %0d cycles, %.3f beats per cycle",
        r_count, r_last - r_first + 1, r_rate, w_count, w_last - w_first + 1, w_rate);
    if (r_rate < floor || w_rate < floor)
      fail($sformatf("throughput of all clients below %.3f", floor));
    else passed++;
  endtask

  function automatic bit held_full();
    return u_dma.u_rd.g_client[HELD_RD].u_client.issue_left != '0 &&
        !u_dma.u_rd.g_client[HELD_RD].u_client.issue_valid &&
        int'(u_dma.u_rd.g_client[HELD_RD].u_client.buf_count) +
        int'(u_dma.u_rd.g_client[HELD_RD].u_client.credit) == RD_CLIENT_BEATS[HELD_RD] &&
        rd_data_valid[HELD_RD];
  endfunction

  // A read client whose consumer stops fills its buffer, while another read client takes an error
  // and the others finish
  task automatic held_read();
    bit full;
    full = 1'b0;
    rd_hold[HELD_RD] = 1'b1;
    threads++;
    fork
      begin
        read_request(HELD_RD, rd_base(HELD_RD) + 32'h0006_0003, 64 * BEAT_BYTES, 1'b0, CANCEL_NONE,
                     1'b1);
        threads--;
      end
    join_none

    // Wait until the held client has no space for its next burst and all its bursts have arrived
    for (int unsigned i = 0; i < FILL_CYCLES && !full; i++) begin
      @(negedge clk);
      full = held_full();
    end
    if (!full)
      fail($sformatf("read client %0d: buffer not full while its consumer stops", HELD_RD));
    else passed++;

    // Finish requests of the others, the first with an error
    read_request(OTHER_RD, rd_base(OTHER_RD) + 32'h0006_0105, 40 * BEAT_BYTES, 1'b1, CANCEL_NONE,
                 1'b1);
    for (int unsigned c = 0; c < HELD_RD; c++) begin
      read_request(c, rd_base(c) + 32'h0006_0209, 9 * BEAT_BYTES, 1'b0, CANCEL_NONE, 1'b1);
    end
    if (!rd_busy[HELD_RD] || !held_full()) begin
      fail($sformatf("read client %0d: held request did not stay full", HELD_RD));
    end else begin
      passed++;
    end

    // Release the held client, whose request then completes with its data
    rd_hold[HELD_RD] = 1'b0;
    wait_traffic();
  endtask

  // A write client whose producer stops inside a burst leaves that burst unclaimed, while another
  // write client takes an error and the others finish
  task automatic held_write();
    bit partial;
    partial = 1'b0;
    wr_stop_at[HELD_WR] = 1;
    threads++;
    fork
      begin
        write_request(HELD_WR, wr_base(HELD_WR) + 32'h0006_0000, 32 * BEAT_BYTES, 1'b0, CANCEL_NONE,
                      1'b1);
        threads--;
      end
    join_none

    // Wait for the first beat of the held client's burst
    for (int unsigned i = 0; i < FILL_CYCLES && !partial; i++) begin
      @(negedge clk);
      partial = (u_dma.u_wr.g_client[HELD_WR].u_client.unclaimed != '0) &&
          (u_dma.u_wr.g_client[HELD_WR].u_client.claimed == '0);
    end
    if (!partial)
      fail($sformatf("write client %0d: no partial burst while its producer stops", HELD_WR));
    else passed++;

    // Finish requests of the others, the first with an error
    write_request(OTHER_WR, wr_base(OTHER_WR) + 32'h0006_0107, 40 * BEAT_BYTES, 1'b1, CANCEL_NONE,
                  1'b1);
    for (int unsigned c = 0; c < HELD_WR; c++) begin
      write_request(c, wr_base(c) + 32'h0006_0403, 9 * BEAT_BYTES, 1'b0, CANCEL_NONE, 1'b1);
    end
    if (!wr_busy[HELD_WR] || u_dma.u_wr.g_client[HELD_WR].u_client.claimed != '0) begin
      fail($sformatf("write client %0d: held burst was claimed", HELD_WR));
    end else begin
      passed++;
    end

    // Release the held producer
    wr_stop_at[HELD_WR] = '1;
    wait_traffic();
  endtask

  // A reset that cuts a burst between its beats
  function automatic bit mid_burst();
    for (int unsigned id = 0; id < N_RD; id++) begin
      if (u_mem.rd_queue[id].size() != 0 && u_mem.rd_queue[id][0].beat != 0) return 1'b1;
    end
    return (u_mem.w_beat_index != 0);
  endfunction

  // Print the cover properties of the DMA
  task automatic print_cover();
    $display("cover: reads_at_limit %0d", u_dma.u_rd.reads_at_limit_hits);
    $display("cover: read_beside_held_client %0d", u_dma.u_rd.read_beside_held_client_hits);
    $display("cover: read_error_beside_held_client %0d",
             u_dma.u_rd.read_error_beside_held_client_hits);
    $display("cover: writes_at_limit %0d", u_dma.u_wr.writes_at_limit_hits);
    $display("cover: write_beside_waiting_client %0d", u_dma.u_wr.write_beside_waiting_client_hits);
    $display("cover: write_error_beside_waiting_client %0d",
             u_dma.u_wr.write_error_beside_waiting_client_hits);
    $display("cover: reset_in_burst %0d", resets_mid_burst);
  endtask

  // Cycle count and watchdogs
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES || cycle > last_progress + STALL_CYCLES) begin
      $display("tb_dma: watchdog expired at cycle %0d (last progress at %0d)", cycle,
               last_progress);
      for (int unsigned c = 0; c < N_RD; c++)
      if (rd_busy[c]) $display("tb_dma: read client %0d busy", c);
      for (int unsigned c = 0; c < N_WR; c++)
      if (wr_busy[c]) $display("tb_dma: write client %0d busy", c);
      $display("%0d passed, %0d failed", passed, failed + 1);
      $fatal(1, "tb_dma: watchdog");
    end
  end

  // Watch the bus for bursts and enabled bytes after an error or cancel
  typedef struct {
    int unsigned id;
    int unsigned len;
  } mon_burst_t;

  typedef struct {
    longint unsigned at;
    bit enabled;
  } mon_beat_t;

  bit rd_watch[N_RD];
  longint unsigned rd_watch_at[N_RD];
  int unsigned rd_late_bursts[N_RD];
  int unsigned rd_open[N_RD];
  bit wr_watch[N_WR];
  longint unsigned wr_watch_at[N_WR];
  int unsigned wr_late_bursts[N_WR];
  int unsigned wr_late_strobes[N_WR];
  int unsigned wr_open[N_WR];
  mon_burst_t mon_aw[$];
  mon_beat_t mon_w[$];
  int unsigned mon_beat = 0;

  always @(posedge clk) begin
    if (!rst_n) begin
      mon_aw.delete();
      mon_w.delete();
      mon_beat = 0;
      for (int unsigned c = 0; c < N_RD; c++) begin
        rd_open[c]  = 0;
        rd_watch[c] = 1'b0;
      end
      for (int unsigned c = 0; c < N_WR; c++) begin
        wr_open[c]  = 0;
        wr_watch[c] = 1'b0;
      end
    end else begin
      if (axi_req.ar_valid && axi_rsp.ar_ready && int'(axi_req.ar.id) < N_RD) begin
        int unsigned id;
        id = int'(axi_req.ar.id);
        rd_open[id]++;
        if (rd_watch[id] && cycle > rd_watch_at[id]) rd_late_bursts[id]++;
      end
      if (axi_rsp.r_valid && axi_req.r_ready && int'(axi_rsp.r.id) < N_RD) begin
        int unsigned id;
        id = int'(axi_rsp.r.id);
        if (axi_rsp.r.last) rd_open[id]--;
        if (axi_rsp.r.resp[1] && !rd_watch[id]) begin
          rd_watch[id] = 1'b1;
          rd_watch_at[id] = cycle;
        end
      end
      if (axi_req.aw_valid && axi_rsp.aw_ready && int'(axi_req.aw.id) < N_WR) begin
        mon_burst_t burst;
        burst.id  = int'(axi_req.aw.id);
        burst.len = int'(axi_req.aw.len);
        mon_aw.push_back(burst);
        wr_open[burst.id]++;
        if (wr_watch[burst.id] && cycle > wr_watch_at[burst.id]) wr_late_bursts[burst.id]++;
      end
      if (axi_req.w_valid && axi_rsp.w_ready) begin
        mon_beat_t beat;
        beat.at = cycle;
        beat.enabled = (axi_req.w.strb != '0);
        mon_w.push_back(beat);
      end
      if (axi_rsp.b_valid && axi_req.b_ready && int'(axi_rsp.b.id) < N_WR) begin
        int unsigned id;
        id = int'(axi_rsp.b.id);
        wr_open[id]--;
        if (axi_rsp.b.resp[1] && !wr_watch[id]) begin
          wr_watch[id] = 1'b1;
          wr_watch_at[id] = cycle;
        end
      end
      while (mon_aw.size() != 0 && mon_w.size() != 0) begin
        mon_beat_t   beat;
        int unsigned id;
        beat = mon_w.pop_front();
        id   = mon_aw[0].id;
        if (wr_watch[id] && beat.at > wr_watch_at[id] && beat.enabled) wr_late_strobes[id]++;
        if (mon_beat == mon_aw[0].len) begin
          void'(mon_aw.pop_front());
          mon_beat = 0;
        end else begin
          mon_beat++;
        end
      end
    end
  end

  // Show the first error response of each request to its unit in the second cycle after it
  longint unsigned rd_err_due[N_RD];
  longint unsigned wr_err_due[N_WR];
  int unsigned errors_shown = 0;

  always @(posedge clk) begin
    if (!rst_n) begin
      for (int unsigned c = 0; c < N_RD; c++) rd_err_due[c] = 0;
      for (int unsigned c = 0; c < N_WR; c++) wr_err_due[c] = 0;
    end else begin
      for (int unsigned c = 0; c < N_RD; c++) begin
        if (rd_err_due[c] != 0 && cycle == rd_err_due[c]) begin
          if (!rd_done_err[c]) fail($sformatf("read client %0d: error not shown in 2 cycles", c));
          else errors_shown++;
          rd_err_due[c] = 0;
        end
      end
      for (int unsigned c = 0; c < N_WR; c++) begin
        if (wr_err_due[c] != 0 && cycle == wr_err_due[c]) begin
          if (!wr_done_err[c]) fail($sformatf("write client %0d: error not shown in 2 cycles", c));
          else errors_shown++;
          wr_err_due[c] = 0;
        end
      end
      if (axi_rsp.r_valid && axi_req.r_ready && axi_rsp.r.resp[1] && int'(axi_rsp.r.id) < N_RD &&
          rd_err_due[int'(axi_rsp.r.id)] == 0)
        rd_err_due[int'(axi_rsp.r.id)] = cycle + 2;
      if (axi_rsp.b_valid && axi_req.b_ready && axi_rsp.b.resp[1] && int'(axi_rsp.b.id) < N_WR &&
          wr_err_due[int'(axi_rsp.b.id)] == 0)
        wr_err_due[int'(axi_rsp.b.id)] = cycle + 2;
    end
  end

  // Nothing reaches a client that has no request
  always @(posedge clk) begin
    if (rst_n) begin
      for (int unsigned c = 0; c < N_RD; c++) begin
        if (!rd_busy[c] && (rd_data_valid[c] || rd_done_valid[c])) begin
          fail($sformatf("read client %0d: data or done without a request", c));
        end
      end
      for (int unsigned c = 0; c < N_WR; c++) begin
        if (!wr_busy[c] && (wr_data_ready[c] || wr_done_valid[c])) begin
          fail($sformatf("write client %0d: data taken or done without a request", c));
        end
      end
    end
  end

  initial begin
    int unsigned seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    $display(
        "tb_dma: N_RD %0d N_WR %0d MAX_BURST %0d buffers %0d/%0d (client 0: %0d) requests %0d seed %0d",
        N_RD, N_WR, MAX_BURST, RD_BUF_BEATS, WR_BUF_BEATS, SMALL_BEATS, REQUESTS, seed);

    // Check that the block build is the one of the package
    if (BLOCK_BUILD) begin
      if (!block_build()) begin
        fail("bench parameters differ from the DMA build of the block");
      end else begin
        passed++;
      end
    end
    bus_random();
    repeat (4) @(negedge clk);
    rst_n = 1'b1;

    // Directed edge cases on every client
    $display("tb_dma: phase edges");
    for (int unsigned c = 0; c < N_RD; c++) begin
      read_request(c, rd_base(c) + 32'h0000_0000, 1, 1'b0, CANCEL_NONE, 1'b0);
      read_request(c, rd_base(c) + 32'h0000_000f, 1, 1'b0, CANCEL_NONE, 1'b0);
      read_request(c, rd_base(c) + 32'h0000_0007, 16, 1'b0, CANCEL_NONE, 1'b0);
      read_request(c, rd_base(c) + 32'h0000_0ff9, 40, 1'b0, CANCEL_NONE, 1'b0);
      read_request(c, rd_base(c) + 32'h0000_1000, 4096, 1'b0, CANCEL_NONE, 1'b0);
      read_request(c, rd_base(c) + 32'h0000_2fff, 4098, 1'b0, CANCEL_NONE, 1'b0);
    end
    for (int unsigned c = 0; c < N_WR; c++) begin
      write_request(c, wr_base(c) + 32'h0000_0000, 1, 1'b0, CANCEL_NONE, 1'b0);
      write_request(c, wr_base(c) + 32'h0000_001f, 1, 1'b0, CANCEL_NONE, 1'b0);
      write_request(c, wr_base(c) + 32'h0000_0107, 16, 1'b0, CANCEL_NONE, 1'b0);
      write_request(c, wr_base(c) + 32'h0000_0ff9, 40, 1'b0, CANCEL_NONE, 1'b0);
      write_request(c, wr_base(c) + 32'h0000_1000, 4096, 1'b0, CANCEL_NONE, 1'b0);
      write_request(c, wr_base(c) + 32'h0000_2ff1, 4098, 1'b0, CANCEL_NONE, 1'b0);
    end
    $display("tb_dma: phase edges done, %0d passed, %0d failed", passed, failed);

    // Throughput on an idle bus without stalls
    $display("tb_dma: phase throughput");
    bus_fast();
    client_ready_pct = 100;
    client_valid_pct = 100;
    measure("read aligned", 1'b1, 1, rd_base(1) + 32'h0001_0000, 8192, read_floor());
    measure("read unaligned", 1'b1, 1, rd_base(1) + 32'h0002_0007, 8192, read_floor());
    measure("write aligned", 1'b0, 1, wr_base(1) + 32'h0001_0000, 8192, write_floor());
    measure("write unaligned", 1'b0, 1, wr_base(1) + 32'h0002_0009, 8192, write_floor());
    measure_all(0.95);

    // Report the rate of one client behind a memory of fixed latency
    for (int unsigned latency = 8; latency <= 32; latency += 8) begin
      u_mem.r_latency_min = latency;
      u_mem.r_latency_max = latency;
      u_mem.b_latency_min = latency;
      u_mem.b_latency_max = latency;
      measure($sformatf("read, latency %0d", latency), 1'b1, 1, rd_base(1) + 32'h0003_0000, 8192,
              -1.0);
      measure($sformatf("write, latency %0d", latency), 1'b0, 1, wr_base(1) + 32'h0003_0000, 8192,
              -1.0);
    end
    bus_random();
    client_ready_pct = 70;
    client_valid_pct = 70;
    $display("tb_dma: phase throughput done, %0d passed, %0d failed", passed, failed);

    // Reach the limit of reads outstanding on a slow bus. Each client reads its buffer's worth from
    // one beat below a burst boundary, so it opens a single beat and then bursts up to its buffer.
    $display("tb_dma: phase outstanding");
    u_mem.ar_ready_pct = 100;
    u_mem.r_latency_min = 60;
    u_mem.r_latency_max = 80;
    u_mem.reads_open_peak = 0;
    for (int unsigned c = 0; c < N_RD; c++) begin
      automatic int unsigned client = c;
      threads++;
      fork
        begin
          read_request(client, rd_base(client) + 32'h0000_50f0 + client,
                       RD_CLIENT_BEATS[client] * BEAT_BYTES - client, 1'b0, CANCEL_NONE, 1'b1);
          threads--;
        end
      join_none
    end
    wait_traffic();
    $display("tb_dma: peak reads outstanding %0d of %0d that the buffers allow",
             u_mem.reads_open_peak, reads_reachable());
    if (u_mem.reads_open_peak != reads_reachable()) begin
      fail($sformatf(
           "peak reads outstanding %0d, expected %0d", u_mem.reads_open_peak, reads_reachable()));
    end else begin
      passed++;
    end

    // Reach the limit of writes outstanding behind late responses, four bursts per client
    u_mem.aw_ready_pct  = 100;
    u_mem.w_ready_pct   = 100;
    u_mem.b_latency_min = 60;
    u_mem.b_latency_max = 80;
    for (int unsigned c = 0; c < N_WR; c++) begin
      automatic int unsigned client = c;
      threads++;
      fork
        begin
          write_request(client, wr_base(client) + 32'h0000_5000,
                        4 * WR_CLIENT_BEATS[client] * BEAT_BYTES, 1'b0, CANCEL_NONE, 1'b1);
          threads--;
        end
      join_none
    end
    wait_traffic();
    bus_random();
    $display("tb_dma: phase outstanding done, %0d passed, %0d failed", passed, failed);

    // A full or stopped client beside an error of another
    $display("tb_dma: phase held");
    held_read();
    held_write();
    $display("tb_dma: phase held done, %0d passed, %0d failed", passed, failed);

    // Random traffic without errors
    $display("tb_dma: phase random");
    start_traffic(REQUESTS / 3);
    wait_traffic();
    $display("tb_dma: phase random done, %0d passed, %0d failed", passed, failed);

    // Random traffic with errors and cancels
    $display("tb_dma: phase errors");
    error_pct  = 15;
    cancel_pct = 10;
    start_traffic(REQUESTS);
    wait_traffic();
    $display(
        "tb_dma: phase errors done, %0d passed, %0d failed, %0d read errors, %0d write errors, %0d cancels",
        passed, failed, rd_errors_seen, wr_errors_seen, cancels_seen);

    // Resets in mid-traffic, then a request in the first cycle above each reset
    $display("tb_dma: phase reset");
    for (int unsigned round = 0; round < 4; round++) begin
      start_traffic(REQUESTS);
      repeat ($urandom_range(6000, 300)) @(negedge clk);

      // Reset between two beats of a burst where one comes soon
      for (int unsigned i = 0; i < FILL_CYCLES && !mid_burst(); i++) @(negedge clk);
      $display("tb_dma: reset at cycle %0d with %0d reads open, mid-burst %0d", cycle,
               u_mem.reads_open, mid_burst());
      reset_all($urandom_range(6, 1));
      resets_done++;
      fork
        read_request(0, rd_base(0) + 32'h0000_0005, 300, 1'b0, CANCEL_NONE, 1'b1);
        write_request(0, wr_base(0) + 32'h0008_0ff0, 300, 1'b0, CANCEL_NONE, 1'b1);
      join
      start_traffic(REQUESTS / 8);
      wait_traffic();
    end
    $display("tb_dma: phase reset done, %0d passed, %0d failed", passed, failed);

    // Every burst received all of its beats
    repeat (50) @(negedge clk);
    u_mem.check_idle();
    if (u_mem.protocol_errors != 0)
      fail($sformatf("%0d protocol faults in the memory model", u_mem.protocol_errors));
    else passed++;
    if (u_mem.reads_open_peak != MAX_READS) begin
      $display("tb_dma: note: peak reads outstanding %0d", u_mem.reads_open_peak);
    end
    $display(
        "tb_dma: %0d AR and %0d AW bursts, %0d R and %0d W beats, %0d error responses, peak reads open %0d",
        u_mem.ar_bursts, u_mem.aw_bursts, u_mem.r_beats, u_mem.w_beats, u_mem.error_responses,
        u_mem.reads_open_peak);
    $display(
        "tb_dma: %0d read errors, %0d write errors, %0d cancels, %0d resets, %0d 4 KB crossings",
        rd_errors_seen, wr_errors_seen, cancels_seen, resets_done, crossings);
    $display("tb_dma: %0d errors shown to their unit 2 cycles after the response", errors_shown);
    if (error_pct != 0 && errors_shown == 0) fail("no error response was shown to its unit");
    print_cover();
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "tb_dma: failures");
    $finish;
  end

endmodule

// Bus model self-test

`timescale 1ns / 1ps

module tb_bfm;

  localparam logic [31:0] MEM_BASE = 32'h8000_0000;
  localparam int unsigned MEM_SIZE = 32'h0010_0000;
  localparam int unsigned BEAT_BYTES = 16;
  localparam int unsigned IDS = 16;
  localparam int unsigned REGS = 16;

  typedef logic [BEAT_BYTES*8-1:0] beat_t;

  // Clock and reset
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  longint unsigned cycle = 0;

  always #1.25 clk = !clk;

  always @(posedge clk) cycle <= cycle + 1;

  // Buses
  nbl_pkg::lite_req_t lite_req;
  nbl_pkg::lite_rsp_t lite_rsp;
  nbl_pkg::axi_req_t axi_req;
  nbl_pkg::axi_rsp_t axi_rsp;

  int unsigned passed = 0;
  int unsigned failed = 0;

  // Lite master against a small register file
  nbl_axil_master_bfm lite (
      .clk     (clk),
      .rst_n   (rst_n),
      .lite_req(lite_req),
      .lite_rsp(lite_rsp)
  );

  logic [31:0] regs[REGS];

  // Serve one access at a time, a write only with AW and W together
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lite_rsp <= '0;
      foreach (regs[i]) regs[i] = '0;
    end else begin
      logic [3:0] index;
      if (lite_rsp.b_valid && lite_req.b_ready) lite_rsp.b_valid <= 1'b0;
      if (lite_rsp.r_valid && lite_req.r_ready) lite_rsp.r_valid <= 1'b0;
      if (lite_req.aw_valid && lite_req.w_valid && lite_rsp.aw_ready && lite_rsp.w_ready) begin
        index = lite_req.aw.addr[5:2];
        lite_rsp.b_valid <= 1'b1;
        lite_rsp.b_resp <= lite_req.aw.addr[11:6] == 0 ? nbl_pkg::AXI_RESP_OKAY : nbl_pkg::AXI_RESP_SLVERR;
        if (lite_req.aw.addr[11:6] == 0) regs[index] = lite_req.w.data;
      end else if (lite_req.ar_valid && lite_rsp.ar_ready) begin
        index = lite_req.ar.addr[5:2];
        lite_rsp.r_valid <= 1'b1;
        lite_rsp.r.data <= lite_req.ar.addr[11:6] == 0 ? regs[index] : 32'h0;
        lite_rsp.r.resp <= lite_req.ar.addr[11:6] == 0 ? nbl_pkg::AXI_RESP_OKAY : nbl_pkg::AXI_RESP_SLVERR;
      end
      lite_rsp.aw_ready <= 1'b0;
      lite_rsp.w_ready  <= 1'b0;
      lite_rsp.ar_ready <= 1'b0;
      if (!lite_rsp.b_valid && !lite_rsp.r_valid && $urandom_range(3) != 0) begin
        if (lite_req.aw_valid && lite_req.w_valid && !(lite_rsp.aw_ready && lite_rsp.w_ready)) begin
          lite_rsp.aw_ready <= 1'b1;
          lite_rsp.w_ready  <= 1'b1;
        end else if (lite_req.ar_valid && !lite_rsp.ar_ready && !lite_req.aw_valid) begin
          lite_rsp.ar_ready <= 1'b1;
        end
      end
    end
  end

  // Memory and checker
  nbl_axi_mem_bfm #(
      .BASE(MEM_BASE),
      .SIZE(MEM_SIZE)
  ) mem (
      .clk    (clk),
      .rst_n  (rst_n),
      .axi_req(axi_req),
      .axi_rsp(axi_rsp)
  );

  nbl_axi_checker protocol (
      .clk    (clk),
      .rst_n  (rst_n),
      .axi_req(axi_req),
      .axi_rsp(axi_rsp)
  );

  // Plain AXI4 master, one task per burst
  bit ar_busy = 1'b0;
  bit aw_busy = 1'b0;
  beat_t r_data[IDS][$];
  logic [1:0] r_resp[IDS][$];
  bit r_last[IDS][$];

  // Tasks drive the request channels at the falling edge, the collector drives the ready signals
  nbl_pkg::axi_req_t master_req;
  logic r_ready = 1'b0;
  logic b_ready = 1'b0;

  initial master_req = '0;

  always_comb begin
    axi_req = master_req;
    axi_req.r_ready = r_ready;
    axi_req.b_ready = b_ready;
  end

  always @(posedge clk) begin
    if (axi_rsp.r_valid && axi_req.r_ready) begin
      r_data[axi_rsp.r.id].push_back(axi_rsp.r.data);
      r_resp[axi_rsp.r.id].push_back(axi_rsp.r.resp);
      r_last[axi_rsp.r.id].push_back(axi_rsp.r.last);
    end
    r_ready <= $urandom_range(3) != 0;
    b_ready <= $urandom_range(3) != 0;
  end

  task automatic read_burst(input int unsigned id, input logic [31:0] addr, input int unsigned len,
                            output beat_t data[$], output logic [1:0] resp, output bit last_ok);
    while (ar_busy) @(posedge clk);
    ar_busy = 1'b1;
    @(negedge clk);
    master_req.ar.id = 4'(id);
    master_req.ar.addr = addr;
    master_req.ar.len = 8'(len - 1);
    master_req.ar.size = 3'd4;
    master_req.ar.burst = nbl_pkg::AXI_BURST_INCR;
    master_req.ar_valid = 1'b1;
    do @(posedge clk); while (!axi_rsp.ar_ready);
    @(negedge clk);
    master_req.ar_valid = 1'b0;
    ar_busy = 1'b0;
    data.delete();
    resp = nbl_pkg::AXI_RESP_OKAY;
    last_ok = 1'b1;
    for (int unsigned beat = 0; beat < len; beat++) begin
      while (r_data[id].size() == 0) @(posedge clk);
      data.push_back(r_data[id].pop_front());
      if (r_resp[id][0] != nbl_pkg::AXI_RESP_OKAY) resp = r_resp[id][0];
      void'(r_resp[id].pop_front());
      if (r_last[id].pop_front() != (beat == len - 1)) last_ok = 1'b0;
    end
  endtask

  // Present one read address and leave the data to the collector
  task automatic issue_read(input int unsigned id, input logic [31:0] addr, input int unsigned len);
    @(negedge clk);
    master_req.ar.id = 4'(id);
    master_req.ar.addr = addr;
    master_req.ar.len = 8'(len - 1);
    master_req.ar.size = 3'd4;
    master_req.ar.burst = nbl_pkg::AXI_BURST_INCR;
    master_req.ar_valid = 1'b1;
    do @(posedge clk); while (!axi_rsp.ar_ready);
    @(negedge clk);
    master_req.ar_valid = 1'b0;
  endtask

  task automatic write_burst(input int unsigned id, input logic [31:0] addr, input beat_t data[$],
                             input logic [BEAT_BYTES-1:0] strb, input int unsigned last_at,
                             output logic [1:0] resp);
    while (aw_busy) @(posedge clk);
    aw_busy = 1'b1;
    @(negedge clk);
    master_req.aw.id = 4'(id);
    master_req.aw.addr = addr;
    master_req.aw.len = 8'(data.size() - 1);
    master_req.aw.size = 3'd4;
    master_req.aw.burst = nbl_pkg::AXI_BURST_INCR;
    master_req.aw_valid = 1'b1;
    do @(posedge clk); while (!axi_rsp.aw_ready);
    @(negedge clk);
    master_req.aw_valid = 1'b0;
    foreach (data[beat]) begin
      master_req.w.data  = data[beat];
      master_req.w.strb  = strb;
      master_req.w.last  = beat == last_at;
      master_req.w_valid = 1'b1;
      do @(posedge clk); while (!axi_rsp.w_ready);
      @(negedge clk);
    end
    master_req.w_valid = 1'b0;
    do @(posedge clk); while (!(axi_rsp.b_valid && axi_req.b_ready));
    resp = axi_rsp.b.resp;
    aw_busy = 1'b0;
  endtask

  function automatic void check(bit condition, string text);
    if (condition) passed++;
    else begin
      failed++;
      $display("FAIL: %s", text);
    end
  endfunction

  function automatic beat_t random_beat();
    beat_t beat;
    for (int unsigned i = 0; i < BEAT_BYTES / 4; i++) beat[32*i+:32] = $urandom;
    return beat;
  endfunction

  function automatic beat_t backdoor_beat(logic [31:0] addr);
    beat_t beat;
    for (int unsigned b = 0; b < BEAT_BYTES; b++)
    beat[8*b+:8] = mem.store.read_byte((addr & ~32'hF) + b);
    return beat;
  endfunction

  // Lite loop-back
  task automatic test_lite();
    logic [31:0] expect_regs[REGS];
    logic [31:0] data;
    logic [1:0] resp;
    int unsigned bad = 0;
    $display("lite: 200 random register accesses");
    foreach (expect_regs[i]) expect_regs[i] = '0;
    for (int unsigned n = 0; n < 200; n++) begin
      int unsigned index = $urandom_range(REGS - 1);
      if ($urandom_range(1) == 1) begin
        data = $urandom;
        lite.write(12'(index * 4), data, resp);
        expect_regs[index] = data;
        if (resp != nbl_pkg::AXI_RESP_OKAY) bad++;
      end else begin
        lite.read(12'(index * 4), data, resp);
        if (resp != nbl_pkg::AXI_RESP_OKAY || data != expect_regs[index]) bad++;
      end
    end
    check(bad == 0, $sformatf("lite loop-back: %0d mismatches", bad));
    lite.write(12'h100, 32'h1, resp);
    check(resp == nbl_pkg::AXI_RESP_SLVERR, "lite write outside the map answered SLVERR");
    lite.read(12'h104, data, resp);
    check(resp == nbl_pkg::AXI_RESP_SLVERR && data == 0,
          "lite read outside the map answered SLVERR");
  endtask

  // Random bursts, read back through the bus and the backdoor
  task automatic test_bursts();
    int unsigned bad = 0;
    $display("axi: 60 random write bursts, each read back on 4 IDs at once");
    for (int unsigned n = 0; n < 60; n++) begin
      logic [31:0] addr;
      beat_t data[$];
      int unsigned len;
      logic [1:0] resp;
      len = $urandom_range(16, 1);
      addr = MEM_BASE + 32'($urandom_range(MEM_SIZE / 4096 - 1) * 4096) +
          32'($urandom_range(256 - len) * 16);
      for (int unsigned beat = 0; beat < len; beat++) data.push_back(random_beat());
      write_burst($urandom_range(IDS - 1), addr, data, '1, len - 1, resp);
      if (resp != nbl_pkg::AXI_RESP_OKAY) bad++;
      foreach (data[beat]) if (backdoor_beat(addr + 32'(16 * beat)) != data[beat]) bad++;
      for (int unsigned id = 0; id < 4; id++) issue_read(id, addr, len);
      for (int unsigned id = 0; id < 4; id++) begin
        for (int unsigned beat = 0; beat < len; beat++) begin
          while (r_data[id].size() == 0) @(posedge clk);
          if (r_data[id].pop_front() != data[beat] || r_resp[id].pop_front() != nbl_pkg::AXI_RESP_OKAY ||
              r_last[id].pop_front() != (beat == len - 1))
            bad++;
        end
      end
    end
    check(bad == 0, $sformatf("burst write and read-back: %0d mismatches", bad));
    check(protocol.reads_open_peak >= 2, $sformatf(
          "reads overlapped (peak %0d)", protocol.reads_open_peak));
    check(protocol.interleaved_reads > 0, $sformatf(
          "read beats interleaved across IDs (%0d)", protocol.interleaved_reads));
  endtask

  // Planted errors
  task automatic test_errors();
    beat_t data[$];
    beat_t got[$];
    logic [1:0] resp;
    bit last_ok;
    logic [31:0] addr;
    byte unsigned earlier;
    $display("axi: planted SLVERR and DECERR");
    addr = MEM_BASE + 32'h2000;
    mem.store.add_fault(addr + 32'h35, addr + 32'h35, nbl_pkg::AXI_RESP_SLVERR, 1'b0);
    read_burst(1, addr, 2, got, resp, last_ok);
    check(resp == nbl_pkg::AXI_RESP_OKAY, "read next to the planted error is OKAY");
    read_burst(1, addr, 4, got, resp, last_ok);
    check(resp == nbl_pkg::AXI_RESP_SLVERR && last_ok,
          "read over the planted error answers SLVERR");
    mem.store.add_fault(addr + 32'h100, addr + 32'h100, nbl_pkg::AXI_RESP_DECERR, 1'b1, 1);
    earlier = mem.store.read_byte(addr + 32'h100);
    data.delete();
    data.push_back(random_beat());
    write_burst(2, addr + 32'h100, data, '1, 0, resp);
    check(resp == nbl_pkg::AXI_RESP_DECERR && mem.store.read_byte(addr + 32'h100) == earlier,
          "write over a one-shot error answers DECERR and changes nothing");
    write_burst(2, addr + 32'h100, data, '1, 0, resp);
    check(resp == nbl_pkg::AXI_RESP_OKAY && backdoor_beat(addr + 32'h100) == data[0],
          "the one-shot error is spent");
    read_burst(3, MEM_BASE + MEM_SIZE, 1, got, resp, last_ok);
    check(resp == nbl_pkg::AXI_RESP_DECERR, "read outside the window answers DECERR");
    check(mem.store.count_writes(addr + 32'h100, addr + 32'h10F) == 2,
          "write log holds both bursts");
    mem.store.clear_faults();
  endtask

  // WREADY held from a planted read error's AR until after its beat is taken
  task automatic test_hold();
    beat_t data[$];
    beat_t got[$];
    logic [1:0] resp;
    bit last_ok;
    logic [31:0] addr;
    longint unsigned error_taken;
    longint unsigned beat_taken;
    $display("axi: WREADY held behind a planted read error");
    addr = MEM_BASE + 32'h7000;
    mem.store.add_fault(addr, addr, nbl_pkg::AXI_RESP_SLVERR, 1'b0);
    mem.read_latency_min = 40;
    mem.read_latency_max = 40;
    mem.hold_w_on_error  = 1'b1;
    data.delete();
    data.push_back(random_beat());

    // Write while the error is on its way
    mem.store.start_write_record();
    fork
      read_burst(8, addr, 1, got, resp, last_ok);
      begin
        repeat (5) @(posedge clk);
        write_burst(9, addr + 32'h100, data, '1, 0, resp);
      end
    join
    mem.store.stop_write_record();
    error_taken = 0;
    foreach (mem.store.events[i]) begin
      if (mem.store.events[i].kind == nbl_bfm_pkg::EVENT_R_ERROR_TAKEN && mem.store.events[i].low == addr)
        error_taken = mem.store.events[i].cycle;
    end
    beat_taken = mem.store.beats_written.size() == 1 ? mem.store.beats_written[0].taken : 0;
    check(error_taken > 0 && beat_taken > error_taken + mem.hold_w_cycles, $sformatf(
          "W beat taken in cycle %0d, after the error beat of cycle %0d and %0d held cycles",
          beat_taken,
          error_taken,
          mem.hold_w_cycles
          ));
    mem.hold_w_on_error = 1'b0;
    mem.store.clear_faults();
  endtask

  // Protocol faults that the checker must flag
  task automatic test_checker();
    beat_t data[$];
    logic [1:0] resp;
    int unsigned earlier;
    $display("checker: misplaced WLAST and a burst across 4 KB");
    earlier = protocol.errors;
    for (int unsigned beat = 0; beat < 4; beat++) data.push_back(random_beat());
    write_burst(4, MEM_BASE + 32'h3000, data, '1, 2, resp);
    repeat (4) @(posedge clk);
    check(protocol.errors > earlier, "checker flags WLAST on the wrong beat");
    earlier = protocol.errors;
    write_burst(4, MEM_BASE + 32'h3FE0, data, '1, 3, resp);
    repeat (4) @(posedge clk);
    check(protocol.errors > earlier, "checker flags a burst across 4 KB");
  endtask

  // Reset of the master side and the memory together with reads in flight
  task automatic test_reset();
    beat_t got[$];
    logic [1:0] resp;
    bit last_ok;
    logic [31:0] data;
    bit was_aborted;
    $display("reset: bus models reset together with reads in flight");
    mem.read_latency_min = 30;
    mem.read_latency_max = 60;
    fork
      begin : traffic
        fork
          read_burst(5, MEM_BASE + 32'h4000, 16, got, resp, last_ok);
          read_burst(6, MEM_BASE + 32'h5000, 16, got, resp, last_ok);
        join
      end
      begin
        repeat (20) @(posedge clk);
      end
    join_any
    disable fork;
    ar_busy = 1'b0;
    aw_busy = 1'b0;
    @(negedge clk);
    rst_n = 1'b0;
    master_req = '0;
    repeat (3) @(negedge clk);
    foreach (r_data[id]) begin
      r_data[id].delete();
      r_resp[id].delete();
      r_last[id].delete();
    end
    rst_n = 1'b1;
    mem.set_stalls(1'b1);
    check(mem.open_transfers() == 0 && protocol.idle(), "reset discards transfers on both sides");
    lite.access(1'b0, 12'h0, 32'h0, data, resp, was_aborted);
    check(!was_aborted && resp == nbl_pkg::AXI_RESP_OKAY && data == 0,
          "lite access right after reset");
    read_burst(7, MEM_BASE + 32'h6000, 8, got, resp, last_ok);
    check(resp == nbl_pkg::AXI_RESP_OKAY && last_ok && got[7] == backdoor_beat(MEM_BASE + 32'h6070),
          "burst after reset");
  endtask

  initial begin
    int unsigned seed;
    seed = 1;
    if ($value$plusargs("SEED=%d", seed)) void'($urandom(seed));
    $display("tb_bfm: seed %0d", seed);
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    repeat (3) @(posedge clk);
    test_lite();
    test_bursts();
    test_errors();
    test_hold();
    test_reset();
    check(protocol.errors == 0, $sformatf(
          "checker faults before the planted ones: %0d", protocol.errors));
    test_checker();
    check(lite.errors == 0, $sformatf("lite master saw %0d protocol faults", lite.errors));
    $display("checker: %0d faults flagged, all in the planted phase", protocol.errors);
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "tb_bfm failed");
    $finish;
  end

  initial begin
    #2ms;
    $display("watchdog: tb_bfm did not finish");
    $display("%0d passed, %0d failed", passed, failed + 1);
    $fatal(1, "watchdog");
  end

endmodule

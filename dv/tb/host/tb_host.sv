// Host unit testbench

`timescale 1ns / 1ps

module tb_host #(
    parameter int unsigned LANES = 8,
    parameter int unsigned NM = 16,
    parameter int unsigned PMAX = 6,
    parameter int unsigned BUILT_SLOTS = 4,
    parameter int unsigned SLOT_ENTRIES = 96,
    parameter int unsigned PIPES = 1
);

  import nbl_pkg::*;

  localparam cfg_t CFG = '{
      LANES: LANES,
      NM: NM,
      GF_PMAX: PMAX,
      AXI_ADDR_W: 32,
      AXI_DATA_W: 128,
      AXI_ID_W: 4,
      LITE_ADDR_W: 12,
      LITE_DATA_W: 32,
      SLOTS: BUILT_SLOTS,
      SLOT_ENTRIES: SLOT_ENTRIES,
      PIPES: PIPES
  };
  localparam int unsigned JOBS = (PIPES > 1) ? 8 : 4;
  localparam int unsigned CORE_W = (PIPES > 1) ? $clog2(PIPES) : 1;
  localparam int unsigned WATCHDOG_CYCLES = 400000;

  // Register offsets
  localparam logic [11:0] ID = 12'h000;
  localparam logic [11:0] CONFIG = 12'h004;
  localparam logic [11:0] CTRL = 12'h008;
  localparam logic [11:0] STATUS = 12'h00C;
  localparam logic [11:0] INT_STATUS = 12'h010;
  localparam logic [11:0] INT_ENABLE = 12'h014;
  localparam logic [11:0] ERR_STATUS = 12'h018;
  localparam logic [11:0] ERR_POSITION = 12'h01C;
  localparam logic [11:0] SQ_BASE = 12'h020;
  localparam logic [11:0] SQ_SIZE = 12'h024;
  localparam logic [11:0] SQ_TAIL = 12'h028;
  localparam logic [11:0] SQ_HEAD = 12'h02C;
  localparam logic [11:0] CQ_BASE = 12'h030;
  localparam logic [11:0] CQ_SIZE = 12'h034;
  localparam logic [11:0] CQ_TAIL = 12'h038;
  localparam logic [11:0] CQ_HEAD = 12'h03C;
  localparam logic [11:0] CODE_GEOM = 12'h040;
  localparam logic [11:0] CODE_ENTRIES = 12'h044;
  localparam logic [11:0] CODE_INDEX = 12'h048;
  localparam logic [11:0] CODE_DATA = 12'h04C;
  localparam logic [11:0] CODE_COMMIT = 12'h050;
  localparam logic [11:0] LOAD_STATUS = 12'h054;
  localparam logic [11:0] SLOT_ENTRIES_REG = 12'h05C;
  localparam logic [11:0] SLOT_GEOM = 12'h060;
  localparam logic [11:0] PIPES_REG = 12'h070;
  localparam logic [11:0] BUILD = 12'h074;

  localparam logic [31:0] SQ_ADDR = 32'h0001_0000;
  localparam logic [31:0] CQ_ADDR = 32'h0002_0000;
  // Hold an encode and a full job table of decodes behind it
  localparam int unsigned SQ_ENTRIES = 2 * JOBS;
  localparam int unsigned CQ_ENTRIES = 4;

  localparam int unsigned LOAD_BUSY = 1;
  localparam int unsigned LOAD_OK = 2;
  localparam int unsigned LOAD_BAD = 3;

  // Clock and reset
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1 clk = !clk;

  // Device ports
  lite_req_t lite_req;
  lite_rsp_t lite_rsp;
  logic irq;
  logic fetch_req_valid;
  logic fetch_req_ready;
  logic [31:0] fetch_req_addr;
  logic [15:0] fetch_req_bytes;
  logic fetch_data_valid;
  logic fetch_data_ready;
  logic [127:0] fetch_data;
  logic fetch_data_last;
  logic fetch_done_valid;
  logic fetch_done_err;
  logic fetch_cancel;
  logic cpl_req_valid;
  logic cpl_req_ready;
  logic [31:0] cpl_req_addr;
  logic [15:0] cpl_req_bytes;
  logic cpl_data_valid;
  logic cpl_data_ready;
  logic [127:0] cpl_data;
  logic cpl_done_valid;
  logic cpl_done_err;
  logic cpl_cancel;
  geom_t [SLOTS-1:0] slot_geom;
  logic [PIPES-1:0] code_req_valid;
  logic [PIPES-1:0][SLOT_W-1:0] code_req_slot;
  logic [PIPES-1:0][CIRC_W-1:0] code_req_index;
  logic [PIPES-1:0] code_rsp_valid;
  entry_t [PIPES-1:0] code_rsp_entry;
  logic enc_req_valid;
  logic [SLOT_W-1:0] enc_req_slot;
  logic [CIRC_W-1:0] enc_req_index;
  logic enc_rsp_valid;
  entry_t enc_rsp_entry;
  logic commit_valid;
  logic [SLOT_W-1:0] commit_slot;
  logic commit_busy;
  logic dec_stage_valid;
  logic dec_stage_ready;
  job_t dec_stage_job;
  logic dec_stage_done_valid;
  logic dec_stage_done_err;
  logic enc_stage_valid;
  logic enc_stage_ready;
  job_t enc_stage_job;
  logic enc_stage_done_valid;
  logic enc_stage_done_err;
  logic exec_valid;
  logic exec_ready;
  job_t exec_job;
  logic [CORE_W-1:0] exec_core;
  logic [PIPES-1:0] done_valid;
  logic done_ready;
  status_e [PIPES-1:0] done_status;
  logic [PIPES-1:0][ITER_W-1:0] done_iterations;
  logic ret_valid;
  logic ret_ready;
  job_t ret_job;
  logic [CORE_W-1:0] ret_core;
  logic [PIPES-1:0] out_hold;
  logic ret_done_valid;
  logic ret_done_err;
  logic [15:0] ret_done_changed;

  nbl_host #(
      .CFG(CFG)
  ) dut (
      .clk                 (clk),
      .rst_n               (rst_n),
      .lite_req            (lite_req),
      .lite_rsp            (lite_rsp),
      .irq                 (irq),
      .fetch_req_valid     (fetch_req_valid),
      .fetch_req_ready     (fetch_req_ready),
      .fetch_req_addr      (fetch_req_addr),
      .fetch_req_bytes     (fetch_req_bytes),
      .fetch_data_valid    (fetch_data_valid),
      .fetch_data_ready    (fetch_data_ready),
      .fetch_data          (fetch_data),
      .fetch_data_last     (fetch_data_last),
      .fetch_done_valid    (fetch_done_valid),
      .fetch_done_err      (fetch_done_err),
      .fetch_cancel        (fetch_cancel),
      .cpl_req_valid       (cpl_req_valid),
      .cpl_req_ready       (cpl_req_ready),
      .cpl_req_addr        (cpl_req_addr),
      .cpl_req_bytes       (cpl_req_bytes),
      .cpl_data_valid      (cpl_data_valid),
      .cpl_data_ready      (cpl_data_ready),
      .cpl_data            (cpl_data),
      .cpl_done_valid      (cpl_done_valid),
      .cpl_done_err        (cpl_done_err),
      .cpl_cancel          (cpl_cancel),
      .slot_geom           (slot_geom),
      .code_req_valid      (code_req_valid),
      .code_req_slot       (code_req_slot),
      .code_req_index      (code_req_index),
      .code_rsp_valid      (code_rsp_valid),
      .code_rsp_entry      (code_rsp_entry),
      .enc_req_valid       (enc_req_valid),
      .enc_req_slot        (enc_req_slot),
      .enc_req_index       (enc_req_index),
      .enc_rsp_valid       (enc_rsp_valid),
      .enc_rsp_entry       (enc_rsp_entry),
      .commit_valid        (commit_valid),
      .commit_slot         (commit_slot),
      .commit_busy         (commit_busy),
      .dec_stage_valid     (dec_stage_valid),
      .dec_stage_ready     (dec_stage_ready),
      .dec_stage_job       (dec_stage_job),
      .dec_stage_done_valid(dec_stage_done_valid),
      .dec_stage_done_err  (dec_stage_done_err),
      .enc_stage_valid     (enc_stage_valid),
      .enc_stage_ready     (enc_stage_ready),
      .enc_stage_job       (enc_stage_job),
      .enc_stage_done_valid(enc_stage_done_valid),
      .enc_stage_done_err  (enc_stage_done_err),
      .exec_valid          (exec_valid),
      .exec_ready          (exec_ready),
      .exec_job            (exec_job),
      .exec_core           (exec_core),
      .done_valid          (done_valid),
      .done_ready          (done_ready),
      .done_status         (done_status),
      .done_iterations     (done_iterations),
      .ret_valid           (ret_valid),
      .ret_ready           (ret_ready),
      .ret_job             (ret_job),
      .ret_core            (ret_core),
      .out_hold            (out_hold),
      .ret_done_valid      (ret_done_valid),
      .ret_done_err        (ret_done_err),
      .ret_done_changed    (ret_done_changed)
  );

  // Scoreboard state
  int unsigned passed = 0;
  int unsigned failed = 0;
  int unsigned cycle = 0;
  logic [7:0] mem[logic [31:0]];

  typedef struct {
    logic [15:0] tag;
    logic [1:0]  status;
    logic [7:0]  iterations;
    logic [15:0] changed;
  } expect_t;

  typedef struct {
    logic       valid;
    logic [3:0] p;
    logic [5:0] z;
    logic [3:0] rows;
    logic [5:0] cols;
  } code_t;

  expect_t expected[$];
  code_t slot_code[SLOTS];
  logic [15:0] staged_tags[$];
  logic [15:0] executed_tags[$];
  logic [15:0] retired_tags[$];
  logic [15:0] finished_tags[$];
  logic [5:0] staged_z[logic [15:0]];
  bit stage_error[logic [15:0]];
  bit retire_error[logic [15:0]];
  bit fetch_error_once[logic [31:0]];
  int unsigned cpl_errors_pending = 0;
  bit hold_stage = 0;
  int unsigned sq_tail_model = 0;
  int unsigned cq_head_model = 0;
  bit cq_phase_model = 1;
  int unsigned in_stage = 0;

  // Count cycles and stop a hung run
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) begin
      $display("tb_host: watchdog expired at cycle %0d", cycle);
      failed++;
      $display("%0d passed, %0d failed", passed, failed);
      $fatal(1, "tb_host: watchdog");
    end
  end

  // End the run at the first failure when +stop_first=1 is given
  bit stop_first = 0;

  initial void'($value$plusargs("stop_first=%d", stop_first));

  function automatic void check(bit condition, string what);
    if (condition) passed++;
    else begin
      failed++;
      $display("tb_host: FAIL %s (cycle %0d)", what, cycle);
      if (stop_first) begin
        $display("%0d passed, %0d failed", passed, failed);
        $fatal(1, "tb_host: stopped at the first failure");
      end
    end
  endfunction

  function automatic logic [7:0] mem_byte(logic [31:0] address);
    return mem.exists(address) ? mem[address] : 8'h00;
  endfunction

  // AXI4-Lite master
  typedef struct {
    bit write;
    logic [11:0] address;
    logic [31:0] data;
    logic [3:0] strb;
    int unsigned id;
  } bus_op_t;

  typedef struct {
    logic [31:0] data;
    logic [1:0]  resp;
  } bus_result_t;

  bus_op_t bus_ops[$];
  bus_result_t bus_results[int unsigned];
  int unsigned bus_next_id = 0;

  logic aw_valid = 1'b0;
  logic [11:0] aw_addr = '0;
  logic w_valid = 1'b0;
  logic [31:0] w_data = '0;
  logic [3:0] w_strb = '0;
  logic b_ready = 1'b0;
  logic ar_valid = 1'b0;
  logic [11:0] ar_addr = '0;
  logic r_ready = 1'b0;

  always_comb begin
    lite_req = '0;
    lite_req.aw_valid = aw_valid;
    lite_req.aw.addr = aw_addr;
    lite_req.w_valid = w_valid;
    lite_req.w.data = w_data;
    lite_req.w.strb = w_strb;
    lite_req.b_ready = b_ready;
    lite_req.ar_valid = ar_valid;
    lite_req.ar.addr = ar_addr;
    lite_req.r_ready = r_ready;
  end

  // Run bus operations in one process, so that callers stay small
  initial begin
    forever begin
      bus_op_t op;
      bus_result_t result;
      wait (bus_ops.size() != 0);
      op = bus_ops.pop_front();
      repeat ($urandom_range(1, 3)) @(posedge clk);
      if (op.write) begin
        bit aw_done;
        bit w_done;
        int unsigned aw_delay;
        int unsigned w_delay;
        aw_done  = 0;
        w_done   = 0;

        // Raise AW and W up to two cycles apart
        aw_delay = $urandom_range(0, 2);
        w_delay  = $urandom_range(0, 2);
        aw_addr <= op.address;
        w_data  <= op.data;
        w_strb  <= op.strb;
        while (!(aw_done && w_done)) begin
          if (!aw_done && !aw_valid) begin
            if (aw_delay == 0) aw_valid <= 1'b1;
            else aw_delay--;
          end
          if (!w_done && !w_valid) begin
            if (w_delay == 0) w_valid <= 1'b1;
            else w_delay--;
          end
          @(posedge clk);
          if (aw_valid && lite_rsp.aw_ready) begin
            aw_done = 1;
            aw_valid <= 1'b0;
          end
          if (w_valid && lite_rsp.w_ready) begin
            w_done = 1;
            w_valid <= 1'b0;
          end
        end
        // Hold the response back for a few cycles to test its stability
        repeat ($urandom_range(0, 3)) @(posedge clk);
        b_ready <= 1'b1;
        do @(posedge clk); while (!(lite_rsp.b_valid && b_ready));
        result.data = '0;
        result.resp = lite_rsp.b_resp;
        b_ready <= 1'b0;
      end else begin
        ar_valid <= 1'b1;
        ar_addr  <= op.address;
        do @(posedge clk); while (!(ar_valid && lite_rsp.ar_ready));
        ar_valid <= 1'b0;
        repeat ($urandom_range(0, 3)) @(posedge clk);
        r_ready <= 1'b1;
        do @(posedge clk); while (!(lite_rsp.r_valid && r_ready));
        result.data = lite_rsp.r.data;
        result.resp = lite_rsp.r.resp;
        r_ready <= 1'b0;
      end
      bus_results[op.id] = result;
    end
  end

  // Count write handshakes that take AW and W in different cycles
  int unsigned split_writes = 0;

  always @(posedge clk) begin
    if (rst_n && ((aw_valid && lite_rsp.aw_ready) != (w_valid && lite_rsp.w_ready))) begin
      split_writes++;
      $display("tb_host: AW and W taken in different cycles at cycle %0d", cycle);
    end
  end

  task automatic bus_access(input bit write, input logic [11:0] address, input logic [31:0] data,
                            input logic [3:0] strb, output bus_result_t result);
    int unsigned id;
    id = bus_next_id++;
    bus_ops.push_back('{write: write, address: address, data: data, strb: strb, id: id});
    wait (bus_results.exists(id));
    result = bus_results[id];
    bus_results.delete(id);
  endtask

  task automatic lite_write(input logic [11:0] address, input logic [31:0] data,
                            output logic [1:0] resp, input logic [3:0] strb = 4'hF);
    bus_result_t result;
    bus_access(1'b1, address, data, strb, result);
    resp = result.resp;
  endtask

  task automatic lite_read(input logic [11:0] address, output logic [31:0] data,
                           output logic [1:0] resp);
    bus_result_t result;
    bus_access(1'b0, address, '0, '0, result);
    data = result.data;
    resp = result.resp;
  endtask

  task automatic write_ok(input logic [11:0] address, input logic [31:0] data);
    logic [1:0] resp;
    lite_write(address, data, resp);
    check(resp == AXI_RESP_OKAY, $sformatf("write 0x%03x answered OKAY", address));
  endtask

  task automatic write_refused(input logic [11:0] address, input logic [31:0] data,
                               input logic [3:0] strb = 4'hF);
    logic [1:0] resp;
    lite_write(address, data, resp, strb);
    check(resp == AXI_RESP_SLVERR, $sformatf("write 0x%03x refused with SLVERR", address));
  endtask

  task automatic read_reg(input logic [11:0] address, output logic [31:0] data);
    logic [1:0] resp;
    lite_read(address, data, resp);
    check(resp == AXI_RESP_OKAY, $sformatf("read 0x%03x answered OKAY", address));
  endtask

  task automatic expect_reg(input logic [11:0] address, input logic [31:0] value,
                            input logic [31:0] mask = '1);
    logic [31:0] data;
    read_reg(address, data);
    check((data & mask) == (value & mask), $sformatf(
          "register 0x%03x reads 0x%08x, expected 0x%08x", address, data & mask, value & mask));
  endtask

  // Descriptor fetch stand-in: two beats, random gaps, optional error
  initial begin
    fetch_req_ready  = 1'b0;
    fetch_data_valid = 1'b0;
    fetch_data       = '0;
    fetch_data_last  = 1'b0;
    fetch_done_valid = 1'b0;
    fetch_done_err   = 1'b0;
    forever begin
      @(posedge clk);
      if (fetch_req_valid && fetch_req_ready) begin
        logic [31:0] address;
        bit error;
        address = fetch_req_addr;
        check(fetch_req_bytes == 16'd32, "descriptor fetch asks for 32 bytes");
        error = fetch_error_once.exists(address);
        if (error) fetch_error_once.delete(address);
        fetch_req_ready <= 1'b0;
        for (int beat = 0; beat < 2; beat++) begin
          logic [127:0] data;
          int unsigned gap;
          for (int b = 0; b < 16; b++)
          data[8*b+:8] = error ? 8'h00 : mem_byte(address + 32'(16 * beat + b));
          gap = $urandom_range(0, 3);
          if (gap != 0) begin
            fetch_data_valid <= 1'b0;
            repeat (gap) @(posedge clk);
          end
          fetch_data_valid <= 1'b1;
          fetch_data <= data;
          fetch_data_last <= (beat == 1);
          do @(posedge clk); while (!(fetch_data_valid && fetch_data_ready));
        end
        fetch_data_valid <= 1'b0;
        fetch_data_last  <= 1'b0;
        repeat ($urandom_range(0, 2)) @(posedge clk);
        fetch_done_valid <= 1'b1;
        fetch_done_err   <= error;
        @(posedge clk);
        fetch_done_valid <= 1'b0;
        fetch_done_err   <= 1'b0;
      end else begin
        fetch_req_ready <= ($urandom_range(0, 3) != 0);
      end
    end
  end

  // Completion write stand-in
  initial begin
    cpl_req_ready  = 1'b0;
    cpl_data_ready = 1'b0;
    cpl_done_valid = 1'b0;
    cpl_done_err   = 1'b0;
    forever begin
      @(posedge clk);
      if (cpl_req_valid && cpl_req_ready) begin
        logic [31:0] address;
        bit error;
        address = cpl_req_addr;
        check(cpl_req_bytes == 16'd16, "completion write of 16 bytes");
        error = (cpl_errors_pending != 0);
        if (error) cpl_errors_pending--;
        cpl_req_ready  <= 1'b0;
        cpl_data_ready <= 1'b1;
        do @(posedge clk); while (!(cpl_data_valid && cpl_data_ready));
        cpl_data_ready <= 1'b0;
        if (!error) for (int b = 0; b < 16; b++) mem[address+32'(b)] = cpl_data[8*b+:8];
        repeat ($urandom_range(1, 4)) @(posedge clk);
        cpl_done_valid <= 1'b1;
        cpl_done_err   <= error;
        @(posedge clk);
        cpl_done_valid <= 1'b0;
        cpl_done_err   <= 1'b0;
      end else begin
        cpl_req_ready <= ($urandom_range(0, 2) != 0);
      end
    end
  end

  // Stage stand-ins
  task automatic stage_unit(input bit encode);
    forever begin
      @(posedge clk);
      if (encode ? (enc_stage_valid && enc_stage_ready) : (dec_stage_valid && dec_stage_ready)) begin
        job_t job;
        job = encode ? enc_stage_job : dec_stage_job;
        check(job.op == (encode ? OP_ENCODE : OP_DECODE) && !job.bad,
              "stage command matches its unit");
        staged_tags.push_back(job.tag);
        staged_z[job.tag] = job.z;
        in_stage++;
        check(in_stage == 1, "one job in stage");
        if (encode) enc_stage_ready <= 1'b0;
        else dec_stage_ready <= 1'b0;
        repeat ($urandom_range(2, 30)) @(posedge clk);
        in_stage--;
        if (encode) begin
          enc_stage_done_valid <= 1'b1;
          enc_stage_done_err   <= stage_error.exists(job.tag);
        end else begin
          dec_stage_done_valid <= 1'b1;
          dec_stage_done_err   <= stage_error.exists(job.tag);
        end
        @(posedge clk);
        if (encode) begin
          enc_stage_done_valid <= 1'b0;
          enc_stage_done_err   <= 1'b0;
        end else begin
          dec_stage_done_valid <= 1'b0;
          dec_stage_done_err   <= 1'b0;
        end
      end else begin
        if (encode) enc_stage_ready <= !hold_stage && ($urandom_range(0, 2) != 0);
        else dec_stage_ready <= !hold_stage && ($urandom_range(0, 2) != 0);
      end
    end
  endtask

  initial begin
    dec_stage_ready = 1'b0;
    dec_stage_done_valid = 1'b0;
    dec_stage_done_err = 1'b0;
    enc_stage_ready = 1'b0;
    enc_stage_done_valid = 1'b0;
    enc_stage_done_err = 1'b0;
    fork
      stage_unit(0);
      stage_unit(1);
    join_none
  end

  // Decode core stand-in
  function automatic status_e decode_status(logic [15:0] tag);
    return tag[0] ? STATUS_MAX_ITER : STATUS_OK;
  endfunction

  function automatic logic [7:0] decode_iterations(logic [15:0] tag);
    return 8'(tag[3:0] + 1);
  endfunction

  function automatic logic [15:0] decode_changed(logic [15:0] tag);
    return tag ^ 16'h0A5A;
  endfunction

  // Decode cores and nbl_out stand-ins. A core finishes a decode only after nbl_out has read the
  // rows of its previous one, and nbl_out holds those rows from the done report until it has read
  // them after taking the core. It may then wait long for its write before it reports.
  bit spread_latency = 0;
  bit hold_exec = 0;
  logic [PIPES-1:0] core_busy;
  logic [PIPES-1:0][15:0] core_tag;
  int unsigned core_wait[PIPES];
  logic [PIPES-1:0] rows_unread;
  logic exec_held;
  logic [CORE_W-1:0] exec_held_core;
  logic out_busy;
  logic [CORE_W-1:0] out_core;
  logic [15:0] out_tag;
  logic out_rows_read;
  int unsigned out_wait;
  int unsigned finish_queue[$];
  int unsigned overtakes = 0;
  int unsigned dispatches_behind = 0;
  int unsigned dispatches_beside = 0;
  int unsigned finishes_behind_write = 0;
  int unsigned offers_checked = 0;

  assign out_hold = rows_unread | (done_valid & {PIPES{done_ready}});

  function automatic int unsigned core_latency();
    return spread_latency ? $urandom_range(5, 150) : $urandom_range(5, 60);
  endfunction

  function automatic int unsigned write_latency();
    if (spread_latency && $urandom_range(0, 4) == 0) return $urandom_range(100, 300);
    return $urandom_range(0, 20);
  endfunction

  // Check the core chosen for a decode against the dispatch rules
  function automatic void check_dispatch(int unsigned core, job_t job);
    bit empty_seen;
    int unsigned empty_first;
    bit reading;
    check(job.op == OP_DECODE && !job.bad, "execute receives a valid decode");
    check(core < PIPES, $sformatf("decode given to core %0d of %0d", core, PIPES));
    if (core >= PIPES) return;
    reading = rows_unread[core] && out_busy && !out_rows_read && out_core == CORE_W'(core);
    check(!core_busy[core] && (!rows_unread[core] || reading), $sformatf(
          "decode 0x%04x given to core %0d, which is free or read by nbl_out", job.tag, core));
    empty_seen  = 0;
    empty_first = 0;
    for (int k = PIPES - 1; k >= 0; k--) begin
      if (!core_busy[k] && !rows_unread[k]) begin
        empty_seen  = 1;
        empty_first = k;
      end
    end
    if (exec_held)
      check(core == int'(exec_held_core), $sformatf(
            "decode 0x%04x stays on its offered core", job.tag));
    else if (empty_seen)
      check(core == empty_first, $sformatf(
            "decode 0x%04x given to core %0d while core %0d is empty", job.tag, core, empty_first));
    if (reading) dispatches_behind++;
    for (int k = 0; k < PIPES; k++) begin
      if (k != core && rows_unread[k] && out_busy && !out_rows_read && out_core == CORE_W'(k) &&
          !rows_unread[core])
        dispatches_beside++;
    end
  endfunction

  // Check that a decode waiting at execute is offered whenever a core may take it, and only then,
  // to the first empty core or else to the core whose rows nbl_out reads. Whether a decode waits is
  // read from the job table, because the stage and bubble timing ahead of execute is not modelled.
  function automatic void check_offer();
    bit may_take;
    int unsigned first;
    may_take = 0;
    first = 0;
    for (int k = PIPES - 1; k >= 0; k--) begin
      if (!core_busy[k] && rows_unread[k] && out_busy && !out_rows_read && out_core == CORE_W'(k))
      begin
        may_take = 1;
        first = k;
      end
    end
    for (int k = PIPES - 1; k >= 0; k--) begin
      if (!core_busy[k] && !rows_unread[k]) begin
        may_take = 1;
        first = k;
      end
    end
    offers_checked++;
    if (exec_valid != may_take || (may_take && int'(exec_core) != first))
      check(0, $sformatf(
            "decode at execute offered %0d to core %0d, expected %0d to core %0d",
            exec_valid,
            exec_core,
            may_take,
            first
            ));
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      exec_ready <= 1'b0;
      done_valid <= '0;
      for (int k = 0; k < PIPES; k++) done_status[k] <= STATUS_OK;
      done_iterations <= '0;
      ret_ready <= 1'b0;
      ret_done_valid <= 1'b0;
      ret_done_err <= 1'b0;
      ret_done_changed <= '0;
      core_busy <= '0;
      core_tag <= '0;
      rows_unread <= '0;
      exec_held <= 1'b0;
      exec_held_core <= '0;
      out_busy <= 1'b0;
      out_core <= '0;
      out_tag <= '0;
      out_rows_read <= 1'b0;
      out_wait <= 0;
      for (int k = 0; k < PIPES; k++) core_wait[k] <= 0;
      finish_queue.delete();
    end else begin
      // Take a decode on the chosen core
      if (dut.u_jobs.exec_runs && !exec_held) check_offer();
      exec_held <= exec_valid && !exec_ready;
      exec_held_core <= exec_core;
      if (exec_valid && exec_ready) begin
        check_dispatch(int'(exec_core), exec_job);
        executed_tags.push_back(exec_job.tag);
        if (int'(exec_core) < PIPES) begin
          core_busy[exec_core] <= 1'b1;
          core_tag[exec_core]  <= exec_job.tag;
          core_wait[exec_core] <= core_latency();
        end
        exec_ready <= 1'b0;
      end else begin
        exec_ready <= !hold_exec && ($urandom_range(0, 2) != 0);
      end

      // Finish when the decode is over and the previous rows have been read, the lower core
      // first in the finish order
      for (int k = 0; k < PIPES; k++) begin
        if (done_valid[k] && done_ready) begin
          done_valid[k]  <= 1'b0;
          core_busy[k]   <= 1'b0;
          rows_unread[k] <= 1'b1;
          finish_queue.push_back(k);
          finished_tags.push_back(core_tag[k]);
          if (out_busy && out_rows_read && out_core == CORE_W'(k)) finishes_behind_write++;
          for (int other = 0; other < PIPES; other++) begin
            if (other != k && core_busy[other] && !done_valid[other] && core_tag[other] < core_tag[k])
              overtakes++;
          end
        end else if (core_busy[k] && !done_valid[k]) begin
          if (core_wait[k] != 0) begin
            core_wait[k] <= core_wait[k] - 1;
          end else if (!rows_unread[k]) begin
            done_valid[k] <= 1'b1;
            done_status[k] <= decode_status(core_tag[k]);
            done_iterations[k] <= decode_iterations(core_tag[k]);
          end
        end
      end

      // Take the core that finished first, read its rows, then write and report
      ret_done_valid <= 1'b0;
      ret_done_err   <= 1'b0;
      if (ret_valid && ret_ready) begin
        check(ret_job.op == OP_DECODE, "retire receives a decode");
        check(finish_queue.size() != 0 && int'(ret_core) == finish_queue[0], $sformatf(
              "nbl_out takes core %0d, the first that finished", ret_core));
        check(int'(ret_core) < PIPES && ret_job.tag == core_tag[ret_core] && !core_busy[ret_core],
              $sformatf(
              "nbl_out takes the decode 0x%04x that core %0d finished", ret_job.tag, ret_core));
        if (finish_queue.size() != 0) void'(finish_queue.pop_front());
        retired_tags.push_back(ret_job.tag);
        out_busy <= 1'b1;
        out_core <= ret_core;
        out_tag <= ret_job.tag;
        out_rows_read <= 1'b0;
        out_wait <= $urandom_range(1, 30);
        ret_ready <= 1'b0;
      end else if (out_busy && !out_rows_read) begin
        if (out_wait != 0) begin
          out_wait <= out_wait - 1;
        end else begin
          rows_unread[out_core] <= 1'b0;
          out_rows_read <= 1'b1;
          out_wait <= write_latency();
        end
      end else if (out_busy) begin
        if (out_wait != 0) begin
          out_wait <= out_wait - 1;
        end else begin
          ret_done_valid <= 1'b1;
          ret_done_err <= retire_error.exists(out_tag);
          ret_done_changed <= decode_changed(out_tag);
          out_busy <= 1'b0;
        end
      end else begin
        ret_ready <= !ret_done_valid && ($urandom_range(0, 2) != 0);
      end
    end
  end

  // Core commit stand-in: edge orders take a few cycles
  initial begin
    commit_busy = 1'b0;
    forever begin
      @(posedge clk);
      if (commit_valid) begin
        commit_busy <= 1'b1;
        repeat ($urandom_range(1, 20)) @(posedge clk);
        commit_busy <= 1'b0;
      end
    end
  end

  // Table readers: the code port of each core and the encoder port read the entries that the
  // firmware tasks loaded, at random and in sweeps over a whole slot on every port at once
  typedef struct {
    int unsigned slot;
    int unsigned index;
  } read_t;

  logic [31:0] slot_words[SLOTS][$];
  bit slot_readable[SLOTS];
  read_t sweep_reads[$];
  read_t code_issued[PIPES][$];
  read_t enc_issued[$];
  bit reads_on = 0;
  int unsigned code_reads = 0;
  int unsigned enc_reads = 0;
  int unsigned paired_reads = 0;
  int unsigned read_errors = 0;

  function automatic logic [31:0] entry_word(entry_t value);
    return (32'(value.row) << 24) | (32'(value.column) << 16) | (32'(value.exponent) << 8) |
        32'(value.shift);
  endfunction

  // Pick a random entry of a slot that holds a code and is not being committed
  function automatic bit pick_read(output read_t read);
    int unsigned choices[$];
    for (int unsigned s = 0; s < SLOTS; s++) begin
      if (slot_readable[s] && slot_words[s].size() != 0) choices.push_back(s);
    end
    if (choices.size() == 0) return 0;
    read.slot  = choices[$urandom_range(0, choices.size()-1)];
    read.index = $urandom_range(0, slot_words[read.slot].size() - 1);
    return 1;
  endfunction

  function automatic void check_read(string port, read_t read, entry_t value);
    logic [31:0] want;
    want = slot_words[read.slot][read.index];
    if (entry_word(value) != want) begin
      read_errors++;
      check(0, $sformatf(
            "%s port read of slot %0d entry %0d gives 0x%08x, loaded 0x%08x",
            port,
            read.slot,
            read.index,
            entry_word(
                value
            ),
            want
            ));
    end
  endfunction

  initial begin
    code_req_valid = '0;
    code_req_slot  = '0;
    code_req_index = '0;
    enc_req_valid  = 1'b0;
    enc_req_slot   = '0;
    enc_req_index  = '0;
  end

  always @(posedge clk) begin
    read_t code_read[PIPES];
    read_t enc_read;
    bit code_go[PIPES];
    bit enc_go;
    bit all_go;

    // Drop the requests that a reset ends
    if (!rst_n) begin
      for (int k = 0; k < PIPES; k++) code_issued[k] = {};
      enc_issued = {};
    end

    // Check the responses of requests two cycles back, in order
    for (int k = 0; k < PIPES; k++) begin
      if (code_rsp_valid[k]) begin
        if (code_issued[k].size() == 0)
          check(0, $sformatf("code port %0d response without a request", k));
        else check_read($sformatf("code %0d", k), code_issued[k].pop_front(), code_rsp_entry[k]);
      end
    end
    if (enc_rsp_valid) begin
      if (enc_issued.size() == 0) check(0, "encoder port response without a request");
      else check_read("encoder", enc_issued.pop_front(), enc_rsp_entry);
    end

    // Issue a sweep read on every port, or random reads on any
    for (int k = 0; k < PIPES; k++) code_go[k] = 0;
    enc_go = 0;
    if (rst_n && sweep_reads.size() != 0) begin
      enc_read = sweep_reads.pop_front();
      enc_go   = 1;
      for (int k = 0; k < PIPES; k++) begin
        code_read[k] = enc_read;
        code_go[k]   = 1;
      end
    end else if (rst_n && reads_on) begin
      for (int k = 0; k < PIPES; k++) begin
        if ($urandom_range(0, 1) == 0) code_go[k] = pick_read(code_read[k]);
      end
      if ($urandom_range(0, 1) == 0) enc_go = pick_read(enc_read);
    end
    all_go = enc_go;
    for (int k = 0; k < PIPES; k++) begin
      code_req_valid[k] <= code_go[k];
      if (code_go[k]) begin
        code_req_slot[k]  <= SLOT_W'(code_read[k].slot);
        code_req_index[k] <= CIRC_W'(code_read[k].index);
        code_issued[k].push_back(code_read[k]);
        code_reads++;
      end
      all_go &= code_go[k];
    end
    enc_req_valid <= enc_go;
    if (enc_go) begin
      enc_req_slot  <= SLOT_W'(enc_read.slot);
      enc_req_index <= CIRC_W'(enc_read.index);
      enc_issued.push_back(enc_read);
      enc_reads++;
    end
    if (all_go) paired_reads++;
  end

  // Read every entry of a slot on every port in the same cycles and wait for the answers
  task automatic sweep_slot(input int unsigned slot);
    int unsigned errors_before = read_errors;
    for (int unsigned i = 0; i < slot_words[slot].size(); i++) sweep_reads.push_back('{slot, i});
    wait (sweep_reads.size() == 0);
    repeat (4) @(posedge clk);
    check(read_errors == errors_before, $sformatf(
          "slot %0d reads back its %0d entries on every port", slot, slot_words[slot].size()));
  endtask

  // Firmware tasks
  task automatic setup_rings();
    write_ok(SQ_BASE, SQ_ADDR);
    write_ok(SQ_SIZE, SQ_ENTRIES);
    write_ok(CQ_BASE, CQ_ADDR);
    write_ok(CQ_SIZE, CQ_ENTRIES);
    for (int i = 0; i < 16 * CQ_ENTRIES; i++) mem[CQ_ADDR+32'(i)] = 8'h00;
    sq_tail_model  = 0;
    cq_head_model  = 0;
    cq_phase_model = 1;
    write_ok(INT_ENABLE, 32'h7);
    write_ok(CTRL, 32'h1);
  endtask

  // Take one record if one is there, check it against the expected list
  task automatic poll_one(output bit taken);
    logic [31:0] address;
    logic [127:0] record;
    expect_t want;
    address = CQ_ADDR + 32'(16 * cq_head_model);
    for (int b = 0; b < 16; b++) record[8*b+:8] = mem_byte(address + 32'(b));
    taken = (record[64] == cq_phase_model);
    if (!taken) return;
    check(expected.size() != 0, "a completion was expected");
    if (expected.size() != 0) begin
      want = expected.pop_front();
      check(record[15:0] == want.tag, $sformatf(
            "completion tag 0x%04x, expected 0x%04x", record[15:0], want.tag));
      check(record[17:16] == want.status, $sformatf(
            "tag 0x%04x status %0d, expected %0d", want.tag, record[17:16], want.status));
      check(record[31:24] == want.iterations && record[47:32] == want.changed, $sformatf(
            "tag 0x%04x iterations %0d changed 0x%04x, expected %0d 0x%04x",
            want.tag,
            record[31:24],
            record[47:32],
            want.iterations,
            want.changed
            ));
      check(record[23:18] == '0 && record[63:48] == '0 && record[127:65] == '0,
            "reserved record bits are 0");
    end
    cq_head_model = (cq_head_model + 1) % CQ_ENTRIES;
    if (cq_head_model == 0) cq_phase_model = !cq_phase_model;
    write_ok(CQ_HEAD, 32'(cq_head_model));
  endtask

  // Consume completions in the background while polling is on
  bit polling = 0;

  initial begin
    forever begin
      bit taken;
      wait (polling);
      poll_one(taken);
      if (!taken) repeat (20) @(posedge clk);
    end
  end

  task automatic drain(input int unsigned limit = 100000);
    int unsigned start = cycle;
    polling = 1;
    wait (expected.size() == 0 || cycle - start >= limit);
    polling = 0;
    check(expected.size() == 0, "every expected completion arrived");
    repeat (40) @(posedge clk);
  endtask

  // Wait for room in the submission ring, consuming completions meanwhile
  task automatic wait_ring_room();
    logic [31:0] head;
    int unsigned start = cycle;
    polling = 1;
    do
      read_reg(SQ_HEAD, head);
    while ((sq_tail_model + 1) % SQ_ENTRIES == int'(head[15:0]) && cycle - start < 50000);
    polling = 0;
  endtask

  // Read the load status until the commit is over, consuming completions meanwhile
  task automatic wait_load(output logic [31:0] status);
    int unsigned start = cycle;
    polling = 1;
    do read_reg(LOAD_STATUS, status); while (status[1:0] == LOAD_BUSY && cycle - start < 50000);
    polling = 0;
    repeat (40) @(posedge clk);
  endtask

  // Place a descriptor and predict its completion from the slot model
  task automatic submit(input logic [7:0] op, input logic [1:0] slot, input logic [15:0] tag,
                        input logic [7:0] max_iter = 8'd10, input logic combine = 1'b0,
                        input logic [31:0] harq = 32'h0, input logic [7:0] punct = 8'd0,
                        input logic [15:0] short_syms = 16'd0, input bit advance = 1,
                        input logic et = 1'b1);
    logic [255:0] desc;
    logic [31:0] address;
    expect_t want;
    code_t code;
    int info;
    bit bad;
    desc = '0;
    desc[7:0] = op;
    desc[9:8] = slot;
    desc[10] = combine;
    desc[11] = et;
    desc[23:16] = max_iter;
    desc[31:24] = punct;
    desc[47:32] = tag;
    desc[63:48] = short_syms;
    desc[95:64] = 32'h8000_0000 + 32'(tag);
    desc[127:96] = harq;
    desc[159:128] = 32'h9000_0000 + 32'(tag);
    address = SQ_ADDR + 32'(32 * sq_tail_model);
    for (int b = 0; b < 32; b++) mem[address+32'(b)] = desc[8*b+:8];

    code = slot_code[slot];
    info = (int'(code.cols) - int'(code.rows)) * int'(code.z);
    bad  = !code.valid || op > 8'd1;
    bad |= int'(punct) * int'(code.z) + int'(short_syms) > info || int'(short_syms) >= info;
    bad |= (op == 8'd0) && (max_iter == 0 || (combine && harq == 0));
    want.tag = tag;
    want.iterations = '0;
    want.changed = '0;
    if (bad) want.status = STATUS_BAD_CODE;
    else if (stage_error.exists(tag)) want.status = STATUS_AXI_ERR;
    else if (op == 8'd1) want.status = STATUS_OK;
    else if (retire_error.exists(tag)) want.status = STATUS_AXI_ERR;
    else begin
      want.status = decode_status(tag);
      want.iterations = decode_iterations(tag);
      want.changed = decode_changed(tag);
    end
    expected.push_back(want);
    sq_tail_model = (sq_tail_model + 1) % SQ_ENTRIES;
    if (advance) write_ok(SQ_TAIL, 32'(sq_tail_model));
  endtask

  // Load the shadow table and commit, consuming completions while busy
  task automatic load_code(
      input logic [1:0] slot, input logic [3:0] p, input logic [5:0] z, input logic [3:0] rows,
      input logic [5:0] cols, input logic [31:0] entries[$], input int unsigned want_state,
      input int unsigned want_reason = 0, input int unsigned want_index = 0, input int count = -1);
    logic [31:0] status;
    write_ok(CODE_GEOM, {2'b0, cols, 4'b0, rows, 2'b0, z, 4'b0, p});
    write_ok(CODE_ENTRIES, (count < 0) ? 32'(entries.size()) : 32'(count));
    write_ok(CODE_INDEX, 32'h0);
    foreach (entries[i]) write_ok(CODE_DATA, entries[i]);
    slot_readable[slot] = 0;
    write_ok(CODE_COMMIT, 32'(slot));
    wait_load(status);
    check(
        status[1:0] == 2'(want_state) && status[7:4] == 4'(want_reason) && status[9:8] == slot &&
              (want_reason == 0 || status[22:16] == 7'(want_index)),
        $sformatf(
        "commit into slot %0d: load status 0x%08x, expected state %0d reason %0d index %0d",
        slot,
        status,
        want_state,
        want_reason,
        want_index
        ));
    if (want_state == LOAD_OK) begin
      slot_code[slot] = '{valid: 1'b1, p: p, z: z, rows: rows, cols: cols};
      check(
          slot_geom[slot].valid && slot_geom[slot].z == z && slot_geom[slot].entries == 7'(entries.size()),
          "active slot geometry matches the load");
      slot_words[slot] = entries;
    end
    slot_readable[slot] = (slot < BUILT_SLOTS);
    if (want_state == LOAD_OK) sweep_slot(slot);
  endtask

  function automatic logic [31:0] entry(int row, int column, int exponent, int shift);
    return {5'b0, 3'(row), 3'b0, 5'(column), 8'(exponent), 2'b0, 6'(shift)};
  endfunction

  // One-layer GF(16) code: Z = 8, three information columns
  function automatic void small_code(ref logic [31:0] entries[$]);
    entries = {entry(0, 0, 3, 1), entry(0, 2, 7, 5), entry(0, 1, 0, 2), entry(0, 3, 9, 0)};
  endfunction

  // Two-layer GF(32) code: Z = 16
  function automatic void layered_code(ref logic [31:0] entries[$]);
    entries = {
      entry(0, 0, 1, 3),
      entry(0, 1, 2, 4),
      entry(0, 2, 3, 5),
      entry(0, 3, 4, 0),
      entry(1, 0, 5, 6),
      entry(1, 2, 6, 7),
      entry(1, 3, 7, 8),
      entry(1, 4, 8, 0)
    };
  endfunction

  task automatic wait_idle(input int unsigned limit = 20000);
    logic [31:0] status;
    int unsigned start = cycle;
    do begin
      read_reg(STATUS, status);
    end while (!status[0] && cycle - start < limit);
    check(status[0], "block returns to idle");
  endtask

  // Tests
  task automatic test_reset_values();
    logic [31:0] data;
    logic [ 1:0] resp;
    $display("tb_host: reset values and first access after reset");

    // Present a read in the first cycle after rst_n rises
    ar_valid <= 1'b1;
    ar_addr  <= ID;
    r_ready  <= 1'b1;
    @(posedge clk);
    check(
        !lite_rsp.aw_ready && !lite_rsp.w_ready && !lite_rsp.ar_ready && !lite_rsp.b_valid &&
              !lite_rsp.r_valid && !fetch_req_valid && !cpl_req_valid,
        "ports closed in reset");
    rst_n <= 1'b1;
    do @(posedge clk); while (!(ar_valid && lite_rsp.ar_ready));
    ar_valid <= 1'b0;
    do @(posedge clk); while (!lite_rsp.r_valid);
    check(lite_rsp.r.data == 32'h4E42_4C12 && lite_rsp.r.resp == AXI_RESP_OKAY,
          "first read after reset");
    r_ready <= 1'b0;

    expect_reg(ID, 32'h4E42_4C12);
    expect_reg(CONFIG, {8'(JOBS), 4'(BUILT_SLOTS), 4'(PMAX), 8'(NM), 8'(LANES)});
    expect_reg(SLOT_ENTRIES_REG, SLOT_ENTRIES);
    expect_reg(PIPES_REG, PIPES);
    expect_reg(BUILD, {8'b0, 4'(PIPES), 4'(PMAX), 8'(NM), 8'(LANES)});
    expect_reg(CTRL, 0);
    expect_reg(STATUS, 32'h1);
    expect_reg(INT_STATUS, 0);
    expect_reg(INT_ENABLE, 0);
    expect_reg(ERR_STATUS, 0);
    expect_reg(ERR_POSITION, 0);
    expect_reg(SQ_HEAD, 0);
    expect_reg(CQ_TAIL, 32'h0001_0000);
    expect_reg(LOAD_STATUS, 0);
    for (int s = 0; s < SLOTS; s++) expect_reg(SLOT_GEOM + 12'(4 * s), 0);
    check(!irq, "irq low after reset");

    // Read unmapped offsets
    lite_read(12'h100, data, resp);
    check(resp == AXI_RESP_SLVERR && data == 0, "unmapped read answered SLVERR with 0");
    lite_read(12'h058, data, resp);
    check(resp == AXI_RESP_SLVERR && data == 0, "read of offset 0x058 answered SLVERR with 0");
  endtask

  task automatic test_refused_writes();
    $display("tb_host: refused writes");
    write_refused(ID, 32'h1);
    write_refused(SQ_HEAD, 32'h1);
    write_refused(12'h0FC, 32'h1);
    write_refused(CTRL, 32'h1, 4'h1);
    expect_reg(CTRL, 0);
    write_refused(SQ_SIZE, 32'h1);
    write_refused(SQ_TAIL, 32'h0);
    write_refused(CODE_INDEX, SLOT_ENTRIES);
    write_refused(SLOT_ENTRIES_REG, 32'h1);
    write_refused(BUILD, 32'h1);
    write_ok(CODE_INDEX, SLOT_ENTRIES - 1);
    write_ok(CODE_DATA, entry(1, 2, 3, 4));
    expect_reg(CODE_INDEX, SLOT_ENTRIES);
    expect_reg(CODE_DATA, 0);
    write_refused(CODE_DATA, entry(1, 2, 3, 4));
    write_ok(CODE_INDEX, SLOT_ENTRIES - 1);
    expect_reg(CODE_DATA, entry(1, 2, 3, 4));

    // Keep exponent bits 15:14 at GF_PMAX 8, and store 63 for them below
    write_ok(CODE_DATA, entry(1, 2, 200, 4));
    write_ok(CODE_INDEX, SLOT_ENTRIES - 1);
    expect_reg(CODE_DATA, entry(1, 2, (PMAX == 8) ? 200 : 63, 4));
    write_ok(CTRL, 32'h1);
    write_refused(SQ_BASE, SQ_ADDR);
    write_ok(CTRL, 32'h0);
    expect_reg(SQ_BASE, 0);
  endtask

  // Hold one write channel valid alone and check that the slave waits for the other
  task automatic lone_channel(input bit address_first, input logic [31:0] value);
    bit taken_alone;
    taken_alone = 0;
    aw_addr <= INT_ENABLE;
    w_data  <= value;
    w_strb  <= 4'hF;
    if (address_first) aw_valid <= 1'b1;
    else w_valid <= 1'b1;
    repeat (6) begin
      @(posedge clk);
      if (lite_rsp.aw_ready || lite_rsp.w_ready) taken_alone = 1;
    end
    check(!taken_alone, $sformatf("%s alone is not taken", address_first ? "AW" : "W"));

    // Raise the other channel and expect both taken in one cycle, within a few cycles
    aw_valid <= 1'b1;
    w_valid  <= 1'b1;
    b_ready  <= 1'b1;
    for (int unsigned wait_cycles = 0; wait_cycles < 20; wait_cycles++) begin
      @(posedge clk);
      if (aw_valid && lite_rsp.aw_ready) aw_valid <= 1'b0;
      if (w_valid && lite_rsp.w_ready) w_valid <= 1'b0;
      if (lite_rsp.b_valid) break;
    end
    check(lite_rsp.b_valid && lite_rsp.b_resp == AXI_RESP_OKAY,
          "write after a lone channel answered OKAY");
    aw_valid <= 1'b0;
    w_valid  <= 1'b0;
    @(posedge clk);
    b_ready <= 1'b0;
    @(posedge clk);
  endtask

  task automatic test_write_channels();
    logic [31:0] data;
    bit read_taken;
    $display("tb_host: AW and W taken together");
    lone_channel(1'b1, 32'h5);
    expect_reg(INT_ENABLE, 32'h5);
    lone_channel(1'b0, 32'h2);
    expect_reg(INT_ENABLE, 32'h2);

    // Present a write and a read of one register in the same cycle
    aw_addr  <= INT_ENABLE;
    w_data   <= 32'h6;
    w_strb   <= 4'hF;
    ar_addr  <= INT_ENABLE;
    aw_valid <= 1'b1;
    w_valid  <= 1'b1;
    ar_valid <= 1'b1;
    b_ready  <= 1'b1;
    r_ready  <= 1'b1;
    read_taken = 0;
    do begin
      @(posedge clk);
      if (lite_rsp.aw_ready) begin
        aw_valid <= 1'b0;
        w_valid  <= 1'b0;
      end
      if (ar_valid && lite_rsp.ar_ready) begin
        ar_valid <= 1'b0;
        read_taken = 1;
      end
    end while (!lite_rsp.r_valid);
    data = lite_rsp.r.data;
    @(posedge clk);
    b_ready <= 1'b0;
    r_ready <= 1'b0;
    check(read_taken && data == 32'h6, $sformatf(
          "read in the cycle of a write returns the written value (0x%08x)", data));
    write_ok(INT_ENABLE, 32'h0);
    check(split_writes == 0, $sformatf("%0d writes took AW and W apart", split_writes));
  endtask

  typedef struct {
    logic [1:0]  slot;
    logic [3:0]  p;
    logic [5:0]  z;
    logic [3:0]  rows;
    logic [5:0]  cols;
    logic [31:0] entries[$];
    int unsigned state;
    int unsigned reason;
    int unsigned index;
    int          count;
  } load_case_t;

  task automatic test_code_loading();
    logic [31:0] good[$];
    logic [31:0] bad[$];
    load_case_t cases[$];
    $display("tb_host: code loading and validation");
    small_code(good);
    cases.push_back('{0, 4, 8, 1, 4, good, LOAD_OK, 0, 0, -1});

    // Refuse each envelope violation with its reason
    cases.push_back('{1, 3, 8, 1, 4, good, LOAD_BAD, 2, 0, -1});
    if (PMAX < 6) cases.push_back('{1, 6, 8, 1, 4, good, LOAD_BAD, 2, 0, -1});
    if (PMAX < 7) cases.push_back('{1, 7, 8, 1, 4, good, LOAD_BAD, 2, 0, -1});
    if (PMAX < 8) cases.push_back('{1, 8, 8, 1, 4, good, LOAD_BAD, 2, 0, -1});
    cases.push_back('{1, 9, 8, 1, 4, good, LOAD_BAD, 2, 0, -1});
    cases.push_back('{1, 15, 8, 1, 4, good, LOAD_BAD, 2, 0, -1});

    // Take GF(128) and GF(256) tables with their largest exponents into slot 0, refuse the next
    // exponent, and put the GF(16) code back
    for (int p = 7; p <= 8; p++) begin
      if (PMAX >= p) begin
        bad = good;
        bad[1] = entry(0, 2, (1 << p) - 2, 5);
        cases.push_back('{0, 4'(p), 8, 1, 4, bad, LOAD_OK, 0, 0, -1});
        bad[1] = entry(0, 2, (1 << p) - 1, 5);
        cases.push_back('{1, 4'(p), 8, 1, 4, bad, LOAD_BAD, 9, 1, -1});
      end
    end
    if (PMAX >= 7) cases.push_back('{0, 4, 8, 1, 4, good, LOAD_OK, 0, 0, -1});
    cases.push_back('{1, 4, 6'(LANES - 1), 1, 4, good, LOAD_BAD, 3, 0, -1});
    cases.push_back('{1, 4, 8, 0, 4, good, LOAD_BAD, 4, 0, -1});
    cases.push_back('{1, 4, 8, 4, 4, good, LOAD_BAD, 4, 0, -1});
    cases.push_back('{1, 4, 8, 1, 33, good, LOAD_BAD, 4, 0, -1});
    cases.push_back('{1, 4, 63, 1, 32, good, LOAD_BAD, 5, 0, -1});
    cases.push_back('{1, 4, 8, 1, 4, good, LOAD_BAD, 6, 0, 0});
    cases.push_back('{1, 4, 8, 1, 4, good, LOAD_BAD, 6, 0, SLOT_ENTRIES + 1});
    cases.push_back('{1, 5, 63, 8, 9, good, LOAD_BAD, 7, 0, -1});
    cases.push_back('{1, 5, 63, 4, 24, good, LOAD_BAD, (91 > SLOT_ENTRIES) ? 6 : 8, 0, 91});

    // Refuse five layers of Z = 63 with 96 entries, which overflow the check-state and edge RAMs
    cases.push_back('{1, 5, 63, 5, 24, good, LOAD_BAD, (96 > SLOT_ENTRIES) ? 6 : 7, 0, 96});

    // Refuse a commit into a slot that is not built
    if (BUILT_SLOTS < SLOTS)
      cases.push_back('{2'(BUILT_SLOTS), 4, 8, 1, 4, good, LOAD_BAD, 14, 0, -1});
    if (BUILT_SLOTS < SLOTS)
      cases.push_back('{2'(SLOTS - 1), 4, 8, 1, 4, good, LOAD_BAD, 14, 0, -1});
    bad = good;
    bad[2] = entry(0, 1, 0, 8);
    cases.push_back('{1, 4, 8, 1, 4, bad, LOAD_BAD, 9, 2, -1});
    bad = good;
    bad[1] = entry(0, 2, 15, 5);
    cases.push_back('{1, 4, 8, 1, 4, bad, LOAD_BAD, 9, 1, -1});

    // Refuse a row out of range with its column in range, and the reverse
    bad = good;
    bad.push_back(entry(1, 1, 2, 3));
    cases.push_back('{1, 4, 8, 1, 4, bad, LOAD_BAD, 9, 4, -1});
    bad = good;
    bad[1] = entry(0, 4, 7, 5);
    cases.push_back('{1, 4, 8, 1, 4, bad, LOAD_BAD, 9, 1, -1});

    // Refuse order, duplicate, parity and diagonal faults
    bad = {entry(1, 0, 1, 1), entry(1, 3, 1, 0), entry(1, 4, 1, 0), entry(0, 2, 1, 1)};
    cases.push_back('{1, 4, 8, 2, 5, bad, LOAD_BAD, 10, 3, -1});
    bad = good;
    bad[2] = entry(0, 0, 1, 1);
    cases.push_back('{1, 4, 8, 1, 4, bad, LOAD_BAD, 11, 2, -1});
    bad = good;
    bad[3] = entry(0, 3, 9, 3);
    cases.push_back('{1, 4, 8, 1, 4, bad, LOAD_BAD, 12, 3, -1});
    bad = {entry(0, 0, 1, 1), entry(0, 3, 1, 0), entry(0, 4, 1, 0), entry(1, 4, 1, 0)};
    cases.push_back('{1, 4, 8, 2, 5, bad, LOAD_BAD, 12, 2, -1});
    bad = {entry(0, 0, 1, 1), entry(0, 1, 1, 1), entry(0, 2, 1, 1)};
    cases.push_back('{1, 4, 8, 1, 4, bad, LOAD_BAD, 13, 0, -1});
    bad = {entry(0, 0, 1, 1), entry(0, 3, 1, 0), entry(1, 0, 1, 1), entry(1, 3, 1, 0)};
    cases.push_back('{1, 4, 8, 2, 5, bad, LOAD_BAD, 13, 1, -1});
    layered_code(good);
    cases.push_back('{1, 5, 16, 2, 5, good, LOAD_OK, 0, 0, -1});

    foreach (cases[i]) begin
      load_code(cases[i].slot, cases[i].p, cases[i].z, cases[i].rows, cases[i].cols,
                cases[i].entries, cases[i].state, cases[i].reason, cases[i].index, cases[i].count);
      if (i == 0) expect_reg(SLOT_GEOM, 32'h8401_0804);
      if (i == cases.size() - 2) expect_reg(SLOT_GEOM + 12'h4, 0);

      // Check every resolved commit raises the load interrupt
      expect_reg(INT_STATUS, 32'h4, 32'h4);
      if (i != cases.size() - 1) write_ok(INT_STATUS, 32'h4);
    end

    check(slot_geom[1].p == 3'd5 && slot_geom[1].rows == 4'd2 && slot_geom[1].cols == 6'd5,
          "slot 1 geometry after a good load");
    for (int s = BUILT_SLOTS; s < SLOTS; s++) begin
      expect_reg(SLOT_GEOM + 12'(4 * s), 0);
      check(!slot_geom[s].valid, $sformatf("slot %0d, which is not built, stays empty", s));
    end
    expect_reg(INT_STATUS, 32'h4, 32'h4);
    write_ok(INT_STATUS, 32'h4);
    expect_reg(INT_STATUS, 32'h0, 32'h4);
  endtask

  task automatic test_jobs();
    $display("tb_host: ring fetch, validation and in-order completions");
    setup_rings();
    submit(8'd0, 0, 16'h0100);
    submit(8'd1, 0, 16'h0101);
    submit(8'd0, 1, 16'h0102);
    submit(8'd0, 2, 16'h0103);
    submit(8'd2, 0, 16'h0104);
    submit(8'd0, 0, 16'h0105, 8'd0);
    drain();
    submit(8'd0, 0, 16'h0106, 8'd10, 1'b1, 32'h0);
    submit(8'd0, 0, 16'h0107, 8'd10, 1'b1, 32'hA000_0000);
    submit(8'd0, 0, 16'h0108, 8'd10, 1'b0, 32'h0, 8'd3, 16'd0);
    submit(8'd1, 0, 16'h0109, 8'd10, 1'b0, 32'h0, 8'd2, 16'd8);
    submit(8'd1, 0, 16'h010A, 8'd10, 1'b0, 32'h0, 8'd2, 16'd9);
    submit(8'd0, 0, 16'h010B, 8'd10, 1'b0, 32'h0, 8'd0, 16'd24);
    submit(8'd0, 1, 16'h010C, 8'd5, 1'b0, 32'h0, 8'd1, 16'd20);
    drain();
    for (int i = 0; i < 24; i++) begin
      submit(8'(i % 3 == 2), 2'($urandom_range(0, 1)), 16'h0200 + 16'(i));
      if (i % 5 == 4) drain();
    end
    drain();
    wait_idle();
    expect_reg(SQ_HEAD, 32'(sq_tail_model));
    expect_reg(CQ_TAIL, {15'b0, cq_phase_model, 16'(cq_head_model)});
    check(irq, "irq raised by completions");
    write_ok(INT_STATUS, 32'h1);
    @(posedge clk);
    @(posedge clk);
    check(!irq, "irq falls after the status is cleared");
  endtask

  task automatic test_job_errors();
    $display("tb_host: AXI errors of jobs");
    stage_error[16'h0300]  = 1;
    stage_error[16'h0302]  = 1;
    retire_error[16'h0304] = 1;
    submit(8'd0, 0, 16'h0300);
    submit(8'd1, 0, 16'h0301);
    submit(8'd1, 0, 16'h0302);
    submit(8'd0, 0, 16'h0303);
    submit(8'd0, 1, 16'h0304);
    submit(8'd0, 0, 16'h0305);
    drain();
    wait_idle();
  endtask

  // A p above GF_PMAX in any of the four bits of CODE_GEOM.P, and exponent bits 15:14
  task automatic test_field_bits();
    logic [31:0] entries[$];
    logic [31:0] altered[$];
    logic [31:0] geom_old;
    logic [7:0] written[$];
    geom_t port_before;
    int unsigned field_slots;
    logic [1:0] wide_slot;
    $display("tb_host: p above GF_PMAX %0d and exponent bits 15:14", PMAX);
    small_code(entries);
    wait_idle();

    // Read back all four bits of CODE_GEOM.P
    for (int p = 0; p < 16; p++) begin
      write_ok(CODE_GEOM, {2'b0, 6'd4, 4'b0, 4'd1, 2'b0, 6'd8, 4'b0, 4'(p)});
      expect_reg(CODE_GEOM, {2'b0, 6'd4, 4'b0, 4'd1, 2'b0, 6'd8, 4'b0, 4'(p)});
    end

    // Refuse every p from GF_PMAX + 1 to 15 with FIELD on a loaded and an empty slot. The table
    // is a good GF(16) code, so only the upper bits of p are wrong.
    field_slots = (BUILT_SLOTS > 2) ? 3 : BUILT_SLOTS;
    for (int p = PMAX + 1; p < 16; p++) begin
      $display("tb_host: commit of p = %0d into slots 0 to %0d", p, field_slots - 1);
      for (int unsigned s = 0; s < field_slots; s++) begin
        read_reg(SLOT_GEOM + 12'(4 * s), geom_old);
        port_before = slot_geom[s];
        load_code(2'(s), 4'(p), 8, 1, 4, entries, LOAD_BAD, 2, 0);
        expect_reg(SLOT_GEOM + 12'(4 * s), geom_old);
        check(slot_geom[s] == port_before, $sformatf(
              "slot %0d keeps its code after the commit of p = %0d", s, p));
        write_ok(INT_STATUS, 32'h4);
      end
    end

    // Jobs on the slots decode with their old codes, and one on the empty slot ends BAD_CODE
    $display("tb_host: jobs on the slots of the refused commits");
    submit(8'd0, 0, 16'h0380);
    submit(8'd0, 1, 16'h0381);
    if (field_slots > 2) submit(8'd0, 2, 16'h0382);
    drain();
    for (int unsigned s = 0; s < 2; s++) begin
      logic [15:0] tag;
      tag = 16'h0380 + 16'(s);
      check(staged_z.exists(tag) && staged_z[tag] == slot_code[s].z, $sformatf(
            "the job after the refused commits used the old code of slot %0d", s));
    end
    if (field_slots > 2)
      check(!staged_z.exists(16'h0382), "the job on the empty slot 2 moved no data");

    // Write exponents with bit 14 or 15 set and read them back
    written = '{8'h40, 8'h80, 8'hC5, 8'hFE, 8'h3E};
    foreach (written[i]) begin
      logic [7:0] held;
      held = (PMAX == 8 || written[i][7:6] == 2'b00) ? written[i] : 8'd63;
      write_ok(CODE_INDEX, 32'(i));
      write_ok(CODE_DATA, entry(0, 2, written[i], 5));
      write_ok(CODE_INDEX, 32'(i));
      $display("tb_host: exponent 0x%02x written, 0x%02x expected back", written[i], held);
      expect_reg(CODE_DATA, entry(0, 2, held, 5));
    end

    // Commit those exponents: 63 is refused with RANGE at every p below 8, GF_PMAX 8 keeps them
    if (PMAX < 8) begin
      for (int p = 4; p <= PMAX; p++) begin
        altered = entries;
        altered[1] = entry(0, 2, (p == 4) ? 8'h45 : 8'h80, 5);
        $display("tb_host: commit at p = %0d of exponent 0x%02x, stored as 63", p,
                 altered[1][15:8]);
        read_reg(SLOT_GEOM + 12'h4, geom_old);
        load_code(1, 4'(p), 8, 1, 4, altered, LOAD_BAD, 9, 1);
        expect_reg(SLOT_GEOM + 12'h4, geom_old);
        write_ok(INT_STATUS, 32'h4);
      end
    end else begin
      altered = entries;
      altered[1] = entry(0, 2, 8'h85, 5);
      $display("tb_host: commit at p = 7 of exponent 0x85, held as written");
      load_code(1, 7, 8, 1, 4, altered, LOAD_BAD, 9, 1);
      write_ok(INT_STATUS, 32'h4);
      // The last slot of a build with fewer than three slots is slot 1
      wide_slot  = (field_slots > 2) ? 2'd2 : 2'd1;
      altered[1] = entry(0, 2, 8'hC5, 5);
      $display("tb_host: commit at p = 8 of exponent 0xc5 into slot %0d", wide_slot);
      load_code(wide_slot, 8, 8, 1, 4, altered, LOAD_OK);
      write_ok(INT_STATUS, 32'h4);
      submit(8'd0, wide_slot, 16'h0383);
      drain();
      check(staged_z.exists(16'h0383) && staged_z[16'h0383] == 6'd8, $sformatf(
            "a job on slot %0d used the GF(256) code with exponent 0xc5", wide_slot));
      // Give slot 1 its layered code back for the commit rules that follow
      if (wide_slot == 2'd1) begin
        layered_code(altered);
        load_code(1, 5, 16, 2, 5, altered, LOAD_OK);
        write_ok(INT_STATUS, 32'h4);
      end
    end
    wait_idle();
  endtask

  task automatic test_commit_rules();
    logic [31:0] entries[$];
    logic [31:0] status;
    int unsigned free_slot;
    $display("tb_host: commit against queued and unfetched jobs");
    small_code(entries);

    // Jobs on slot 0 held in the table refuse a commit into slot 0
    hold_stage = 1;
    submit(8'd0, 0, 16'h0400);
    submit(8'd0, 0, 16'h0401);
    repeat (200) @(posedge clk);
    load_code(0, 4, 8, 1, 4, entries, LOAD_BAD, 1);

    // Descriptors waiting behind a full table keep the commit busy, then refuse it
    for (int i = 0; i < JOBS; i++) begin
      wait_ring_room();
      submit((i == 1) ? 8'd1 : 8'd0, 1, 16'h0402 + 16'(i));
    end
    repeat (300) @(posedge clk);
    expect_reg(STATUS, 32'(JOBS) << 8, ((32'h1 << $clog2(JOBS + 1)) - 1) << 8);
    slot_readable[1] = 0;
    write_ok(CODE_COMMIT, 32'h1);
    repeat (50) @(posedge clk);
    expect_reg(LOAD_STATUS, LOAD_BUSY, 32'h3);
    write_refused(CODE_GEOM, 32'h0);
    write_refused(CODE_COMMIT, 32'h2);
    write_refused(SQ_SIZE, 32'h8);
    hold_stage = 0;
    wait_load(status);
    check(status[1:0] == LOAD_BAD && status[7:4] == 4'd1, "commit behind unfetched jobs refused");
    slot_readable[1] = 1;
    sweep_slot(1);
    drain();
    check(staged_z[16'h0401+16'(JOBS)] == 6'd16, "late job on slot 1 used the old code");

    // A commit into a slot that no queued job uses succeeds and later jobs see it. The
    // table readers keep reading the other slots meanwhile.
    free_slot  = BUILT_SLOTS - 1;
    hold_stage = 1;
    submit(8'd0, 0, 16'h0410);
    submit(8'd0, 0, 16'h0411);
    submit(8'd0, (BUILT_SLOTS > 2) ? 2'd1 : 2'd0, 16'h0412);
    entries = {entry(0, 0, 3, 1), entry(0, 1, 0, 2), entry(0, 2, 3, 0)};
    write_ok(CODE_GEOM, {2'b0, 6'd3, 4'b0, 4'd1, 2'b0, 6'd12, 5'b0, 3'd5});
    write_ok(CODE_ENTRIES, 32'd3);
    write_ok(CODE_INDEX, 32'h0);
    foreach (entries[i]) write_ok(CODE_DATA, entries[i]);
    slot_readable[free_slot] = 0;
    write_ok(CODE_COMMIT, 32'(free_slot));
    submit(8'd0, 2'(free_slot), 16'h0413);
    hold_stage = 0;
    wait_load(status);
    check(status[1:0] == LOAD_OK, "commit into an unused slot succeeds");
    slot_code[free_slot] = '{valid: 1'b1, p: 3'd5, z: 6'd12, rows: 4'd1, cols: 6'd3};
    slot_words[free_slot] = entries;
    slot_readable[free_slot] = 1;
    sweep_slot(free_slot);

    // The job written before the commit was fetched after it and sees the new code
    expected[expected.size()-1].iterations = decode_iterations(16'h0413);
    expected[expected.size()-1].changed = decode_changed(16'h0413);
    expected[expected.size()-1].status = decode_status(16'h0413);
    drain();
    check(staged_z[16'h0413] == 6'd12, "job fetched after the commit used the new code");
    wait_idle();
  endtask

  // Commit into slot 0 while a job on slot 0 is queued, with a full table of decodes on slot 1
  // behind it, so that the job completes before the commit reaches its fetch point. A job that
  // passed validation refuses the commit with BAD_CODE, reason SLOT_IN_USE, slot 0, and one that
  // failed validation does not.
  task automatic commit_behind_completed(input logic [7:0] op, input bit in_table,
                                         input logic [15:0] tag, input logic [31:0] want_status);
    logic [31:0] entries[$];
    logic [31:0] status;
    logic [31:0] geom_before;
    geom_t port_before;
    string place;
    place = "in the ring";
    if (in_table) place = "in the table";
    entries = {entry(0, 0, 3, 1), entry(0, 1, 0, 2), entry(0, 2, 3, 0)};
    read_reg(SLOT_GEOM, geom_before);
    port_before = slot_geom[0];

    // Queue the job on slot 0, fetched into the table at once or left in the ring
    if (in_table) begin
      hold_stage = 1;
      submit(op, 0, tag);
      repeat (100) @(posedge clk);
      expect_reg(SQ_HEAD, 32'(sq_tail_model));
      write_ok(CTRL, 32'h0);
    end else begin
      write_ok(CTRL, 32'h0);
      submit(op, 0, tag);
    end

    // Queue a full table of decodes on slot 1 behind it, twelve iterations without early stop
    for (int i = 0; i < JOBS; i++)
      submit(8'd0, 1, tag + 16'(i + 1), 8'd12, 1'b0, 32'h0, 8'd0, 16'd0, 1, 1'b0);

    // Commit while fetching is off, then let fetching run to the fetch point
    write_ok(CODE_GEOM, {2'b0, 6'd3, 4'b0, 4'd1, 2'b0, 6'd12, 5'b0, 3'd5});
    write_ok(CODE_ENTRIES, 32'd3);
    write_ok(CODE_INDEX, 32'h0);
    foreach (entries[i]) write_ok(CODE_DATA, entries[i]);
    slot_readable[0] = 0;
    write_ok(CODE_COMMIT, 32'h0);
    repeat (50) @(posedge clk);
    expect_reg(LOAD_STATUS, LOAD_BUSY, 32'h3);
    hold_stage = 0;
    write_ok(CTRL, 32'h1);
    wait_load(status);
    check(status == want_status, $sformatf(
          "commit into slot 0 behind tag 0x%04x (op %0d, %s): load status 0x%08x, expected 0x%08x",
          tag,
          op,
          place,
          status,
          want_status
          ));

    // Check the slot against the outcome the rule gives
    if (want_status[1:0] == LOAD_OK) begin
      slot_code[0]  = '{valid: 1'b1, p: 4'd5, z: 6'd12, rows: 4'd1, cols: 6'd3};
      slot_words[0] = entries;
    end else begin
      expect_reg(SLOT_GEOM, geom_before);
      check(slot_geom[0] == port_before, "refused commit leaves the geometry of slot 0 as it was");
    end
    slot_readable[0] = 1;
    sweep_slot(0);
    drain();
    wait_idle();
    write_ok(INT_STATUS, 32'h4);
  endtask

  task automatic test_commit_completed_jobs();
    code_t old_code;
    logic [31:0] old_words[$];
    $display("tb_host: commit against jobs on its slot that complete before the fetch point");
    old_code  = slot_code[0];
    old_words = slot_words[0];
    check(old_code.valid && slot_code[1].valid, "slots 0 and 1 hold codes");

    // An encode that enters and leaves the table while the commit waits
    commit_behind_completed(8'd1, 0, 16'h0440, 32'h0000_0013);

    // An encode already in the table at the commit
    commit_behind_completed(8'd1, 1, 16'h0450, 32'h0000_0013);

    // A job that fails validation does not hold the slot
    commit_behind_completed(8'd2, 0, 16'h0460, 32'h0000_0002);

    // Put the earlier code of slot 0 back for the tests that follow
    load_code(0, old_code.p, old_code.z, old_code.rows, old_code.cols, old_words, LOAD_OK);
    write_ok(INT_STATUS, 32'h4);
  endtask

  task automatic test_ring_errors();
    logic [31:0] data;
    $display("tb_host: descriptor fetch and completion write errors");

    // Fetch error stops fetching at that descriptor until cleared
    fetch_error_once[SQ_ADDR+32'(32*((sq_tail_model+1)%SQ_ENTRIES))] = 1;
    write_ok(INT_STATUS, 32'h7);
    submit(8'd0, 0, 16'h0500);
    submit(8'd0, 0, 16'h0501);
    submit(8'd1, 0, 16'h0502);
    repeat (400) @(posedge clk);
    expect_reg(ERR_STATUS, 32'h1);
    expect_reg(ERR_POSITION, 32'((sq_tail_model + SQ_ENTRIES - 2) % SQ_ENTRIES), 32'hFFFF);
    expect_reg(STATUS, 32'h2, 32'h2);
    expect_reg(SQ_HEAD, 32'((sq_tail_model + SQ_ENTRIES - 2) % SQ_ENTRIES));
    expect_reg(INT_STATUS, 32'h2, 32'h2);
    check(irq, "irq raised by the fetch error");
    write_ok(ERR_STATUS, 32'h1);
    drain();

    // Completion write error rewrites the same record once cleared
    cpl_errors_pending = 1;
    submit(8'd0, 0, 16'h0510);
    submit(8'd0, 0, 16'h0511);
    repeat (600) @(posedge clk);
    expect_reg(ERR_STATUS, 32'h2);
    read_reg(ERR_POSITION, data);
    check(data[31:16] == 16'(cq_head_model), "completion error position");
    expect_reg(CQ_TAIL, 32'(cq_head_model), 32'hFFFF);
    write_ok(ERR_STATUS, 32'h2);
    drain();
    wait_idle();
    write_ok(INT_STATUS, 32'h7);
  endtask

  // Many decodes of spread lengths, so that cores finish out of job order, among failed jobs and
  // encodes, with output writes that sometimes wait long after the rows are read and with
  // completions that wait for a full ring
  task automatic test_cores();
    $display("tb_host: decodes of spread lengths on %0d core(s), finishing in any order", PIPES);
    spread_latency = 1;
    stage_error[16'h0527] = 1;
    stage_error[16'h0542] = 1;
    retire_error[16'h0533] = 1;
    retire_error[16'h0556] = 1;
    for (int i = 0; i < 72; i++) begin
      logic [7:0] op;
      logic [7:0] max_iter;
      op = (i % 11 == 5) ? 8'd1 : 8'd0;
      max_iter = (i % 13 == 9) ? 8'd0 : 8'd10;
      wait_ring_room();
      submit(op, 2'($urandom_range(0, 1)), 16'h0520 + 16'(i), max_iter);

      // Let the completion ring fill now and then before consuming it
      if (i % 16 == 15) begin
        repeat ($urandom_range(200, 600)) @(posedge clk);
        drain();
      end
    end
    drain();
    wait_idle();
    spread_latency = 0;
    $display(
        "tb_host: %0d decodes finished before an older one, %0d dispatches behind an output read, %0d beside one",
        overtakes, dispatches_behind, dispatches_beside);
    $display(
        "tb_host: %0d decodes finished while nbl_out still wrote the previous output of their core",
        finishes_behind_write);
    $display("tb_host: offer of a waiting decode checked in %0d cycles", offers_checked);
    check(offers_checked != 0, "the offer of a waiting decode was checked");
    check(dispatches_behind != 0, "a decode went to a core whose output nbl_out was reading");
    check(finishes_behind_write != 0,
          "a core finished while nbl_out still wrote the previous output of that core");
    if (PIPES > 1) begin
      check(overtakes != 0, "a core finished before a core with an older decode");
      check(dispatches_beside != 0, "a decode went to an empty core while nbl_out read the other");
    end
  endtask

  task automatic test_order_logs();
    $display("tb_host: command order");
    for (int i = 1; i < staged_tags.size(); i++)
      check(staged_tags[i] > staged_tags[i-1], $sformatf("stage order at %0d", i));
    for (int i = 1; i < executed_tags.size(); i++)
      check(executed_tags[i] > executed_tags[i-1], $sformatf("execute order at %0d", i));

    // Output follows the order in which cores finished, which is job order on one core
    for (int i = 0; i < retired_tags.size(); i++)
      check(i < finished_tags.size() && retired_tags[i] == finished_tags[i], $sformatf(
            "retire %0d in finish order", i));
    if (PIPES == 1) begin
      for (int i = 1; i < retired_tags.size(); i++)
      check(retired_tags[i] > retired_tags[i-1], $sformatf("retire order at %0d", i));
    end
    check(executed_tags.size() > 10 && retired_tags.size() > 10, "jobs went through every stage");
  endtask

  task automatic test_reset_again();
    $display("tb_host: reset after traffic, with table reads in flight");
    wait (code_issued[0].size() != 0 || enc_issued.size() != 0);
    rst_n <= 1'b0;
    for (int s = 0; s < SLOTS; s++) slot_readable[s] = 0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    repeat (3) @(posedge clk);
    expect_reg(CTRL, 0);
    expect_reg(SQ_SIZE, 0);
    expect_reg(CQ_TAIL, 32'h0001_0000);
    expect_reg(SLOT_GEOM, 0);
    check(!slot_geom[0].valid && !slot_geom[1].valid, "slots empty after reset");
    for (int s = 0; s < SLOTS; s++) begin
      slot_code[s].valid = 0;
      slot_words[s] = {};
    end
    setup_rings();
    submit(8'd0, 0, 16'h0600);
    drain();

    // Load a code again and read it back on both ports
    load_code(0, 4, 8, 1, 4,
              '{entry(0, 0, 3, 1), entry(0, 2, 7, 5), entry(0, 1, 0, 2), entry(0, 3, 9, 0)},
              LOAD_OK);
  endtask

  initial begin
    for (int s = 0; s < SLOTS; s++)
    slot_code[s] = '{valid: 1'b0, p: '0, z: '0, rows: '0, cols: '0};
    repeat (5) @(posedge clk);
    test_reset_values();
    test_refused_writes();
    test_write_channels();
    reads_on = 1;
    test_code_loading();
    test_jobs();
    test_job_errors();
    test_field_bits();
    test_commit_rules();
    test_commit_completed_jobs();
    test_ring_errors();
    test_cores();
    test_order_logs();
    test_reset_again();
    reads_on = 0;
    repeat (20) @(posedge clk);
    $display(
        "tb_host: %0d reads of %0d code ports, %0d encoder port reads, %0d on every port at once",
        code_reads, PIPES, enc_reads, paired_reads);
    check(code_reads > 1000 * PIPES && enc_reads > 1000 && paired_reads > 500,
          "every table port read, often in the same cycle");
    for (int k = 0; k < PIPES; k++)
    check(code_issued[k].size() == 0, $sformatf("every read of code port %0d answered", k));
    check(enc_issued.size() == 0, "every encoder port read answered");
    check(split_writes == 0, $sformatf("%0d writes took AW and W apart over the run", split_writes
          ));
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "tb_host: failures");
    $finish;
  end

endmodule

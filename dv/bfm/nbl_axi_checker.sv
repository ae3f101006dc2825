// AXI4 protocol checker

module nbl_axi_checker #(
    parameter type axi_req_t = nbl_pkg::axi_req_t,
    parameter type axi_rsp_t = nbl_pkg::axi_rsp_t,
    parameter int unsigned IDS = 16,
    parameter int unsigned MAX_READS = 8,
    parameter int unsigned BEAT_BYTES = 16,
    parameter int unsigned W_TIMEOUT = 50000
) (
    input logic     clk,
    input logic     rst_n,
    input axi_req_t axi_req,
    input axi_rsp_t axi_rsp
);

  localparam int unsigned BEAT_SHIFT = $clog2(BEAT_BYTES);

  typedef struct {
    int unsigned beats;
    int unsigned id;
  } write_owed_t;

  // Results for the testbench
  int unsigned errors = 0;
  string first_error = "";

  // Cover counters; the peak and the limit count the reads open between clock edges
  int unsigned reads_open_peak = 0;
  longint unsigned reads_at_limit = 0;
  longint unsigned multiple_reads_open = 0;
  longint unsigned read_bursts = 0;
  longint unsigned write_bursts = 0;
  longint unsigned early_write_beats = 0;
  longint unsigned interleaved_reads = 0;
  longint unsigned error_responses = 0;
  longint unsigned zero_strobe_beats = 0;

  // Bookkeeping
  write_owed_t aw_owed[$];
  int unsigned w_ahead[$];
  int unsigned w_count = 0;
  int unsigned read_left[IDS][$];
  int unsigned b_owed[IDS];
  int unsigned reads_open = 0;
  int unsigned w_wait = 0;
  int unsigned last_r_id = 0;
  bit r_mid_burst = 1'b0;

  // Registered views for the properties
  logic [1:0] reset_age;
  logic write_fault_q;
  logic read_fault_q;
  logic response_fault_q;
  int unsigned reads_open_q;
  int unsigned w_wait_q;

  function automatic void fail(string text);
    errors++;
    if (first_error == "") first_error = text;
    $display("[%0t] axi checker: %s", $time, text);
  endfunction

  function automatic bit idle();
    bit quiet;
    quiet = aw_owed.size() == 0 && w_ahead.size() == 0 && w_count == 0 && reads_open == 0;
    for (int unsigned id = 0; id < IDS; id++) if (b_owed[id] != 0) quiet = 1'b0;
    return quiet;
  endfunction

  function automatic string open_summary();
    int unsigned owed_b = 0;
    for (int unsigned id = 0; id < IDS; id++) owed_b += b_owed[id];
    return $sformatf(
        "%0d write bursts short of beats, %0d beats without address, %0d reads open, %0d responses owed",
        aw_owed.size(),
        w_count + w_ahead.size(),
        reads_open,
        owed_b
    );
  endfunction

  function automatic void flush();
    aw_owed.delete();
    w_ahead.delete();
    w_count = 0;
    for (int unsigned id = 0; id < IDS; id++) begin
      read_left[id].delete();
      b_owed[id] = 0;
    end
    reads_open = 0;
    w_wait = 0;
    r_mid_burst = 1'b0;
  endfunction

  // Leave reset on the second edge, as the block does
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) reset_age <= '0;
    else reset_age <= {reset_age[0], 1'b1};
  end

  // Account for bursts, beats and responses
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flush();
      write_fault_q <= 1'b0;
      read_fault_q <= 1'b0;
      response_fault_q <= 1'b0;
      reads_open_q <= 0;
      w_wait_q <= 0;
    end else begin
      bit write_fault;
      bit read_fault;
      bit response_fault;
      write_fault = 1'b0;
      read_fault = 1'b0;
      response_fault = 1'b0;

      // Record a write address
      if (axi_req.aw_valid && axi_rsp.aw_ready) begin
        write_owed_t owed;
        write_bursts++;
        owed.beats = int'(axi_req.aw.len) + 1;
        owed.id = int'(axi_req.aw.id);
        if (w_ahead.size() > 0) begin
          int unsigned sent;
          sent = w_ahead.pop_front();
          if (sent != owed.beats) begin
            fail($sformatf(
                 "write burst at %h has %0d beats ahead of its address, len says %0d",
                 axi_req.aw.addr,
                 sent,
                 owed.beats
                 ));
            write_fault = 1'b1;
          end
          b_owed[owed.id]++;
        end else begin
          aw_owed.push_back(owed);
        end
      end

      // Count a write beat against the oldest open burst
      if (axi_req.w_valid && axi_rsp.w_ready) begin
        w_count++;
        if (axi_req.w.strb == '0) zero_strobe_beats++;
        if (aw_owed.size() > 0) begin
          if (axi_req.w.last && w_count != aw_owed[0].beats) begin
            fail($sformatf("WLAST on beat %0d of a %0d-beat burst", w_count, aw_owed[0].beats));
            write_fault = 1'b1;
          end
          if (!axi_req.w.last && w_count == aw_owed[0].beats) begin
            fail($sformatf("no WLAST on beat %0d of a %0d-beat burst", w_count, aw_owed[0].beats));
            write_fault = 1'b1;
          end
          if (axi_req.w.last || w_count == aw_owed[0].beats) begin
            b_owed[aw_owed[0].id]++;
            void'(aw_owed.pop_front());
            w_count = 0;
          end
        end else begin
          early_write_beats++;
          if (axi_req.w.last) begin
            w_ahead.push_back(w_count);
            w_count = 0;
          end
        end
      end

      // Time an open write burst that gets no beats
      if ((aw_owed.size() > 0 || w_count > 0) && !(axi_req.w_valid && axi_rsp.w_ready)) w_wait++;
      else w_wait = 0;

      // Record a read address
      if (axi_req.ar_valid && axi_rsp.ar_ready) begin
        read_bursts++;
        read_left[axi_req.ar.id].push_back(int'(axi_req.ar.len) + 1);
        reads_open++;
        if (reads_open > 1) multiple_reads_open++;
      end

      // Match a read beat with its burst
      if (axi_rsp.r_valid && axi_req.r_ready) begin
        int unsigned id;
        id = int'(axi_rsp.r.id);
        if (axi_rsp.r.resp[1]) error_responses++;
        if (r_mid_burst && id != last_r_id) interleaved_reads++;
        if (read_left[id].size() == 0) begin
          fail($sformatf("read beat on ID %0d with no burst open", id));
          response_fault = 1'b1;
        end else begin
          read_left[id][0]--;
          if (axi_rsp.r.last != (read_left[id][0] == 0)) begin
            fail($sformatf(
                 "RLAST %0d with %0d beats left on ID %0d", axi_rsp.r.last, read_left[id][0], id));
            read_fault = 1'b1;
          end
          if (read_left[id][0] == 0) begin
            void'(read_left[id].pop_front());
            reads_open--;
          end
        end
        last_r_id   = id;
        r_mid_burst = !axi_rsp.r.last;
      end

      // Match a write response with a finished burst
      if (axi_rsp.b_valid && axi_req.b_ready) begin
        if (axi_rsp.b.resp[1]) error_responses++;
        if (b_owed[axi_rsp.b.id] == 0) begin
          fail($sformatf("write response on ID %0d before its burst finished", axi_rsp.b.id));
          response_fault = 1'b1;
        end else begin
          b_owed[axi_rsp.b.id]--;
        end
      end

      // Peak of the reads open after this edge, and each time they reach the limit
      if (reads_open > reads_open_peak) reads_open_peak = reads_open;
      if (reads_open == MAX_READS && reads_open_q < MAX_READS) reads_at_limit++;

      write_fault_q <= write_fault;
      read_fault_q <= read_fault;
      response_fault_q <= response_fault;
      reads_open_q <= reads_open;
      w_wait_q <= w_wait;
    end
  end

`ifndef SYNTHESIS
  // Master channels hold until taken
  ar_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    axi_req.ar_valid && !axi_rsp.ar_ready |=> axi_req.ar_valid && $stable(
      axi_req.ar
  ))
  else fail("AR dropped or changed before AR ready");

  aw_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    axi_req.aw_valid && !axi_rsp.aw_ready |=> axi_req.aw_valid && $stable(
      axi_req.aw
  ))
  else fail("AW dropped or changed before AW ready");

  w_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    axi_req.w_valid && !axi_rsp.w_ready |=> axi_req.w_valid && $stable(
      axi_req.w
  ))
  else fail("W dropped or changed before W ready");

  // Slave channels hold until taken
  r_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    axi_rsp.r_valid && !axi_req.r_ready |=> axi_rsp.r_valid && $stable(
      axi_rsp.r
  ))
  else fail("R dropped or changed before R ready");

  b_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    axi_rsp.b_valid && !axi_req.b_ready |=> axi_rsp.b_valid && $stable(
      axi_rsp.b
  ))
  else fail("B dropped or changed before B ready");

  // Full-width incrementing bursts only
  ar_form :
  assert property (@(posedge clk) disable iff (!rst_n)
    axi_req.ar_valid |-> axi_req.ar.size == 3'(BEAT_SHIFT) && axi_req.ar.burst == nbl_pkg::AXI_BURST_INCR)
  else fail($sformatf("AR size %0d burst %0d", axi_req.ar.size, axi_req.ar.burst));

  aw_form :
  assert property (@(posedge clk) disable iff (!rst_n)
    axi_req.aw_valid |-> axi_req.aw.size == 3'(BEAT_SHIFT) && axi_req.aw.burst == nbl_pkg::AXI_BURST_INCR)
  else fail($sformatf("AW size %0d burst %0d", axi_req.aw.size, axi_req.aw.burst));

  // No burst crosses a 4 KB boundary
  ar_page :
  assert property (@(posedge clk) disable iff (!rst_n)
    axi_req.ar_valid |-> 13'(axi_req.ar.addr[11:BEAT_SHIFT]) + 13'(axi_req.ar.len) < 13'(4096 / BEAT_BYTES))
  else fail($sformatf("read burst at %h len %0d crosses 4 KB", axi_req.ar.addr, axi_req.ar.len));

  aw_page :
  assert property (@(posedge clk) disable iff (!rst_n)
    axi_req.aw_valid |-> 13'(axi_req.aw.addr[11:BEAT_SHIFT]) + 13'(axi_req.aw.len) < 13'(4096 / BEAT_BYTES))
  else fail($sformatf("write burst at %h len %0d crosses 4 KB", axi_req.aw.addr, axi_req.aw.len));

  // Outstanding reads stay within the limit
  reads_limit :
  assert property (@(posedge clk) disable iff (!rst_n) reads_open_q <= MAX_READS)
  else fail($sformatf("%0d read bursts outstanding", reads_open_q));

  // Every burst gets its beats, with WLAST and RLAST in place
  write_beats :
  assert property (@(posedge clk) disable iff (!rst_n) !write_fault_q)
  else fail("write burst beat count");

  read_beats :
  assert property (@(posedge clk) disable iff (!rst_n) !read_fault_q)
  else fail("read burst beat count");

  responses_owned :
  assert property (@(posedge clk) disable iff (!rst_n) !response_fault_q)
  else fail("response without a request");

  write_progress :
  assert property (@(posedge clk) disable iff (!rst_n) w_wait_q < W_TIMEOUT)
  else fail($sformatf("open write burst without a beat for %0d cycles", w_wait_q));

  // Nothing moves while either side is in reset
  master_quiet_in_reset :
  assert property (@(posedge clk) !reset_age[1] |-> !axi_req.ar_valid && !axi_req.aw_valid && !axi_req.w_valid)
  else fail("master valid while in reset");

  slave_quiet_in_reset :
  assert property (@(posedge clk) !rst_n |-> !axi_rsp.r_valid && !axi_rsp.b_valid)
  else fail("slave valid while in reset");
`endif

endmodule

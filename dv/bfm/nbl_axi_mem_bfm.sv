// AXI4 memory model

module nbl_axi_mem_bfm #(
    parameter type axi_req_t = nbl_pkg::axi_req_t,
    parameter type axi_rsp_t = nbl_pkg::axi_rsp_t,
    parameter logic [31:0] BASE = 32'h8000_0000,
    parameter int unsigned SIZE = 32'h0100_0000,
    parameter int unsigned IDS = 16,
    parameter int unsigned BEAT_BYTES = 16
) (
    input  logic     clk,
    input  logic     rst_n,
    input  axi_req_t axi_req,
    output axi_rsp_t axi_rsp
);

  typedef struct {
    int unsigned id;
    logic [31:0] addr;
    int unsigned len;
    int unsigned beat;
    longint unsigned due;
    bit error_due;
  } read_burst_t;

  typedef struct {
    int unsigned id;
    logic [31:0] addr;
    int unsigned len;
    int unsigned beats;
    logic [1:0] resp;
    int record;
  } write_burst_t;

  typedef struct {
    logic [BEAT_BYTES*8-1:0] data;
    logic [BEAT_BYTES-1:0] strb;
    longint unsigned presented;
    longint unsigned taken;
  } write_beat_t;

  typedef struct {
    int unsigned id;
    logic [31:0] addr;
    logic [1:0] resp;
    longint unsigned due;
  } write_resp_t;

  // Knobs that the testbench sets between phases
  int unsigned ar_ready_pct = 70;
  int unsigned aw_ready_pct = 70;
  int unsigned w_ready_pct = 70;
  int unsigned r_valid_pct = 80;
  int unsigned b_valid_pct = 80;
  int unsigned read_latency_min = 2;
  int unsigned read_latency_max = 40;
  int unsigned write_latency_min = 1;
  int unsigned write_latency_max = 30;
  bit interleave = 1'b1;

  // Hold WREADY low while a planted error response is on its way and for some cycles after it is
  // taken, so that the master's write data backs up behind the error
  bit hold_w_on_error = 1'b0;
  int unsigned hold_w_cycles = 4;

  // Contents, planted errors and the transfer log, kept through reset
  nbl_bfm_pkg::nbl_host_memory store = new(BASE, SIZE);

  // Statistics
  longint unsigned cycle = 0;
  longint unsigned read_beats = 0;
  longint unsigned write_beats = 0;
  longint unsigned read_bursts = 0;
  longint unsigned write_bursts = 0;
  longint unsigned errors_sent = 0;
  longint unsigned errors_with_writes_open = 0;
  longint unsigned strobe_free_beats = 0;

  // Protocol state
  read_burst_t read_q[IDS][$];
  write_burst_t write_q[$];
  write_beat_t early_beats[$];
  write_resp_t resp_q[IDS][$];
  bit r_busy = 1'b0;
  int unsigned r_id = 0;
  bit r_locked = 1'b0;
  bit b_busy = 1'b0;
  int unsigned b_id = 0;
  bit w_presented = 1'b0;
  longint unsigned w_since = 0;
  longint unsigned hold_w_until = 0;

  // Speed settings
  function automatic void set_stalls(bit enable);
    if (enable) begin
      ar_ready_pct = 70;
      aw_ready_pct = 70;
      w_ready_pct = 70;
      r_valid_pct = 80;
      b_valid_pct = 80;
      read_latency_min = 2;
      read_latency_max = 40;
      write_latency_min = 1;
      write_latency_max = 30;
    end else begin
      ar_ready_pct = 100;
      aw_ready_pct = 100;
      w_ready_pct = 100;
      r_valid_pct = 100;
      b_valid_pct = 100;
      read_latency_min = 4;
      read_latency_max = 4;
      write_latency_min = 2;
      write_latency_max = 2;
    end
  endfunction

  function automatic int unsigned open_writes();
    int unsigned count = write_q.size() + early_beats.size();
    for (int unsigned id = 0; id < IDS; id++) count += resp_q[id].size();
    return count;
  endfunction

  function automatic int unsigned open_transfers();
    int unsigned count = write_q.size() + early_beats.size();
    for (int unsigned id = 0; id < IDS; id++) count += read_q[id].size() + resp_q[id].size();
    return count;
  endfunction

  function automatic bit chance(int unsigned pct);
    return $urandom_range(99) < pct;
  endfunction

  function automatic longint unsigned due_after(int unsigned low, int unsigned high);
    return cycle + longint'($urandom_range(high, low));
  endfunction

  function automatic logic [31:0] beat_address(logic [31:0] addr, int unsigned beat);
    return (addr & ~32'(BEAT_BYTES - 1)) + 32'(beat * BEAT_BYTES);
  endfunction

  // Store one beat of the burst at the head of the write queue
  function automatic void store_beat(write_beat_t beat);
    logic [31:0] addr;
    addr = beat_address(write_q[0].addr, write_q[0].beats);
    if (write_q[0].resp == nbl_pkg::AXI_RESP_OKAY) begin
      for (int unsigned b = 0; b < BEAT_BYTES; b++) begin
        if (beat.strb[b]) store.write_byte(addr + b, beat.data[8*b+:8]);
      end
    end
    if (beat.strb == '0) strobe_free_beats++;
    store.record_beat(write_q[0].record, addr, nbl_bfm_pkg::RECORD_BYTES'(beat.strb),
                      (nbl_bfm_pkg::RECORD_BYTES * 8)'(beat.data), beat.presented, beat.taken);
    write_q[0].beats++;
    write_beats++;
    if (write_q[0].beats == write_q[0].len + 1) begin
      write_resp_t response;
      response.id   = write_q[0].id;
      response.addr = write_q[0].addr;
      response.resp = write_q[0].resp;
      response.due  = due_after(write_latency_min, write_latency_max);
      resp_q[write_q[0].id].push_back(response);
      void'(write_q.pop_front());
    end
  endfunction

  function automatic void accept_read(nbl_pkg::axi_ax_t ar);
    read_burst_t burst;
    logic [31:0] low;
    logic [31:0] high;
    low        = beat_address(ar.addr, 0);
    high       = beat_address(ar.addr, int'(ar.len)) + BEAT_BYTES - 1;
    burst.id   = int'(ar.id);
    burst.addr = ar.addr;
    burst.len  = int'(ar.len);
    burst.beat = 0;
    burst.due  = due_after(read_latency_min, read_latency_max);
    read_q[ar.id].push_back(burst);
    read_bursts++;
    store.log_event(nbl_bfm_pkg::EVENT_AR, low, high, burst.id, nbl_pkg::AXI_RESP_OKAY);

    // Note a planted error on the way
    read_q[ar.id][$].error_due = store.covers_fault(low, high, 1'b0);
  endfunction

  function automatic void accept_write_address(nbl_pkg::axi_ax_t aw);
    write_burst_t burst;
    burst.id = int'(aw.id);
    burst.addr = aw.addr;
    burst.len = int'(aw.len);
    burst.beats = 0;
    burst.resp = store.fault_for(beat_address(aw.addr, 0),
                                 beat_address(aw.addr, burst.len) + BEAT_BYTES - 1, 1'b1);
    burst.record = store.record_burst(aw.addr, burst.len, burst.id, burst.resp);
    write_q.push_back(burst);
    write_bursts++;
    store.log_event(nbl_bfm_pkg::EVENT_AW, beat_address(aw.addr, 0), beat_address(aw.addr, burst.len
                    ) + BEAT_BYTES - 1, burst.id, burst.resp);
    while (early_beats.size() > 0 && write_q.size() > 0) store_beat(early_beats.pop_front());
  endfunction

  function automatic void accept_write_beat(nbl_pkg::axi_w_t w, longint unsigned presented);
    write_beat_t beat;
    beat.data = w.data;
    beat.strb = w.strb;
    beat.presented = presented;
    beat.taken = cycle;
    if (write_q.size() == 0) early_beats.push_back(beat);
    else store_beat(beat);
  endfunction

  // Pick the read burst that sends the next beat
  function automatic bit pick_read(output int unsigned id);
    int unsigned ready_ids[$];
    if (r_locked && !interleave) begin
      id = r_id;
      return 1'b1;
    end
    for (int unsigned i = 0; i < IDS; i++) begin
      if (read_q[i].size() > 0 && read_q[i][0].due <= cycle) ready_ids.push_back(i);
    end
    if (ready_ids.size() == 0) return 1'b0;
    id = ready_ids[$urandom_range(ready_ids.size()-1)];
    return 1'b1;
  endfunction

  function automatic bit pick_response(output int unsigned id);
    int unsigned ready_ids[$];
    for (int unsigned i = 0; i < IDS; i++) begin
      if (resp_q[i].size() > 0 && resp_q[i][0].due <= cycle) ready_ids.push_back(i);
    end
    if (ready_ids.size() == 0) return 1'b0;
    id = ready_ids[$urandom_range(ready_ids.size()-1)];
    return 1'b1;
  endfunction

  // Whether WREADY is held for an error response
  function automatic bit w_held();
    if (!hold_w_on_error) return 1'b0;
    if (cycle < hold_w_until) return 1'b1;
    foreach (read_q[id, i]) begin
      if (read_q[id][i].error_due) return 1'b1;
    end
    foreach (resp_q[id, i]) begin
      if (resp_q[id][i].resp != nbl_pkg::AXI_RESP_OKAY) return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic void flush();
    for (int unsigned id = 0; id < IDS; id++) begin
      read_q[id].delete();
      resp_q[id].delete();
    end
    write_q.delete();
    early_beats.delete();
    r_busy       = 1'b0;
    r_locked     = 1'b0;
    b_busy       = 1'b0;
    w_presented  = 1'b0;
    hold_w_until = 0;
  endfunction

  // Channel engine
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flush();
      axi_rsp <= '0;
    end else begin
      int unsigned id;
      logic [31:0] addr;
      logic [1:0] resp;
      read_burst_t burst;
      write_resp_t response;
      cycle++;
      store.cycle = cycle;

      // Take requests
      if (axi_req.ar_valid && axi_rsp.ar_ready) accept_read(axi_req.ar);
      if (axi_req.aw_valid && axi_rsp.aw_ready) accept_write_address(axi_req.aw);

      // Note the cycle in which each write beat was first presented
      if (axi_req.w_valid && !w_presented) begin
        w_presented = 1'b1;
        w_since = cycle;
      end
      if (axi_req.w_valid && axi_rsp.w_ready) begin
        accept_write_beat(axi_req.w, w_since);
        w_presented = 1'b0;
      end

      // Retire the beat and the response that were taken
      if (axi_rsp.r_valid && axi_req.r_ready) begin
        r_busy = 1'b0;
        read_beats++;
        if (axi_rsp.r.resp != nbl_pkg::AXI_RESP_OKAY) begin
          addr = beat_address(read_q[r_id][0].addr, read_q[r_id][0].beat);
          store.log_event(nbl_bfm_pkg::EVENT_R_ERROR_TAKEN, addr, addr + BEAT_BYTES - 1, r_id,
                          axi_rsp.r.resp);
          read_q[r_id][0].error_due = 1'b0;
          hold_w_until = cycle + hold_w_cycles;
        end
        read_q[r_id][0].beat++;
        r_locked = 1'b1;
        if (read_q[r_id][0].beat > read_q[r_id][0].len) begin
          burst = read_q[r_id].pop_front();
          r_locked = 1'b0;
          store.log_event(nbl_bfm_pkg::EVENT_R_LAST, beat_address(burst.addr, 0), beat_address(
                          burst.addr, burst.len) + BEAT_BYTES - 1, burst.id, axi_rsp.r.resp);
        end
      end
      if (axi_rsp.b_valid && axi_req.b_ready) begin
        b_busy   = 1'b0;
        response = resp_q[b_id].pop_front();
        store.log_event(nbl_bfm_pkg::EVENT_B, response.addr, response.addr, response.id,
                        response.resp);
        if (response.resp != nbl_pkg::AXI_RESP_OKAY) hold_w_until = cycle + hold_w_cycles;
      end

      // Drive the next read beat
      if (!r_busy && chance(r_valid_pct) && pick_read(id)) begin
        burst  = read_q[id][0];
        addr   = beat_address(burst.addr, burst.beat);
        r_busy = 1'b1;
        r_id   = id;
        axi_rsp.r.id   <= 4'(id);
        axi_rsp.r.last <= burst.beat == burst.len;
        resp = store.fault_for(addr, addr + BEAT_BYTES - 1, 1'b0);
        axi_rsp.r.resp <= resp;
        if (resp != nbl_pkg::AXI_RESP_OKAY) begin
          errors_sent++;
          if (write_q.size() > 0) errors_with_writes_open++;
          store.log_event(nbl_bfm_pkg::EVENT_R_ERROR, addr, addr + BEAT_BYTES - 1, id, resp);
        end
        for (int unsigned b = 0; b < BEAT_BYTES; b++)
        axi_rsp.r.data[8*b+:8] <= store.read_byte(addr + b);
      end
      axi_rsp.r_valid <= r_busy;

      // Drive the next write response
      if (!b_busy && chance(b_valid_pct) && pick_response(id)) begin
        b_busy = 1'b1;
        b_id   = id;
        axi_rsp.b.id   <= 4'(id);
        axi_rsp.b.resp <= resp_q[id][0].resp;
        if (resp_q[id][0].resp != nbl_pkg::AXI_RESP_OKAY) begin
          errors_sent++;
          if (write_q.size() > 0) errors_with_writes_open++;
          store.log_event(nbl_bfm_pkg::EVENT_B_ERROR, resp_q[id][0].addr, resp_q[id][0].addr, id,
                          resp_q[id][0].resp);
        end
      end
      axi_rsp.b_valid  <= b_busy;

      // Draw the ready signals
      axi_rsp.ar_ready <= chance(ar_ready_pct);
      axi_rsp.aw_ready <= chance(aw_ready_pct);
      axi_rsp.w_ready  <= chance(w_ready_pct) && !w_held();
    end
  end

endmodule

// AXI4 memory model for the DMA testbench

module tb_dma_axi_mem #(
    parameter type axi_req_t = nbl_pkg::axi_req_t,
    parameter type axi_rsp_t = nbl_pkg::axi_rsp_t,
    parameter int unsigned BEAT_BYTES = 16,
    parameter int unsigned MAX_LEN = 16,
    parameter int unsigned MAX_READS = 8,
    parameter int unsigned IDS = 16
) (
    input  logic     clk,
    input  logic     rst_n,
    input  axi_req_t axi_req,
    output axi_rsp_t axi_rsp
);

  localparam int unsigned ADDR_W = $bits(axi_req.ar.addr);
  localparam int unsigned ID_W = $bits(axi_rsp.r.id);
  localparam int unsigned LEN_W = $bits(axi_req.ar.len);
  localparam int unsigned SIZE_W = $bits(axi_req.ar.size);
  localparam int unsigned RESP_W = $bits(axi_rsp.r.resp);
  localparam int unsigned BURST_TYPE_W = $bits(axi_req.ar.burst);
  localparam int unsigned BYTE_W = 8;

  typedef struct {
    int unsigned id;
    logic [ADDR_W-1:0] addr;
    int unsigned len;
    int unsigned beat;
    longint unsigned ready_at;
  } rd_burst_t;

  typedef struct {
    int unsigned id;
    logic [ADDR_W-1:0] addr;
    int unsigned len;
    logic [RESP_W-1:0] resp;
  } wr_burst_t;

  typedef struct {
    logic [BYTE_W*BEAT_BYTES-1:0] data;
    logic [BEAT_BYTES-1:0] strb;
    logic last;
  } wr_beat_t;

  typedef struct {
    logic [RESP_W-1:0] resp;
    longint unsigned   ready_at;
  } wr_resp_t;

  // Settings that the testbench changes between phases
  int unsigned ar_ready_pct = 70;
  int unsigned aw_ready_pct = 70;
  int unsigned w_ready_pct = 70;
  int unsigned r_valid_pct = 80;
  int unsigned b_valid_pct = 80;
  int unsigned r_latency_min = 1;
  int unsigned r_latency_max = 24;
  int unsigned b_latency_min = 1;
  int unsigned b_latency_max = 16;
  bit interleave = 1'b1;

  // Contents and planted errors, kept through reset
  byte unsigned mem[logic [ADDR_W-1:0]];
  logic [RESP_W-1:0] error_beat[logic [ADDR_W-1:0]];

  // Statistics and protocol faults
  int unsigned protocol_errors = 0;
  longint unsigned cycle = 0;
  longint unsigned r_beats = 0;
  longint unsigned w_beats = 0;
  longint unsigned ar_bursts = 0;
  longint unsigned aw_bursts = 0;
  longint unsigned error_responses = 0;
  int unsigned reads_open = 0;
  int unsigned reads_open_peak = 0;

  // Protocol state
  rd_burst_t rd_queue[IDS][$];
  wr_burst_t aw_queue[$];
  wr_beat_t w_queue[$];
  wr_resp_t b_queue[IDS][$];
  int unsigned w_beat_index = 0;
  bit r_busy = 1'b0;
  int unsigned r_id = 0;
  bit b_busy = 1'b0;
  int unsigned b_id = 0;

  // Previous cycle of the master channels
  bit prev_valid_ar = 1'b0;
  bit prev_valid_aw = 1'b0;
  bit prev_valid_w = 1'b0;
  bit prev_stall_ar = 1'b0;
  bit prev_stall_aw = 1'b0;
  bit prev_stall_w = 1'b0;
  axi_req_t prev_req;

  // Initial contents: a byte pattern that differs between neighbouring bytes and pages
  function automatic byte unsigned pattern(logic [ADDR_W-1:0] addr);
    logic [ADDR_W-1:0] mixed;
    mixed = addr * 32'h9e37_79b1;
    return mixed[31:24] ^ addr[7:0];
  endfunction

  function automatic byte unsigned read_byte(logic [ADDR_W-1:0] addr);
    if (mem.exists(addr)) return mem[addr];
    return pattern(addr);
  endfunction

  function automatic logic [BYTE_W*BEAT_BYTES-1:0] read_beat(logic [ADDR_W-1:0] addr);
    logic [BYTE_W*BEAT_BYTES-1:0] beat;
    for (int unsigned b = 0; b < BEAT_BYTES; b++) beat[BYTE_W*b+:BYTE_W] = read_byte(addr + b);
    return beat;
  endfunction

  function automatic logic [RESP_W-1:0] beat_resp(logic [ADDR_W-1:0] addr);
    logic [ADDR_W-1:0] beat_addr;
    beat_addr = addr & ~ADDR_W'(BEAT_BYTES - 1);
    if (error_beat.exists(beat_addr)) return error_beat[beat_addr];
    return nbl_pkg::AXI_RESP_OKAY;
  endfunction

  function automatic bit chance(int unsigned pct);
    return ($urandom_range(99) < pct);
  endfunction

  function automatic void fault(string text);
    protocol_errors++;
    $display("tb_dma_axi_mem: cycle %0d: %s", cycle, text);
  endfunction

  // Check an address beat against the burst rules of this master
  function automatic void check_burst(string channel, int unsigned id, logic [ADDR_W-1:0] addr,
                                      int unsigned len, logic [SIZE_W-1:0] size,
                                      logic [BURST_TYPE_W-1:0] burst);
    if (burst != nbl_pkg::AXI_BURST_INCR)
      fault($sformatf("%s burst type %0d is not INCR", channel, burst));
    if ((1 << size) != BEAT_BYTES)
      fault($sformatf("%s size %0d is not a full beat", channel, size));
    if (len >= MAX_LEN) fault($sformatf("%s len %0d above %0d beats", channel, len, MAX_LEN));
    if (addr % BEAT_BYTES != 0) fault($sformatf("%s address %h not beat aligned", channel, addr));
    if ((addr % 4096) + (len + 1) * BEAT_BYTES > 4096)
      fault($sformatf("%s burst at %h len %0d crosses 4 KB", channel, addr, len));
    if (id >= IDS) fault($sformatf("%s id %0d out of range", channel, id));
  endfunction

  // Burst still open, for the end-of-test check
  function automatic int unsigned open_bursts();
    int unsigned total;
    total = aw_queue.size() + w_queue.size() + (r_busy ? 1 : 0) + (b_busy ? 1 : 0);
    for (int unsigned i = 0; i < IDS; i++) total += rd_queue[i].size() + b_queue[i].size();
    return total;
  endfunction

  // Report any burst that did not receive all of its beats
  function automatic void check_idle();
    if (aw_queue.size() != 0)
      fault($sformatf("%0d write bursts never received all data beats", aw_queue.size()));
    if (w_queue.size() != 0)
      fault($sformatf("%0d write data beats without a burst", w_queue.size()));
    for (int unsigned i = 0; i < IDS; i++) begin
      if (rd_queue[i].size() != 0)
        fault($sformatf("id %0d has %0d read bursts open", i, rd_queue[i].size()));
      if (b_queue[i].size() != 0)
        fault($sformatf("id %0d has %0d write responses open", i, b_queue[i].size()));
    end
  endfunction

  // Drop every transfer in flight, as at a reset of both sides
  function automatic void clear();
    for (int unsigned i = 0; i < IDS; i++) begin
      rd_queue[i].delete();
      b_queue[i].delete();
    end
    aw_queue.delete();
    w_queue.delete();
    w_beat_index = 0;
    r_busy = 1'b0;
    b_busy = 1'b0;
    reads_open = 0;
    prev_valid_ar = 1'b0;
    prev_valid_aw = 1'b0;
    prev_valid_w = 1'b0;
    prev_stall_ar = 1'b0;
    prev_stall_aw = 1'b0;
    prev_stall_w = 1'b0;
  endfunction

  // Apply write beats to their bursts in order
  function automatic void drain_writes();
    while (aw_queue.size() != 0 && w_queue.size() != 0) begin
      wr_burst_t burst;
      wr_beat_t beat;
      logic [ADDR_W-1:0] beat_addr;
      burst = aw_queue[0];
      beat = w_queue.pop_front();
      beat_addr = burst.addr + w_beat_index * BEAT_BYTES;
      for (int unsigned b = 0; b < BEAT_BYTES; b++) begin
        if (beat.strb[b]) mem[beat_addr+b] = beat.data[BYTE_W*b+:BYTE_W];
      end
      if (beat.last != (w_beat_index == burst.len)) begin
        fault($sformatf(
              "WLAST %0d on beat %0d of a burst of len %0d at %h",
              beat.last,
              w_beat_index,
              burst.len,
              burst.addr
              ));
      end
      if (beat.last || w_beat_index == burst.len) begin
        wr_resp_t response;
        response.resp = burst.resp;
        response.ready_at = cycle + longint'($urandom_range(b_latency_max, b_latency_min));
        b_queue[burst.id].push_back(response);
        void'(aw_queue.pop_front());
        w_beat_index = 0;
      end else begin
        w_beat_index++;
      end
    end
  endfunction

  // Pick the ID whose response goes next
  function automatic int pick(bit read);
    int candidates[$];
    for (int unsigned i = 0; i < IDS; i++) begin
      if (read && rd_queue[i].size() != 0 && rd_queue[i][0].ready_at <= cycle)
        candidates.push_back(i);
      if (!read && b_queue[i].size() != 0 && b_queue[i][0].ready_at <= cycle)
        candidates.push_back(i);
    end
    if (candidates.size() == 0) return -1;
    if (!interleave) return candidates[0];
    return candidates[$urandom_range(candidates.size()-1)];
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      clear();
      axi_rsp <= '0;
    end else begin
      axi_rsp_t next;
      next = axi_rsp;
      cycle++;

      // Check that stalled master channels hold still
      if (prev_stall_ar && (!axi_req.ar_valid || axi_req.ar != prev_req.ar))
        fault("AR changed while stalled");
      if (prev_stall_aw && (!axi_req.aw_valid || axi_req.aw != prev_req.aw))
        fault("AW changed while stalled");
      if (prev_stall_w && (!axi_req.w_valid || axi_req.w != prev_req.w))
        fault("W changed while stalled");
      prev_stall_ar = axi_req.ar_valid && !axi_rsp.ar_ready;
      prev_stall_aw = axi_req.aw_valid && !axi_rsp.aw_ready;
      prev_stall_w = axi_req.w_valid && !axi_rsp.w_ready;
      prev_req = axi_req;

      // Accept read bursts
      if (axi_req.ar_valid && axi_rsp.ar_ready) begin
        rd_burst_t burst;
        check_burst("AR", int'(axi_req.ar.id), axi_req.ar.addr, int'(axi_req.ar.len),
                    axi_req.ar.size, axi_req.ar.burst);
        burst.id = int'(axi_req.ar.id);
        burst.addr = axi_req.ar.addr;
        burst.len = int'(axi_req.ar.len);
        burst.beat = 0;
        burst.ready_at = cycle + longint'($urandom_range(r_latency_max, r_latency_min));
        if (burst.id < IDS) rd_queue[burst.id].push_back(burst);
        ar_bursts++;
        reads_open++;
        if (reads_open > reads_open_peak) reads_open_peak = reads_open;
        if (reads_open > MAX_READS)
          fault($sformatf("%0d reads outstanding, limit %0d", reads_open, MAX_READS));
      end

      // Accept write bursts and data
      if (axi_req.aw_valid && axi_rsp.aw_ready) begin
        wr_burst_t burst;
        check_burst("AW", int'(axi_req.aw.id), axi_req.aw.addr, int'(axi_req.aw.len),
                    axi_req.aw.size, axi_req.aw.burst);
        burst.id   = int'(axi_req.aw.id);
        burst.addr = axi_req.aw.addr;
        burst.len  = int'(axi_req.aw.len);
        burst.resp = nbl_pkg::AXI_RESP_OKAY;
        for (int unsigned i = 0; i <= burst.len; i++) begin
          logic [RESP_W-1:0] resp;
          resp = beat_resp(burst.addr + i * BEAT_BYTES);
          if (resp != nbl_pkg::AXI_RESP_OKAY) burst.resp = resp;
        end
        if (burst.id < IDS) aw_queue.push_back(burst);
        aw_bursts++;
      end
      if (axi_req.w_valid && axi_rsp.w_ready) begin
        wr_beat_t beat;
        beat.data = axi_req.w.data;
        beat.strb = axi_req.w.strb;
        beat.last = axi_req.w.last;
        w_queue.push_back(beat);
        w_beats++;
        if (w_queue.size() > 4 * MAX_LEN) fault("write data runs far ahead of its bursts");
      end
      drain_writes();

      // Finish the read beat taken this cycle
      if (axi_rsp.r_valid && axi_req.r_ready) begin
        r_beats++;
        if (axi_rsp.r.last) begin
          void'(rd_queue[r_id].pop_front());
          reads_open--;
        end else begin
          rd_queue[r_id][0].beat++;
        end
        r_busy = 1'b0;
        next.r_valid = 1'b0;
      end

      // Offer the next read beat
      if (!r_busy && chance(r_valid_pct)) begin
        int chosen;
        chosen = pick(1'b1);
        if (chosen >= 0) begin
          rd_burst_t burst;
          logic [ADDR_W-1:0] beat_addr;
          burst = rd_queue[chosen][0];
          beat_addr = burst.addr + burst.beat * BEAT_BYTES;
          r_busy = 1'b1;
          r_id = chosen;
          next.r_valid = 1'b1;
          next.r.id = ID_W'(chosen);
          next.r.resp = beat_resp(beat_addr);
          next.r.data = (next.r.resp == nbl_pkg::AXI_RESP_OKAY) ?
              read_beat(beat_addr) : {$urandom, $urandom, $urandom, $urandom};
          next.r.last = (burst.beat == burst.len);
          if (next.r.resp != nbl_pkg::AXI_RESP_OKAY) error_responses++;
        end
      end

      // Finish the write response taken this cycle
      if (axi_rsp.b_valid && axi_req.b_ready) begin
        void'(b_queue[b_id].pop_front());
        b_busy = 1'b0;
        next.b_valid = 1'b0;
      end

      // Offer the next write response
      if (!b_busy && chance(b_valid_pct)) begin
        int chosen;
        chosen = pick(1'b0);
        if (chosen >= 0) begin
          b_busy = 1'b1;
          b_id = chosen;
          next.b_valid = 1'b1;
          next.b.id = ID_W'(chosen);
          next.b.resp = b_queue[chosen][0].resp;
          if (next.b.resp != nbl_pkg::AXI_RESP_OKAY) error_responses++;
        end
      end

      // Randomize the ready signals
      next.ar_ready = chance(ar_ready_pct);
      next.aw_ready = chance(aw_ready_pct);
      next.w_ready  = chance(w_ready_pct);
      axi_rsp <= next;
    end
  end

  // Check that the master stays silent in reset
  always @(posedge clk) begin
    if (!rst_n && (axi_req.ar_valid || axi_req.aw_valid || axi_req.w_valid)) begin
      fault("master drives a valid while in reset");
    end
  end

endmodule

// DMA beat accounting harness

module nbl_dma_fv #(
    parameter int unsigned N_RD = 2,
    parameter int unsigned N_WR = 2,
    parameter int unsigned MAX_BURST = 2,
    parameter int unsigned MAX_RD_OUT = 3,
    parameter int unsigned MAX_WR_OUT = 2,
    parameter int unsigned BUF_BEATS = 2,
    parameter int unsigned REQ_BYTES_W = 5,
    parameter int unsigned ADDR_BITS = 13,
    parameter bit READS = 1'b1,
    parameter bit WRITES = 1'b1,
    localparam int unsigned ADDR_IN_W = 32,
    localparam int unsigned RESP_W = $bits(nbl_pkg::AXI_RESP_OKAY)
) (
    input logic                               clk,
    input logic                               rst_n,
    input logic [  N_RD-1:0]                  rd_start,
    input logic [  N_RD-1:0][  ADDR_IN_W-1:0] rd_addr_in,
    input logic [  N_RD-1:0][REQ_BYTES_W-1:0] rd_bytes_in,
    input logic [  N_RD-1:0]                  rd_data_ready,
    input logic [  N_RD-1:0]                  rd_cancel,
    input logic [  N_WR-1:0]                  wr_start,
    input logic [  N_WR-1:0][  ADDR_IN_W-1:0] wr_addr_in,
    input logic [  N_WR-1:0][REQ_BYTES_W-1:0] wr_bytes_in,
    input logic [  N_WR-1:0]                  wr_data_valid,
    input logic [  N_WR-1:0]                  wr_cancel,
    input logic                               ar_ready,
    input logic                               aw_ready,
    input logic                               w_ready_in,
    input logic                               r_offer,
    input logic [RESP_W-1:0]                  r_resp_in,
    input logic                               b_offer,
    input logic [RESP_W-1:0]                  b_resp_in
);

  localparam nbl_pkg::cfg_t CFG = '{
      LANES: nbl_pkg::CFG_DEFAULT.LANES,
      NM: nbl_pkg::CFG_DEFAULT.NM,
      GF_PMAX: nbl_pkg::CFG_DEFAULT.GF_PMAX,
      AXI_ADDR_W: ADDR_BITS,
      AXI_DATA_W: nbl_pkg::CFG_DEFAULT.AXI_DATA_W,
      AXI_ID_W: nbl_pkg::CFG_DEFAULT.AXI_ID_W,
      LITE_ADDR_W: nbl_pkg::CFG_DEFAULT.LITE_ADDR_W,
      LITE_DATA_W: nbl_pkg::CFG_DEFAULT.LITE_DATA_W,
      SLOTS: nbl_pkg::CFG_DEFAULT.SLOTS,
      SLOT_ENTRIES: nbl_pkg::CFG_DEFAULT.SLOT_ENTRIES,
      PIPES: nbl_pkg::CFG_DEFAULT.PIPES
  };
  localparam int unsigned DATA_W = CFG.AXI_DATA_W;
  localparam int unsigned ADDR_W = CFG.AXI_ADDR_W;
  localparam int unsigned BYTE_W = 8;
  localparam int unsigned BEAT_BYTES = DATA_W / BYTE_W;
  localparam int unsigned BYTES_W = REQ_BYTES_W + 1;
  localparam int unsigned BEATS_W = BYTES_W - $clog2(BEAT_BYTES) + 1;
  localparam int unsigned RD_DEPTH = MAX_RD_OUT + 1;
  localparam int unsigned WR_DEPTH = MAX_WR_OUT + 1;
  localparam int unsigned RD_PTR_W = $clog2(RD_DEPTH);
  localparam int unsigned WR_PTR_W = $clog2(WR_DEPTH);
  localparam int unsigned RD_COUNT_W = $clog2(RD_DEPTH + 1);
  localparam int unsigned WR_COUNT_W = $clog2(WR_DEPTH + 1);
  localparam int unsigned CLIENT_W = 2;
  localparam int unsigned LEN_W = 8;
  localparam int unsigned WAIT_W = 2;
  localparam int unsigned WAIT_LIMIT = 2;
  localparam int unsigned PAGE_BYTES = 4096;
  localparam int unsigned PAGE_W = $clog2(PAGE_BYTES);
  localparam int unsigned END_W = PAGE_W + 1;

  nbl_pkg::axi_req_t axi_req;
  nbl_pkg::axi_rsp_t axi_rsp;
  localparam int unsigned ID_W = $bits(axi_rsp.r.id);

  // Client ports, data and error flags unused by the properties
  logic [N_RD-1:0] rd_req_valid;
  logic [N_RD-1:0] rd_req_ready;
  logic [N_RD-1:0][ADDR_W-1:0] rd_req_addr;
  logic [N_RD-1:0][BYTES_W-1:0] rd_req_bytes;
  logic [N_RD-1:0] rd_data_valid;
  /* verilator lint_off UNUSEDSIGNAL */
  logic [N_RD-1:0][DATA_W-1:0] rd_data;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [N_RD-1:0] rd_data_last;
  logic [N_RD-1:0] rd_done_valid;
  /* verilator lint_off UNUSEDSIGNAL */
  logic [N_RD-1:0] rd_done_err;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [N_WR-1:0] wr_req_valid;
  logic [N_WR-1:0] wr_req_ready;
  logic [N_WR-1:0][ADDR_W-1:0] wr_req_addr;
  logic [N_WR-1:0][BYTES_W-1:0] wr_req_bytes;
  /* verilator lint_off UNUSEDSIGNAL */
  logic [N_WR-1:0] wr_data_ready;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [N_WR-1:0] wr_done_valid;
  /* verilator lint_off UNUSEDSIGNAL */
  logic [N_WR-1:0] wr_done_err;
  /* verilator lint_on UNUSEDSIGNAL */

  nbl_dma #(
      .CFG(CFG),
      .axi_req_t(nbl_pkg::axi_req_t),
      .axi_rsp_t(nbl_pkg::axi_rsp_t),
      .N_RD(N_RD),
      .N_WR(N_WR),
      .MAX_BURST(MAX_BURST),
      .MAX_RD_OUT(MAX_RD_OUT),
      .MAX_WR_OUT(MAX_WR_OUT),
      .RD_CLIENT_BEATS('{default: BUF_BEATS}),
      .WR_CLIENT_BEATS('{default: BUF_BEATS}),
      .BYTES_W(BYTES_W)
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
      .wr_data('0),
      .wr_done_valid(wr_done_valid),
      .wr_done_err(wr_done_err),
      .wr_cancel(wr_cancel)
  );

  // Hold each client request until it is taken
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_req_valid <= '0;
      rd_req_addr  <= '0;
      rd_req_bytes <= '0;
      wr_req_valid <= '0;
      wr_req_addr  <= '0;
      wr_req_bytes <= '0;
    end else begin
      for (int unsigned c = 0; c < N_RD; c++) begin
        if (rd_req_valid[c] && rd_req_ready[c]) begin
          rd_req_valid[c] <= 1'b0;
        end else if (!rd_req_valid[c] && rd_start[c] && READS) begin
          rd_req_valid[c] <= 1'b1;
          rd_req_addr[c]  <= rd_addr_in[c][ADDR_W-1:0];
          rd_req_bytes[c] <= BYTES_W'(rd_bytes_in[c]) + 1'b1;
        end
      end
      for (int unsigned c = 0; c < N_WR; c++) begin
        if (wr_req_valid[c] && wr_req_ready[c]) begin
          wr_req_valid[c] <= 1'b0;
        end else if (!wr_req_valid[c] && wr_start[c] && WRITES) begin
          wr_req_valid[c] <= 1'b1;
          wr_req_addr[c]  <= wr_addr_in[c][ADDR_W-1:0];
          wr_req_bytes[c] <= BYTES_W'(wr_bytes_in[c]) + 1'b1;
        end
      end
    end
  end

  // Read side of the memory: bursts answered in order
  logic [RD_DEPTH-1:0][CLIENT_W-1:0] ar_id_q;
  logic [RD_DEPTH-1:0][LEN_W-1:0] ar_len_q;
  logic [RD_PTR_W-1:0] ar_head;
  logic [RD_PTR_W-1:0] ar_tail;
  logic [RD_COUNT_W-1:0] ar_count;
  logic [LEN_W-1:0] r_beat;
  logic r_hold;
  logic [RESP_W-1:0] r_resp_held;
  logic ar_fire;
  logic r_fire;
  logic r_done;

  assign ar_fire = axi_req.ar_valid && axi_rsp.ar_ready;
  assign r_fire  = axi_rsp.r_valid && axi_req.r_ready;
  assign r_done  = r_fire && (r_beat == ar_len_q[ar_head]);

  // Write side of the memory: data after its address, then a response
  logic [WR_DEPTH-1:0][CLIENT_W-1:0] aw_id_q;
  logic [WR_DEPTH-1:0][LEN_W-1:0] aw_len_q;
  logic [WR_PTR_W-1:0] aw_head;
  logic [WR_PTR_W-1:0] aw_tail;
  logic [WR_COUNT_W-1:0] aw_count;
  logic [LEN_W-1:0] w_beat;
  logic [WR_DEPTH-1:0][CLIENT_W-1:0] b_id_q;
  logic [WR_PTR_W-1:0] b_head;
  logic [WR_PTR_W-1:0] b_tail;
  logic [WR_COUNT_W-1:0] b_count;
  logic b_hold;
  logic [RESP_W-1:0] b_resp_held;
  logic aw_fire;
  logic w_fire;
  logic w_done;
  logic b_fire;

  assign aw_fire = axi_req.aw_valid && axi_rsp.aw_ready;
  assign w_fire  = axi_req.w_valid && axi_rsp.w_ready;
  assign w_done  = w_fire && (w_beat == aw_len_q[aw_head]);
  assign b_fire  = axi_rsp.b_valid && axi_req.b_ready;

  always_comb begin
    axi_rsp = '0;
    axi_rsp.ar_ready = ar_ready;
    axi_rsp.r_valid = (ar_count != '0) && (r_offer || r_hold);
    axi_rsp.r.id = ID_W'(ar_id_q[ar_head]);
    axi_rsp.r.resp = r_hold ? r_resp_held : r_resp_in;
    axi_rsp.r.last = (r_beat == ar_len_q[ar_head]);
    axi_rsp.aw_ready = aw_ready;
    axi_rsp.w_ready = (aw_count != '0) && w_ready_in;
    axi_rsp.b_valid = (b_count != '0) && (b_offer || b_hold);
    axi_rsp.b.id = ID_W'(b_id_q[b_head]);
    axi_rsp.b.resp = b_hold ? b_resp_held : b_resp_in;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ar_id_q <= '0;
      ar_len_q <= '0;
      ar_head <= '0;
      ar_tail <= '0;
      ar_count <= '0;
      r_beat <= '0;
      r_hold <= 1'b0;
      r_resp_held <= '0;
      aw_id_q <= '0;
      aw_len_q <= '0;
      aw_head <= '0;
      aw_tail <= '0;
      aw_count <= '0;
      w_beat <= '0;
      b_id_q <= '0;
      b_head <= '0;
      b_tail <= '0;
      b_count <= '0;
      b_hold <= 1'b0;
      b_resp_held <= '0;
    end else begin
      if (ar_fire && ar_count != RD_COUNT_W'(RD_DEPTH)) begin
        ar_id_q[ar_tail] <= CLIENT_W'(axi_req.ar.id);
        ar_len_q[ar_tail] <= axi_req.ar.len;
        ar_tail <= (int'(ar_tail) == RD_DEPTH - 1) ? '0 : ar_tail + 1'b1;
      end
      if (r_done) ar_head <= (int'(ar_head) == RD_DEPTH - 1) ? '0 : ar_head + 1'b1;
      ar_count <= ar_count + RD_COUNT_W'(ar_fire && ar_count != RD_COUNT_W'(RD_DEPTH)) - RD_COUNT_W'(r_done);
      if (r_done) r_beat <= '0;
      else if (r_fire) r_beat <= r_beat + 1'b1;
      r_hold <= axi_rsp.r_valid && !axi_req.r_ready;
      r_resp_held <= axi_rsp.r.resp;

      if (aw_fire && aw_count != WR_COUNT_W'(WR_DEPTH)) begin
        aw_id_q[aw_tail] <= CLIENT_W'(axi_req.aw.id);
        aw_len_q[aw_tail] <= axi_req.aw.len;
        aw_tail <= (int'(aw_tail) == WR_DEPTH - 1) ? '0 : aw_tail + 1'b1;
      end
      if (w_done) aw_head <= (int'(aw_head) == WR_DEPTH - 1) ? '0 : aw_head + 1'b1;
      aw_count <= aw_count + WR_COUNT_W'(aw_fire && aw_count != WR_COUNT_W'(WR_DEPTH)) - WR_COUNT_W'(w_done);
      if (w_done) w_beat <= '0;
      else if (w_fire) w_beat <= w_beat + 1'b1;

      if (w_done && b_count != WR_COUNT_W'(WR_DEPTH)) begin
        b_id_q[b_tail] <= aw_id_q[aw_head];
        b_tail <= (int'(b_tail) == WR_DEPTH - 1) ? '0 : b_tail + 1'b1;
      end
      if (b_fire) b_head <= (int'(b_head) == WR_DEPTH - 1) ? '0 : b_head + 1'b1;
      b_count <= b_count + WR_COUNT_W'(w_done && b_count != WR_COUNT_W'(WR_DEPTH)) - WR_COUNT_W'(b_fire);
      b_hold <= axi_rsp.b_valid && !axi_req.b_ready;
      b_resp_held <= axi_rsp.b.resp;
    end
  end

  // Client bookkeeping: beats owed, beats taken and bursts open
  logic [N_RD-1:0] rd_active;
  logic [N_RD-1:0][BEATS_W-1:0] rd_expect;
  logic [N_RD-1:0][BEATS_W-1:0] rd_taken;
  logic [N_RD-1:0][RD_COUNT_W-1:0] rd_open;
  logic [N_WR-1:0][WR_COUNT_W-1:0] wr_open;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_active <= '0;
      rd_expect <= '0;
      rd_taken  <= '0;
      rd_open   <= '0;
      wr_open   <= '0;
    end else begin
      for (int unsigned c = 0; c < N_RD; c++) begin
        if (rd_req_valid[c] && rd_req_ready[c]) begin
          rd_active[c] <= 1'b1;
          rd_expect[c] <= BEATS_W'((int'(rd_req_bytes[c]) + BEAT_BYTES - 1) >> $clog2(BEAT_BYTES));
          rd_taken[c]  <= '0;
        end else begin
          if (rd_done_valid[c]) rd_active[c] <= 1'b0;
          if (rd_data_valid[c] && rd_data_ready[c]) rd_taken[c] <= rd_taken[c] + 1'b1;
        end
        rd_open[c] <= rd_open[c] + RD_COUNT_W'(ar_fire && int'(axi_req.ar.id) == c) -
            RD_COUNT_W'(r_fire && axi_rsp.r.last && int'(axi_rsp.r.id) == c);
      end
      for (int unsigned c = 0; c < N_WR; c++) begin
        wr_open[c] <= wr_open[c] + WR_COUNT_W'(aw_fire && int'(axi_req.aw.id) == c) -
            WR_COUNT_W'(b_fire && int'(axi_rsp.b.id) == c);
      end
    end
  end

  // Cycles in which an accepted write burst waits for its data
  logic [WAIT_W-1:0] w_wait;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) w_wait <= '0;
    else if (aw_count == '0 || axi_req.w_valid) w_wait <= '0;
    else if (w_wait != '1) w_wait <= w_wait + 1'b1;
  end

  // Previous cycle of the master channels
  logic ar_stall;
  logic aw_stall;
  logic w_stall;
  nbl_pkg::axi_ax_t ar_prev;
  nbl_pkg::axi_ax_t aw_prev;
  logic [BEAT_BYTES:0] w_prev;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ar_stall <= 1'b0;
      aw_stall <= 1'b0;
      w_stall  <= 1'b0;
      ar_prev  <= '0;
      aw_prev  <= '0;
      w_prev   <= '0;
    end else begin
      ar_stall <= axi_req.ar_valid && !axi_rsp.ar_ready;
      aw_stall <= axi_req.aw_valid && !axi_rsp.aw_ready;
      w_stall  <= axi_req.w_valid && !axi_rsp.w_ready;
      ar_prev  <= axi_req.ar;
      aw_prev  <= axi_req.aw;
      w_prev   <= {axi_req.w.strb, axi_req.w.last};
    end
  end

`ifdef FORMAL
  // Start in reset
  logic initial_cycle = 1'b1;
  always_ff @(posedge clk) initial_cycle <= 1'b0;
  always_comb if (initial_cycle) assume (!rst_n);
`endif

  // Write beats: exactly len + 1 per accepted burst, WLAST on the last
  assert property (@(posedge clk) disable iff (!rst_n) !w_fire || (axi_req.w.last == (w_beat == aw_len_q[aw_head])));
  assert property (@(posedge clk) disable iff (!rst_n) aw_count <= WR_COUNT_W'(MAX_WR_OUT));
  assert property (@(posedge clk) disable iff (!rst_n) w_wait < WAIT_W'(WAIT_LIMIT));

  // Read beats: the byte count rounded up to beats, last flag on the last, done after it
  for (genvar c = 0; c < N_RD; c++) begin : g_read
    assert property (@(posedge clk) disable iff (!rst_n) !(rd_data_valid[c] && rd_data_ready[c]) || (rd_active[c] &&
        rd_taken[c] < rd_expect[c] && rd_data_last[c] == (rd_taken[c] == rd_expect[c] - 1'b1)));
    assert property (@(posedge clk) disable iff (!rst_n) !rd_done_valid[c] || (rd_active[c] && rd_taken[c] == rd_expect[c] &&
        rd_open[c] == '0));
    assert property (@(posedge clk) disable iff (!rst_n) rd_active[c] || !rd_data_valid[c]);
  end

  // Write done only after every response of the client
  for (genvar c = 0; c < N_WR; c++) begin : g_write
    assert property (@(posedge clk) disable iff (!rst_n) !wr_done_valid[c] || wr_open[c] == '0);
  end

  // Reads outstanding never exceed the limit
  assert property (@(posedge clk) disable iff (!rst_n) ar_count <= RD_COUNT_W'(MAX_RD_OUT));

  // Burst shape
  assert property (@(posedge clk) disable iff (!rst_n) !axi_req.ar_valid || (int'(axi_req.ar.len) < MAX_BURST &&
      END_W'(axi_req.ar.addr[PAGE_W-1:0]) + (END_W'(axi_req.ar.len) << $clog2(
      BEAT_BYTES
  )) < END_W'(PAGE_BYTES)));
  assert property (@(posedge clk) disable iff (!rst_n) !axi_req.aw_valid || (int'(axi_req.aw.len) < MAX_BURST &&
      END_W'(axi_req.aw.addr[PAGE_W-1:0]) + (END_W'(axi_req.aw.len) << $clog2(
      BEAT_BYTES
  )) < END_W'(PAGE_BYTES)));

  // Valid and payload held until ready
  assert property (@(posedge clk) disable iff (!rst_n) !ar_stall || (axi_req.ar_valid && axi_req.ar == ar_prev));
  assert property (@(posedge clk) disable iff (!rst_n) !aw_stall || (axi_req.aw_valid && axi_req.aw == aw_prev));
  assert property (@(posedge clk) disable iff (!rst_n) !w_stall || (axi_req.w_valid && {axi_req.w.strb, axi_req.w.last} ==
      w_prev));

  // Silent in reset
  assert property (@(posedge clk) rst_n || !(axi_req.ar_valid || axi_req.aw_valid || axi_req.w_valid));

  // Reachability of the limits, counted in simulation
`ifdef FORMAL
  cover property (@(posedge clk) disable iff (!rst_n) ar_count == RD_COUNT_W'(MAX_RD_OUT));
  cover property (@(posedge clk) disable iff (!rst_n) w_fire && axi_req.w.last && aw_len_q[aw_head] != '0);
`else
  int unsigned harness_reads_at_limit_hits = 0;
  harness_reads_at_limit :
  cover property (@(posedge clk) disable iff (!rst_n) ar_count == RD_COUNT_W'(MAX_RD_OUT))
    harness_reads_at_limit_hits++;

  int unsigned harness_write_burst_end_hits = 0;
  harness_write_burst_end :
  cover property (@(posedge clk) disable iff (!rst_n) w_fire && axi_req.w.last && aw_len_q[aw_head] != '0)
    harness_write_burst_end_hits++;
`endif

endmodule

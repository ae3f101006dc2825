// DMA write engine

module nbl_dma_wr #(
    parameter nbl_pkg::cfg_t CFG = nbl_pkg::CFG_DEFAULT,
    parameter type axi_req_t = nbl_pkg::axi_req_t,
    parameter type axi_rsp_t = nbl_pkg::axi_rsp_t,
    parameter int unsigned N_WR = nbl_pkg::DMA_WR_CLIENTS,
    parameter int unsigned MAX_BURST = nbl_pkg::DMA_BURST_BEATS,
    parameter int unsigned MAX_OUT = 8,
    parameter int unsigned CLIENT_BEATS[N_WR] = nbl_pkg::DMA_WR_BEATS,
    parameter int unsigned BYTES_W = 16,
    localparam int unsigned DATA_W = CFG.AXI_DATA_W,
    localparam int unsigned ADDR_W = CFG.AXI_ADDR_W
) (
    input  logic                             clk,
    input  logic                             rst_n,
    output axi_req_t                         axi_req,
    // Read only this engine's channels of the response
    /* verilator lint_off UNUSEDSIGNAL */
    input  axi_rsp_t                         axi_rsp,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic     [N_WR-1:0]              wr_req_valid,
    output logic     [N_WR-1:0]              wr_req_ready,
    input  logic     [N_WR-1:0][ ADDR_W-1:0] wr_req_addr,
    input  logic     [N_WR-1:0][BYTES_W-1:0] wr_req_bytes,
    input  logic     [N_WR-1:0]              wr_data_valid,
    output logic     [N_WR-1:0]              wr_data_ready,
    input  logic     [N_WR-1:0][ DATA_W-1:0] wr_data,
    output logic     [N_WR-1:0]              wr_done_valid,
    output logic     [N_WR-1:0]              wr_done_err,
    input  logic     [N_WR-1:0]              wr_cancel
);

  localparam int unsigned BYTE_W = 8;
  localparam int unsigned BEAT_BYTES = DATA_W / BYTE_W;
  localparam int unsigned BURST_W = $clog2(MAX_BURST + 1);
  localparam int unsigned CLIENT_W = (N_WR > 1) ? $clog2(N_WR) : 1;
  localparam int unsigned OUT_W = $clog2(MAX_OUT + 1);
  localparam int unsigned SEQ_W = CLIENT_W + BURST_W;
  localparam int unsigned ID_W = $bits(axi_rsp.b.id);
  localparam int unsigned RESP_ERROR = 1;
  localparam int unsigned SEQ_COUNT_W = $clog2(MAX_OUT + 1);
  localparam int unsigned W_DEPTH = 2;
  localparam int unsigned W_COUNT_W = $clog2(W_DEPTH + 1);

  // Build a whole request to fill the data channel alone
  /* verilator lint_off UNUSEDSIGNAL */
  axi_req_t w_entry;
  /* verilator lint_on UNUSEDSIGNAL */
  localparam int unsigned W_W = $bits(w_entry.w);

  // Client issue requests and send ports
  logic [N_WR-1:0] issue_valid;
  logic [N_WR-1:0][ADDR_W-1:0] issue_addr;
  logic [N_WR-1:0][BURST_W-1:0] issue_beats;
  logic [N_WR-1:0] issue_grant;
  logic [N_WR-1:0] send_valid;
  logic [N_WR-1:0] send_pop;
  logic [N_WR-1:0][DATA_W-1:0] send_data;
  logic [N_WR-1:0][BEAT_BYTES-1:0] send_strb;

  // Address issue
  logic aw_push;
  logic [CLIENT_W-1:0] aw_client;
  logic [BURST_W-1:0] aw_beats;
  // Only the address field of the issue beat is driven
  /* verilator lint_off UNUSEDSIGNAL */
  axi_req_t aw_beat;
  /* verilator lint_on UNUSEDSIGNAL */
  logic aw_valid;
  logic [OUT_W-1:0] outstanding;

  // Burst order for the data channel
  logic seq_in_ready;
  logic seq_valid;
  logic seq_pop;
  logic [SEQ_W-1:0] seq_data;
  // Queue level unused
  /* verilator lint_off UNUSEDSIGNAL */
  logic [SEQ_COUNT_W-1:0] seq_count;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [CLIENT_W-1:0] seq_client;
  logic [BURST_W-1:0] seq_beats;
  logic [BURST_W-1:0] w_beat;
  logic w_send;
  logic w_last;
  logic w_in_ready;
  logic w_valid;
  logic [W_W-1:0] w_data;
  // Queue level unused
  /* verilator lint_off UNUSEDSIGNAL */
  logic [W_COUNT_W-1:0] w_count;
  /* verilator lint_on UNUSEDSIGNAL */

  // Response stage
  logic running;
  logic b_ready;
  logic b_fire;
  logic resp_valid;
  logic [ID_W-1:0] resp_id;
  logic resp_err;
  logic resp_known;

  // Issue bursts while the order queue has room, until their response
  nbl_dma_issue #(
      .axi_req_t(axi_req_t),
      .N(N_WR),
      .DATA_W(DATA_W),
      .ADDR_W(ADDR_W),
      .MAX_BURST(MAX_BURST),
      .MAX_OUT(MAX_OUT)
  ) u_issue (
      .clk(clk),
      .rst_n(rst_n),
      .issue_valid(issue_valid),
      .issue_addr(issue_addr),
      .issue_beats(issue_beats),
      .issue_grant(issue_grant),
      .space(seq_in_ready),
      .retire(resp_valid && resp_known),
      .push(aw_push),
      .push_client(aw_client),
      .push_beats(aw_beats),
      .outstanding(outstanding),
      .ax_valid(aw_valid),
      .ax_ready(axi_rsp.aw_ready),
      .ax_beat(aw_beat)
  );

  // Queue each burst for the data channel in address order
  nbl_fifo #(
      .DEPTH(MAX_OUT),
      .WIDTH(SEQ_W)
  ) u_seq (
      .clk(clk),
      .rst_n(rst_n),
      .flush(1'b0),
      .in_valid(aw_push),
      .in_ready(seq_in_ready),
      .in_data({aw_client, aw_beats}),
      .out_valid(seq_valid),
      .out_ready(seq_pop),
      .out_data(seq_data),
      .count(seq_count)
  );

  assign seq_client = seq_data[SEQ_W-1:BURST_W];
  assign seq_beats = seq_data[BURST_W-1:0];

  // Send one buffered beat a cycle from the client at the head
  assign w_send = seq_valid && w_in_ready;
  assign w_last = (w_beat == seq_beats - 1'b1);
  assign seq_pop = w_send && w_last;

  always_comb begin
    for (int unsigned c = 0; c < N_WR; c++) begin
      send_pop[c] = w_send && (seq_client == CLIENT_W'(c));
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) w_beat <= '0;
    else if (seq_pop) w_beat <= '0;
    else if (w_send) w_beat <= w_beat + 1'b1;
  end

  always_comb begin
    w_entry = '0;
    w_entry.w.data = send_data[seq_client];
    w_entry.w.strb = send_strb[seq_client];
    w_entry.w.last = w_last;
  end

  nbl_fifo #(
      .DEPTH(W_DEPTH),
      .WIDTH(W_W)
  ) u_w (
      .clk(clk),
      .rst_n(rst_n),
      .flush(1'b0),
      .in_valid(w_send),
      .in_ready(w_in_ready),
      .in_data(w_entry.w),
      .out_valid(w_valid),
      .out_ready(axi_rsp.w_ready),
      .out_data(w_data),
      .count(w_count)
  );

  // Drive the write channels
  always_comb begin
    axi_req = '0;
    axi_req.aw = aw_beat.ar;
    axi_req.aw_valid = aw_valid;
    axi_req.w = w_data;
    axi_req.w_valid = w_valid;
    axi_req.b_ready = b_ready;
  end

  // Register write responses
  assign b_fire = axi_rsp.b_valid && b_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      running <= 1'b0;
      b_ready <= 1'b0;
      resp_valid <= 1'b0;
      resp_id <= '0;
      resp_err <= 1'b0;
    end else begin
      running <= 1'b1;
      b_ready <= running;
      resp_valid <= b_fire;
      if (b_fire) begin
        resp_id  <= axi_rsp.b.id;
        resp_err <= axi_rsp.b.resp[RESP_ERROR];
      end
    end
  end

  assign resp_known = (int'(resp_id) < N_WR);

  // Clients
  for (genvar c = 0; c < N_WR; c++) begin : g_client
    // Keep the bursts of a client with a small buffer within that buffer
    localparam int unsigned PAGE_BEATS =
        (CLIENT_BEATS[c] < MAX_BURST) ? CLIENT_BEATS[c] : MAX_BURST;

    nbl_dma_wr_client #(
        .DATA_W(DATA_W),
        .ADDR_W(ADDR_W),
        .BYTES_W(BYTES_W),
        .MAX_BURST(MAX_BURST),
        .PAGE_BEATS(PAGE_BEATS),
        .BUF_BEATS(CLIENT_BEATS[c]),
        .MAX_OPEN(MAX_OUT)
    ) u_client (
        .clk(clk),
        .rst_n(rst_n),
        .req_valid(wr_req_valid[c]),
        .req_ready(wr_req_ready[c]),
        .req_addr(wr_req_addr[c]),
        .req_bytes(wr_req_bytes[c]),
        .data_valid(wr_data_valid[c]),
        .data_ready(wr_data_ready[c]),
        .data(wr_data[c]),
        .done_valid(wr_done_valid[c]),
        .done_err(wr_done_err[c]),
        .cancel(wr_cancel[c]),
        .issue_valid(issue_valid[c]),
        .issue_addr(issue_addr[c]),
        .issue_beats(issue_beats[c]),
        .issue_grant(issue_grant[c]),
        .send_valid(send_valid[c]),
        .send_pop(send_pop[c]),
        .send_data(send_data[c]),
        .send_strb(send_strb[c]),
        .resp_valid(resp_valid && (resp_id == ID_W'(c))),
        .resp_err(resp_err)
    );
  end

`ifndef SYNTHESIS
  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  logic [BURST_W-1:0] bus_len_queue[$];
  logic [CLIENT_W-1:0] bus_client_queue[$];
  logic [BURST_W-1:0] bus_w_beats;
  logic [BURST_W-1:0] bus_w_len;
  logic [CLIENT_W-1:0] bus_w_client;
  logic bus_len_known;
  logic [OUT_W:0] bus_open;
  logic aw_fire;
  logic w_fire;
  logic w_stalled;

  assign aw_fire = axi_req.aw_valid && axi_rsp.aw_ready;
  assign w_fire = axi_req.w_valid && axi_rsp.w_ready;
  assign w_stalled = axi_req.w_valid && !axi_rsp.w_ready;

  always_comb begin
    bus_len_known = (bus_len_queue.size() != 0);
    bus_w_len = bus_len_known ? bus_len_queue[0] : '0;
    bus_w_client = bus_len_known ? bus_client_queue[0] : '0;
  end

  // Track burst lengths in issue order and data beats on the bus
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bus_len_queue.delete();
      bus_client_queue.delete();
      bus_w_beats <= '0;
      bus_open <= '0;
    end else begin
      if (aw_push) begin
        bus_len_queue.push_back(aw_beats - 1'b1);
        bus_client_queue.push_back(aw_client);
      end
      if (w_fire) begin
        if (axi_req.w.last) begin
          bus_w_beats <= '0;
          void'(bus_len_queue.pop_front());
          void'(bus_client_queue.pop_front());
        end else begin
          bus_w_beats <= bus_w_beats + 1'b1;
        end
      end
      bus_open <= bus_open + (OUT_W + 1)'(aw_fire) - (OUT_W + 1)'(b_fire);
    end
  end

  // Data channel handshake
  assert property (w_stalled |=> axi_req.w_valid && $stable(axi_req.w))
  else $error("nbl_dma_wr: W changed while stalled");
  assert property (disable iff (1'b0) !rst_n |-> !axi_req.aw_valid && !axi_req.w_valid && !axi_req.b_ready)
  else $error("nbl_dma_wr: write channels active in reset");

  // Beat accounting: len + 1 data beats per burst, WLAST on the last
  assert property (w_fire |-> bus_len_known && axi_req.w.last == (bus_w_beats == bus_w_len))
  else $error("nbl_dma_wr: WLAST not on beat len of its burst");
  assert property (w_send |-> send_valid[seq_client])
  else $error("nbl_dma_wr: data beat sent without a claimed beat");

  // Outstanding bounds
  assert property (b_fire |-> bus_open != '0 && int'(axi_rsp.b.id) < N_WR)
  else $error("nbl_dma_wr: response without an open burst");
  assert property (int'(outstanding) >= int'(bus_open))
  else $error("nbl_dma_wr: bus bursts not counted");

  // No full buffer holds back another client: the burst at the head of the W order has its beats
  assert property (seq_valid |-> send_valid[seq_client])
  else $error("nbl_dma_wr: W waits for the beats of client %0d", seq_client);

  logic [N_WR-1:0] stopped;
  logic [N_WR-1:0] error_taken;
  logic [N_WR-1:0] after_error;
  logic [N_WR-1:0][W_COUNT_W:0] strobed_late;

  // Mark the clients that are stopped and those whose error response was taken
  assign stopped = wr_done_err | wr_cancel;

  always_comb begin
    for (int unsigned c = 0; c < N_WR; c++) begin
      error_taken[c] = b_fire && axi_rsp.b.resp[RESP_ERROR] && (axi_rsp.b.id == ID_W'(c));
    end
  end

  // Count the beats with strobes that each client moves on W after its error or cancel
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      after_error  <= '0;
      strobed_late <= '0;
    end else begin
      for (int unsigned c = 0; c < N_WR; c++) begin
        if (wr_req_valid[c] && wr_req_ready[c]) begin
          after_error[c]  <= 1'b0;
          strobed_late[c] <= '0;
        end else begin
          if (error_taken[c]) after_error[c] <= 1'b1;
          if (w_fire && (bus_w_client == CLIENT_W'(c)) && (axi_req.w.strb != '0) &&
              (after_error[c] || stopped[c])) begin
            strobed_late[c] <= strobed_late[c] + 1'b1;
          end
        end
      end
    end
  end

  // Abort: a stopped client sends no beat with a strobe, so after its error response or cancel at
  // most the W_DEPTH beats already queued still enable bytes
  assert property (w_send && stopped[seq_client] |-> w_entry.w.strb == '0)
  else $error("nbl_dma_wr: beat of stopped client %0d enables bytes", seq_client);
  for (genvar c = 0; c < N_WR; c++) begin : g_abort
    assert property (int'(strobed_late[c]) <= W_DEPTH)
    else $error("nbl_dma_wr: client %0d enabled %0d beats after its error", c, strobed_late[c]);
    assert property (error_taken[c] |-> ##2 wr_done_err[c])
    else $error("nbl_dma_wr: error response of client %0d not shown in 2 cycles", c);
  end

  logic [N_WR-1:0] waiting;
  logic [N_WR-1:0] send_owner;
  logic [N_WR-1:0] resp_owner;

  // Mark the clients whose producers wait with a beat
  assign waiting = wr_data_valid & ~wr_data_ready;
  assign send_owner = N_WR'(1) << seq_client;
  assign resp_owner = N_WR'(1) << axi_rsp.b.id;

  // Count the write limit reached, and beats and errors beside a waiting client
  int unsigned writes_at_limit_hits = 0;
  writes_at_limit :
  cover property (outstanding == OUT_W'(MAX_OUT)) writes_at_limit_hits++;

  int unsigned write_beside_waiting_client_hits = 0;
  write_beside_waiting_client :
  cover property (w_send && (waiting & ~send_owner) != '0) write_beside_waiting_client_hits++;

  int unsigned write_error_beside_waiting_client_hits = 0;
  write_error_beside_waiting_client :
  cover property (b_fire && axi_rsp.b.resp[RESP_ERROR] && (waiting & ~resp_owner) != '0)
    write_error_beside_waiting_client_hits++;
`endif

endmodule

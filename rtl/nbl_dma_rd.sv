// DMA read engine

module nbl_dma_rd #(
    parameter nbl_pkg::cfg_t CFG = nbl_pkg::CFG_DEFAULT,
    parameter type axi_req_t = nbl_pkg::axi_req_t,
    parameter type axi_rsp_t = nbl_pkg::axi_rsp_t,
    parameter int unsigned N_RD = nbl_pkg::DMA_RD_CLIENTS,
    parameter int unsigned MAX_BURST = nbl_pkg::DMA_BURST_BEATS,
    parameter int unsigned MAX_OUT = 8,
    parameter int unsigned CLIENT_BEATS[N_RD] = nbl_pkg::DMA_RD_BEATS,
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
    input  logic     [N_RD-1:0]              rd_req_valid,
    output logic     [N_RD-1:0]              rd_req_ready,
    input  logic     [N_RD-1:0][ ADDR_W-1:0] rd_req_addr,
    input  logic     [N_RD-1:0][BYTES_W-1:0] rd_req_bytes,
    output logic     [N_RD-1:0]              rd_data_valid,
    input  logic     [N_RD-1:0]              rd_data_ready,
    output logic     [N_RD-1:0][ DATA_W-1:0] rd_data,
    output logic     [N_RD-1:0]              rd_data_last,
    output logic     [N_RD-1:0]              rd_done_valid,
    output logic     [N_RD-1:0]              rd_done_err,
    input  logic     [N_RD-1:0]              rd_cancel
);

  localparam int unsigned BURST_W = $clog2(MAX_BURST + 1);
  localparam int unsigned CLIENT_W = (N_RD > 1) ? $clog2(N_RD) : 1;
  localparam int unsigned OUT_W = $clog2(MAX_OUT + 1);
  localparam int unsigned ID_W = $bits(axi_rsp.r.id);
  localparam int unsigned RESP_ERROR = 1;

  // Client issue requests
  logic [N_RD-1:0] issue_valid;
  logic [N_RD-1:0][ADDR_W-1:0] issue_addr;
  logic [N_RD-1:0][BURST_W-1:0] issue_beats;
  logic [N_RD-1:0] issue_grant;

  // Address issue, which the clients see through their grants and the bus through AR alone
  /* verilator lint_off UNUSEDSIGNAL */
  logic ar_push;
  logic [CLIENT_W-1:0] ar_client;
  logic [BURST_W-1:0] ar_beats;
  axi_req_t ar_beat;
  /* verilator lint_on UNUSEDSIGNAL */
  logic ar_valid;
  logic [OUT_W-1:0] outstanding;

  // Read data stage
  logic running;
  logic r_ready;
  logic r_fire;
  logic beat_valid;
  logic [ID_W-1:0] beat_id;
  logic [DATA_W-1:0] beat_data;
  logic beat_err;
  logic beat_last;
  logic beat_known;

  // Issue bursts until their last beat has arrived
  nbl_dma_issue #(
      .axi_req_t(axi_req_t),
      .N(N_RD),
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
      .space(1'b1),
      .retire(beat_valid && beat_last && beat_known),
      .push(ar_push),
      .push_client(ar_client),
      .push_beats(ar_beats),
      .outstanding(outstanding),
      .ax_valid(ar_valid),
      .ax_ready(axi_rsp.ar_ready),
      .ax_beat(ar_beat)
  );

  // Drive the read channels
  always_comb begin
    axi_req = '0;
    axi_req.ar = ar_beat.ar;
    axi_req.ar_valid = ar_valid;
    axi_req.r_ready = r_ready;
  end

  // Register read beats, always ready because the clients reserve space at issue. A client whose
  // buffer is full then never holds back the beats of another, which the rate matcher may wait for.
  assign r_fire = axi_rsp.r_valid && r_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      running <= 1'b0;
      r_ready <= 1'b0;
      beat_valid <= 1'b0;
      beat_id <= '0;
      beat_err <= 1'b0;
      beat_last <= 1'b0;
    end else begin
      running <= 1'b1;
      r_ready <= running;
      beat_valid <= r_fire;
      if (r_fire) begin
        beat_id   <= axi_rsp.r.id;
        beat_err  <= axi_rsp.r.resp[RESP_ERROR];
        beat_last <= axi_rsp.r.last;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (r_fire) beat_data <= axi_rsp.r.data;
  end

  assign beat_known = (int'(beat_id) < N_RD);

  // Clients
  for (genvar c = 0; c < N_RD; c++) begin : g_client
    // Keep the bursts of a client with a small buffer within that buffer
    localparam int unsigned PAGE_BEATS =
        (CLIENT_BEATS[c] < MAX_BURST) ? CLIENT_BEATS[c] : MAX_BURST;

    nbl_dma_rd_client #(
        .DATA_W(DATA_W),
        .ADDR_W(ADDR_W),
        .BYTES_W(BYTES_W),
        .MAX_BURST(MAX_BURST),
        .PAGE_BEATS(PAGE_BEATS),
        .BUF_BEATS(CLIENT_BEATS[c])
    ) u_client (
        .clk(clk),
        .rst_n(rst_n),
        .req_valid(rd_req_valid[c]),
        .req_ready(rd_req_ready[c]),
        .req_addr(rd_req_addr[c]),
        .req_bytes(rd_req_bytes[c]),
        .data_valid(rd_data_valid[c]),
        .data_ready(rd_data_ready[c]),
        .data(rd_data[c]),
        .data_last(rd_data_last[c]),
        .done_valid(rd_done_valid[c]),
        .done_err(rd_done_err[c]),
        .cancel(rd_cancel[c]),
        .issue_valid(issue_valid[c]),
        .issue_addr(issue_addr[c]),
        .issue_beats(issue_beats[c]),
        .issue_grant(issue_grant[c]),
        .beat_valid(beat_valid && (beat_id == ID_W'(c))),
        .beat_data(beat_data),
        .beat_err(beat_err)
    );
  end

`ifndef SYNTHESIS
  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  logic [OUT_W:0] bus_open;
  logic ar_fire;

  // Track bursts open on the bus
  assign ar_fire = axi_req.ar_valid && axi_rsp.ar_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bus_open <= '0;
    end else begin
      bus_open <= bus_open + (OUT_W + 1)'(ar_fire) - (OUT_W + 1)'(r_fire && axi_rsp.r.last);
    end
  end

  // Read channel in reset
  assert property (disable iff (1'b0) !rst_n |-> !axi_req.ar_valid && !axi_req.r_ready)
  else $error("nbl_dma_rd: read channel active in reset");

  // Outstanding bounds
  assert property (bus_open <= (OUT_W + 1)'(MAX_OUT))
  else $error("nbl_dma_rd: more than MAX_OUT bursts open on the bus");
  assert property (r_fire |-> bus_open != '0 && int'(axi_rsp.r.id) < N_RD)
  else $error("nbl_dma_rd: read beat without an open burst");
  assert property (int'(outstanding) >= int'(bus_open))
  else $error("nbl_dma_rd: bus bursts not counted");

  // No full buffer holds back another client: R is ready in every cycle after reset
  assert property (running |=> r_ready)
  else $error("nbl_dma_rd: RREADY low for a client");

  // Abort: the client of an error response shows the error in the second cycle after it
  for (genvar c = 0; c < N_RD; c++) begin : g_abort
    assert property (r_fire && axi_rsp.r.resp[RESP_ERROR] && (axi_rsp.r.id == ID_W'(c))
        |-> ##2 rd_done_err[c])
    else $error("nbl_dma_rd: error response of client %0d not shown in 2 cycles", c);
  end

  logic [N_RD-1:0] held;
  logic [N_RD-1:0] beat_owner;

  // Mark the clients whose consumers hold back their data
  assign held = rd_data_valid & ~rd_data_ready;
  assign beat_owner = N_RD'(1) << axi_rsp.r.id;

  // Count the read limit reached, and beats and errors taken beside a held client
  int unsigned reads_at_limit_hits = 0;
  reads_at_limit :
  cover property (outstanding == OUT_W'(MAX_OUT)) reads_at_limit_hits++;

  int unsigned read_beside_held_client_hits = 0;
  read_beside_held_client :
  cover property (r_fire && (held & ~beat_owner) != '0) read_beside_held_client_hits++;

  int unsigned read_error_beside_held_client_hits = 0;
  read_error_beside_held_client :
  cover property (r_fire && axi_rsp.r.resp[RESP_ERROR] && (held & ~beat_owner) != '0)
    read_error_beside_held_client_hits++;
`endif

endmodule

// DMA read engine

module nbl_dma_rd #(
    parameter nbl_pkg::cfg_t CFG = nbl_pkg::CFG_DEFAULT,
    parameter type axi_req_t = nbl_pkg::axi_req_t,
    parameter type axi_rsp_t = nbl_pkg::axi_rsp_t,
    parameter int unsigned N_RD = 3,
    parameter int unsigned MAX_BURST = 8,
    parameter int unsigned MAX_OUT = 8,
    parameter int unsigned BUF_BEATS = 16,
    parameter int unsigned CLIENT_BEATS[N_RD] = '{default: BUF_BEATS},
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

  localparam int unsigned BEAT_BYTES = DATA_W / 8;
  localparam int unsigned SIZE = $clog2(BEAT_BYTES);
  localparam int unsigned BURST_W = $clog2(MAX_BURST + 1);
  localparam int unsigned CLIENT_W = (N_RD > 1) ? $clog2(N_RD) : 1;
  localparam int unsigned OUT_W = $clog2(MAX_OUT + 1);

  // Build a whole request to fill its address channel alone
  /* verilator lint_off UNUSEDSIGNAL */
  axi_req_t ar_entry;
  /* verilator lint_on UNUSEDSIGNAL */
  localparam int unsigned AR_W = $bits(ar_entry.ar);
  localparam int unsigned ID_W = $bits(ar_entry.ar.id);
  localparam int unsigned AXI_ADDR_W = $bits(ar_entry.ar.addr);

  // Client issue requests
  logic [N_RD-1:0] issue_valid;
  logic [N_RD-1:0][ADDR_W-1:0] issue_addr;
  logic [N_RD-1:0][BURST_W-1:0] issue_beats;
  logic [N_RD-1:0] issue_grant;

  // Arbitration and address queue
  logic grant_valid;
  logic [CLIENT_W-1:0] grant_index;
  logic ar_push;
  logic ar_in_ready;
  logic ar_valid;
  logic [AR_W-1:0] ar_data;
  // Queue level unused
  /* verilator lint_off UNUSEDSIGNAL */
  logic [1:0] ar_count;
  /* verilator lint_on UNUSEDSIGNAL */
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

  // Serve clients in turn while fewer than MAX_OUT bursts are open
  nbl_dma_arb #(
      .N(N_RD)
  ) u_arb (
      .clk(clk),
      .rst_n(rst_n),
      .request(issue_valid),
      .advance(ar_push),
      .grant_valid(grant_valid),
      .grant_index(grant_index)
  );

  assign ar_push = grant_valid && ar_in_ready && (outstanding < OUT_W'(MAX_OUT));

  always_comb begin
    for (int unsigned c = 0; c < N_RD; c++) begin
      issue_grant[c] = ar_push && (grant_index == CLIENT_W'(c));
    end
  end

  // Build the address beat
  always_comb begin
    ar_entry = '0;
    ar_entry.ar.id = ID_W'(grant_index);
    ar_entry.ar.addr = AXI_ADDR_W'(issue_addr[grant_index]);
    ar_entry.ar.len = 8'(issue_beats[grant_index] - 1'b1);
    ar_entry.ar.size = 3'(SIZE);
    ar_entry.ar.burst = nbl_pkg::AXI_BURST_INCR;
  end

  nbl_fifo #(
      .DEPTH(2),
      .WIDTH(AR_W)
  ) u_ar (
      .clk(clk),
      .rst_n(rst_n),
      .flush(1'b0),
      .in_valid(ar_push),
      .in_ready(ar_in_ready),
      .in_data(ar_entry.ar),
      .out_valid(ar_valid),
      .out_ready(axi_rsp.ar_ready),
      .out_data(ar_data),
      .count(ar_count)
  );

  // Drive the read channels
  always_comb begin
    axi_req = '0;
    axi_req.ar = ar_data;
    axi_req.ar_valid = ar_valid;
    axi_req.r_ready = r_ready;
  end

  // Count bursts from issue to their last beat
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) outstanding <= '0;
    else
      outstanding <= outstanding + OUT_W'(ar_push) - OUT_W'(beat_valid && beat_last && beat_known);
  end

  // Register read beats, always ready because the clients reserve space at issue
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
        beat_err  <= axi_rsp.r.resp[1];
        beat_last <= axi_rsp.r.last;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (r_fire) beat_data <= axi_rsp.r.data;
  end

  assign beat_known = (32'(beat_id) < N_RD);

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
  logic ar_stalled;
  logic [12:0] ar_end;

  // Track bursts open on the bus
  assign ar_fire = axi_req.ar_valid && axi_rsp.ar_ready;
  assign ar_stalled = axi_req.ar_valid && !axi_rsp.ar_ready;
  assign ar_end = 13'(axi_req.ar.addr[11:0]) + (13'(axi_req.ar.len) + 13'd1) * 13'(BEAT_BYTES);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bus_open <= '0;
    end else begin
      bus_open <= bus_open + (OUT_W + 1)'(ar_fire) - (OUT_W + 1)'(r_fire && axi_rsp.r.last);
    end
  end

  // Address channel handshake
  assert property (ar_stalled |=> axi_req.ar_valid && $stable(axi_req.ar))
  else $error("nbl_dma_rd: AR changed while stalled");
  assert property (disable iff (1'b0) !rst_n |-> !axi_req.ar_valid && !axi_req.r_ready)
  else $error("nbl_dma_rd: read channel active in reset");

  // Burst shape
  assert property (axi_req.ar_valid |-> 32'(axi_req.ar.len) < MAX_BURST && ar_end <= 13'd4096)
  else $error("nbl_dma_rd: burst crosses a 4 KB boundary");

  // Outstanding bounds
  assert property (outstanding <= OUT_W'(MAX_OUT))
  else $error("nbl_dma_rd: more than MAX_OUT bursts open");
  assert property (bus_open <= (OUT_W + 1)'(MAX_OUT))
  else $error("nbl_dma_rd: more than MAX_OUT bursts open on the bus");
  assert property (r_fire |-> bus_open != '0 && 32'(axi_rsp.r.id) < N_RD)
  else $error("nbl_dma_rd: read beat without an open burst");
  assert property (32'(outstanding) >= 32'(bus_open))
  else $error("nbl_dma_rd: bus bursts not counted");
`endif

endmodule

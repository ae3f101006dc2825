// DMA burst issue

module nbl_dma_issue #(
    parameter type axi_req_t = nbl_pkg::axi_req_t,
    parameter int unsigned N = 3,
    parameter int unsigned DATA_W = 128,
    parameter int unsigned ADDR_W = 32,
    parameter int unsigned MAX_BURST = 8,
    parameter int unsigned MAX_OUT = 8,
    localparam int unsigned BURST_W = $clog2(MAX_BURST + 1),
    localparam int unsigned CLIENT_W = (N > 1) ? $clog2(N) : 1,
    localparam int unsigned OUT_W = $clog2(MAX_OUT + 1)
) (
    input  logic                                 clk,
    input  logic                                 rst_n,
    input  logic     [       N-1:0]              issue_valid,
    input  logic     [       N-1:0][ ADDR_W-1:0] issue_addr,
    input  logic     [       N-1:0][BURST_W-1:0] issue_beats,
    output logic     [       N-1:0]              issue_grant,
    input  logic                                 space,
    input  logic                                 retire,
    output logic                                 push,
    output logic     [CLIENT_W-1:0]              push_client,
    output logic     [ BURST_W-1:0]              push_beats,
    output logic     [   OUT_W-1:0]              outstanding,
    output logic                                 ax_valid,
    input  logic                                 ax_ready,
    output axi_req_t                             ax_beat
);

  localparam int unsigned BYTE_W = 8;
  localparam int unsigned BEAT_BYTES = DATA_W / BYTE_W;
  localparam int unsigned SIZE = $clog2(BEAT_BYTES);
  localparam int unsigned AX_DEPTH = 2;
  localparam int unsigned AX_COUNT_W = $clog2(AX_DEPTH + 1);

  // Build a whole request to fill one address channel
  /* verilator lint_off UNUSEDSIGNAL */
  axi_req_t entry;
  /* verilator lint_on UNUSEDSIGNAL */
  localparam int unsigned ID_W = $bits(entry.ar.id);
  localparam int unsigned AXI_ADDR_W = $bits(entry.ar.addr);
  localparam int unsigned AX_W = $bits(entry.ar);
  localparam int unsigned LEN_W = $bits(entry.ar.len);
  localparam int unsigned SIZE_W = $bits(entry.ar.size);

  logic grant_valid;
  logic in_ready;
  logic [AX_W-1:0] ax_data;
  // Queue level unused
  /* verilator lint_off UNUSEDSIGNAL */
  logic [AX_COUNT_W-1:0] ax_count;
  /* verilator lint_on UNUSEDSIGNAL */

  // Serve clients in turn while fewer than MAX_OUT bursts are open
  nbl_dma_arb #(
      .N(N)
  ) u_arb (
      .clk(clk),
      .rst_n(rst_n),
      .request(issue_valid),
      .advance(push),
      .grant_valid(grant_valid),
      .grant_index(push_client)
  );

  assign push = grant_valid && in_ready && space && (outstanding < OUT_W'(MAX_OUT));
  assign push_beats = issue_beats[push_client];

  always_comb begin
    for (int unsigned c = 0; c < N; c++) begin
      issue_grant[c] = push && (push_client == CLIENT_W'(c));
    end
  end

  // Build the address beat
  always_comb begin
    entry = '0;
    entry.ar.id = ID_W'(push_client);
    entry.ar.addr = AXI_ADDR_W'(issue_addr[push_client]);
    entry.ar.len = LEN_W'(push_beats - 1'b1);
    entry.ar.size = SIZE_W'(SIZE);
    entry.ar.burst = nbl_pkg::AXI_BURST_INCR;
  end

  nbl_fifo #(
      .DEPTH(AX_DEPTH),
      .WIDTH(AX_W)
  ) u_ax (
      .clk(clk),
      .rst_n(rst_n),
      .flush(1'b0),
      .in_valid(push),
      .in_ready(in_ready),
      .in_data(entry.ar),
      .out_valid(ax_valid),
      .out_ready(ax_ready),
      .out_data(ax_data),
      .count(ax_count)
  );

  // Carry the address beat in the read field, either engine moves it to its own channel
  always_comb begin
    ax_beat = '0;
    ax_beat.ar = ax_data;
  end

  // Count bursts from issue to retire
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) outstanding <= '0;
    else outstanding <= outstanding + OUT_W'(push) - OUT_W'(retire);
  end

`ifndef SYNTHESIS
  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  localparam int unsigned PAGE_BYTES = 4096;
  localparam int unsigned PAGE_W = $clog2(PAGE_BYTES);
  localparam int unsigned END_W = PAGE_W + 1;

  logic [END_W-1:0] ax_end;

  // End of the burst within its 4 KB page
  assign ax_end = END_W'(ax_beat.ar.addr[PAGE_W-1:0]) + (END_W'(ax_beat.ar.len) + 1'b1) * END_W'(BEAT_BYTES);

  // Address channel handshake
  assert property (ax_valid && !ax_ready |=> ax_valid && $stable(ax_data))
  else $error("nbl_dma_issue: address beat changed while stalled");
  assert property (disable iff (1'b0) !rst_n |-> !ax_valid)
  else $error("nbl_dma_issue: address channel active in reset");

  // Burst shape
  assert property (ax_valid |-> int'(ax_beat.ar.len) < MAX_BURST && ax_end <= END_W'(PAGE_BYTES))
  else $error("nbl_dma_issue: burst crosses a 4 KB boundary");

  // Outstanding bounds
  assert property (outstanding <= OUT_W'(MAX_OUT))
  else $error("nbl_dma_issue: more than MAX_OUT bursts open");
  assert property (retire |-> outstanding != '0 || push)
  else $error("nbl_dma_issue: burst retired that was never issued");
`endif

endmodule

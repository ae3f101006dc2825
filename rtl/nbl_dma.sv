// AXI4 DMA master

module nbl_dma #(
    parameter nbl_pkg::cfg_t CFG = nbl_pkg::CFG_DEFAULT,
    parameter type axi_req_t = nbl_pkg::axi_req_t,
    parameter type axi_rsp_t = nbl_pkg::axi_rsp_t,
    parameter int unsigned N_RD = nbl_pkg::DMA_RD_CLIENTS,
    parameter int unsigned N_WR = nbl_pkg::DMA_WR_CLIENTS,
    parameter int unsigned MAX_BURST = nbl_pkg::DMA_BURST_BEATS,
    parameter int unsigned MAX_RD_OUT = 8,
    parameter int unsigned MAX_WR_OUT = 8,
    // Buffer of each client, by default those of the block
    parameter int unsigned RD_CLIENT_BEATS[N_RD] = nbl_pkg::DMA_RD_BEATS,
    parameter int unsigned WR_CLIENT_BEATS[N_WR] = nbl_pkg::DMA_WR_BEATS,
    parameter int unsigned BYTES_W = 16,
    localparam int unsigned DATA_W = CFG.AXI_DATA_W,
    localparam int unsigned ADDR_W = CFG.AXI_ADDR_W
) (
    input  logic                             clk,
    input  logic                             rst_n,
    output axi_req_t                         axi_req,
    input  axi_rsp_t                         axi_rsp,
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
    input  logic     [N_RD-1:0]              rd_cancel,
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

  localparam int unsigned P = CFG.GF_PMAX;
  localparam int unsigned Q = 1 << P;
  localparam int unsigned NM = CFG.NM;
  localparam int unsigned LANES = CFG.LANES;
  /* verilator lint_off UNUSEDPARAM */
  `include "nbl_types.svh"
  /* verilator lint_on UNUSEDPARAM */

  axi_req_t rd_axi_req;
  // Take only the write channels from the write engine
  /* verilator lint_off UNUSEDSIGNAL */
  axi_req_t wr_axi_req;
  /* verilator lint_on UNUSEDSIGNAL */

  // Read engine
  nbl_dma_rd #(
      .CFG(CFG),
      .axi_req_t(axi_req_t),
      .axi_rsp_t(axi_rsp_t),
      .N_RD(N_RD),
      .MAX_BURST(MAX_BURST),
      .MAX_OUT(MAX_RD_OUT),
      .CLIENT_BEATS(RD_CLIENT_BEATS),
      .BYTES_W(BYTES_W)
  ) u_rd (
      .clk(clk),
      .rst_n(rst_n),
      .axi_req(rd_axi_req),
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
      .rd_cancel(rd_cancel)
  );

  // Write engine
  nbl_dma_wr #(
      .CFG(CFG),
      .axi_req_t(axi_req_t),
      .axi_rsp_t(axi_rsp_t),
      .N_WR(N_WR),
      .MAX_BURST(MAX_BURST),
      .MAX_OUT(MAX_WR_OUT),
      .CLIENT_BEATS(WR_CLIENT_BEATS),
      .BYTES_W(BYTES_W)
  ) u_wr (
      .clk(clk),
      .rst_n(rst_n),
      .axi_req(wr_axi_req),
      .axi_rsp(axi_rsp),
      .wr_req_valid(wr_req_valid),
      .wr_req_ready(wr_req_ready),
      .wr_req_addr(wr_req_addr),
      .wr_req_bytes(wr_req_bytes),
      .wr_data_valid(wr_data_valid),
      .wr_data_ready(wr_data_ready),
      .wr_data(wr_data),
      .wr_done_valid(wr_done_valid),
      .wr_done_err(wr_done_err),
      .wr_cancel(wr_cancel)
  );

  // Merge the channels of both engines
  always_comb begin
    axi_req = rd_axi_req;
    axi_req.aw = wr_axi_req.aw;
    axi_req.aw_valid = wr_axi_req.aw_valid;
    axi_req.w = wr_axi_req.w;
    axi_req.w_valid = wr_axi_req.w_valid;
    axi_req.b_ready = wr_axi_req.b_ready;
  end

`ifndef SYNTHESIS
  default clocking @(posedge clk);
  endclocking

  logic request_valid;
  logic client_open;

  // Accept a buffer of MAX_BURST beats or more, or a smaller power of two that sets the bursts
  function automatic bit fits_burst(int unsigned beats);
    return (beats >= MAX_BURST) || (beats >= 2 && (beats & (beats - 1)) == 0);
  endfunction

  // Parameter checks
  initial begin
    assert (MAX_BURST >= 2 && MAX_BURST <= 256 && (MAX_BURST & (MAX_BURST - 1)) == 0)
    else $fatal(1, "nbl_dma: MAX_BURST must be a power of two from 2 to 256");
    assert (MAX_BURST * DATA_W / 8 <= 4096)
    else $fatal(1, "nbl_dma: bursts must fit in a 4 KB page");
    foreach (RD_CLIENT_BEATS[c]) begin
      assert (fits_burst(RD_CLIENT_BEATS[c]))
      else $fatal(1, "nbl_dma: read client %0d buffer holds no whole burst", c);
    end
    foreach (WR_CLIENT_BEATS[c]) begin
      assert (fits_burst(WR_CLIENT_BEATS[c]))
      else $fatal(1, "nbl_dma: write client %0d buffer holds no whole burst", c);
    end
    assert (N_RD <= 2 ** $bits(axi_req.ar.id) && N_WR <= 2 ** $bits(axi_req.aw.id))
    else $fatal(1, "nbl_dma: too few AXI ID bits for the clients");
    assert ($bits(axi_req.w.data) == DATA_W)
    else $fatal(1, "nbl_dma: AXI data width differs from the configuration");
  end

  // Every channel that this master drives is silent in reset
  assign request_valid = axi_req.ar_valid || axi_req.aw_valid || axi_req.w_valid;
  assign client_open = (rd_req_ready != '0) || (wr_req_ready != '0) || (wr_data_ready != '0) ||
      (rd_data_valid != '0);

  assert property (!rst_n |-> !request_valid)
  else $error("nbl_dma: AXI request in reset");
  assert property (!rst_n |-> !client_open)
  else $error("nbl_dma: client port open in reset");
`endif

endmodule

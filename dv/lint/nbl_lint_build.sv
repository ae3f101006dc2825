// Supported build for lint

module nbl_lint_build #(
    parameter int unsigned LANES = 8,
    parameter int unsigned NM = 16,
    parameter int unsigned PMAX = 6,
    parameter int unsigned SLOTS = nbl_pkg::CFG_DEFAULT.SLOTS,
    parameter int unsigned ENTRIES = nbl_pkg::CFG_DEFAULT.SLOT_ENTRIES,
    parameter int unsigned PIPES = nbl_pkg::CFG_DEFAULT.PIPES
) (
    input  logic               clk,
    input  logic               rst_n,
    input  nbl_pkg::lite_req_t lite_req,
    output nbl_pkg::lite_rsp_t lite_rsp,
    output nbl_pkg::axi_req_t  axi_req,
    input  nbl_pkg::axi_rsp_t  axi_rsp,
    output logic               irq
);

  localparam nbl_pkg::cfg_t CFG = '{
      LANES: LANES,
      NM: NM,
      GF_PMAX: PMAX,
      AXI_ADDR_W: nbl_pkg::CFG_DEFAULT.AXI_ADDR_W,
      AXI_DATA_W: nbl_pkg::CFG_DEFAULT.AXI_DATA_W,
      AXI_ID_W: nbl_pkg::CFG_DEFAULT.AXI_ID_W,
      LITE_ADDR_W: nbl_pkg::CFG_DEFAULT.LITE_ADDR_W,
      LITE_DATA_W: nbl_pkg::CFG_DEFAULT.LITE_DATA_W,
      SLOTS: SLOTS,
      SLOT_ENTRIES: ENTRIES,
      PIPES: PIPES
  };

  nbl_top #(
      .CFG(CFG)
  ) u_top (
      .clk(clk),
      .rst_n(rst_n),
      .lite_req(lite_req),
      .lite_rsp(lite_rsp),
      .axi_req(axi_req),
      .axi_rsp(axi_rsp),
      .irq(irq)
  );

endmodule

// Basis proof harness at GF(8)

module nbl_basis_formal (
    input logic clk,
    input logic rst_n,
    input logic flush,
    input logic in_valid,
    input logic [7:1][5:0] in_min1,
    input logic [7:1][5:0] in_min2,
    input logic [7:1][4:0] in_edge,
    input logic [2:0] in_syndrome,
    input logic out_ready
);

  localparam nbl_pkg::cfg_t CFG = '{
      LANES: nbl_pkg::CFG_DEFAULT.LANES,
      NM: nbl_pkg::CFG_DEFAULT.NM,
      GF_PMAX: 3,
      AXI_ADDR_W: nbl_pkg::CFG_DEFAULT.AXI_ADDR_W,
      AXI_DATA_W: nbl_pkg::CFG_DEFAULT.AXI_DATA_W,
      AXI_ID_W: nbl_pkg::CFG_DEFAULT.AXI_ID_W,
      LITE_ADDR_W: nbl_pkg::CFG_DEFAULT.LITE_ADDR_W,
      LITE_DATA_W: nbl_pkg::CFG_DEFAULT.LITE_DATA_W,
      SLOTS: nbl_pkg::CFG_DEFAULT.SLOTS,
      SLOT_ENTRIES: nbl_pkg::CFG_DEFAULT.SLOT_ENTRIES,
      PIPES: nbl_pkg::CFG_DEFAULT.PIPES
  };

  localparam int unsigned P = CFG.GF_PMAX;
  localparam int unsigned Q = 1 << P;
  localparam int unsigned NM = CFG.NM;
  localparam int unsigned LANES = CFG.LANES;
  `include "nbl_types.svh"

  logic   in_ready;
  logic   out_valid;
  state_t out_state;

  // Start from reset
  logic   started = 1'b0;

  always_ff @(posedge clk) started <= 1'b1;

  always_comb begin
    if (!started) assume (!rst_n);
  end

  nbl_basis #(
      .CFG(CFG)
  ) u_basis (
      .clk        (clk),
      .rst_n      (rst_n),
      .field_p    (3'd3),
      .flush      (flush),
      .in_valid   (in_valid),
      .in_ready   (in_ready),
      .in_min1    (in_min1),
      .in_min2    (in_min2),
      .in_edge    (in_edge),
      .in_syndrome(in_syndrome),
      .out_valid  (out_valid),
      .out_ready  (out_ready),
      .out_state  (out_state)
  );

endmodule

// Port widths and control bits of the top level

module gate_fields;

  nbl_pkg::lite_req_t lite_req;
  nbl_pkg::lite_rsp_t lite_rsp;
  nbl_pkg::axi_req_t  axi_req;
  nbl_pkg::axi_rsp_t  axi_rsp;

  // Print each port width and the mask of its valid and ready bits
  initial begin
    lite_rsp = '0;
    lite_rsp.aw_ready = 1'b1;
    lite_rsp.w_ready = 1'b1;
    lite_rsp.b_valid = 1'b1;
    lite_rsp.ar_ready = 1'b1;
    lite_rsp.r_valid = 1'b1;
    axi_req = '0;
    axi_req.aw_valid = 1'b1;
    axi_req.w_valid = 1'b1;
    axi_req.b_ready = 1'b1;
    axi_req.ar_valid = 1'b1;
    axi_req.r_ready = 1'b1;
    $display("localparam int LITE_REQ_W = %0d;", $bits(lite_req));
    $display("localparam int AXI_RSP_W = %0d;", $bits(axi_rsp));
    $display("localparam int LITE_RSP_W = %0d;", $bits(lite_rsp));
    $display("localparam int AXI_REQ_W = %0d;", $bits(axi_req));
    $display("localparam logic [%0d:0] LITE_RSP_CONTROL = %0d'h%h;", $bits(lite_rsp) - 1,
             $bits(lite_rsp), lite_rsp);
    $display("localparam logic [%0d:0] AXI_REQ_CONTROL = %0d'h%h;", $bits(axi_req) - 1,
             $bits(axi_req), axi_req);
    $finish;
  end

endmodule

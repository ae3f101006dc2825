// Gate-level reset from unknown state

`timescale 1ns / 1ps

module tb_gate_reset;

  `include "gate_fields.svh"

  localparam int RESET_CYCLES = 8;
  localparam int CHECK_CYCLES = 200;

  logic clk = 1'b0;
  logic rst_n;
  logic [LITE_REQ_W-1:0] lite_req = '0;
  logic [AXI_RSP_W-1:0] axi_rsp = '0;
  wire [LITE_RSP_W-1:0] lite_rsp;
  wire [AXI_REQ_W-1:0] axi_req;
  wire irq;
  int failures = 0;
  int unknown_data = 0;

  always #1.25 clk = !clk;

  nbl_top dut (
      .clk     (clk),
      .rst_n   (rst_n),
      .lite_req(lite_req),
      .lite_rsp(lite_rsp),
      .axi_req (axi_req),
      .axi_rsp (axi_rsp),
      .irq     (irq)
  );

  // Check the valid, ready and interrupt outputs on every cycle. The masked outputs go through
  // variables and a reduction XOR, because Icarus Verilog 13.0 returns 1 from $isunknown of a
  // 248-bit AND whose every bit is 0, while it returns 0 for the same value in a variable.
  logic [LITE_RSP_W-1:0] lite_control;
  logic [ AXI_REQ_W-1:0] axi_control;

  task automatic check_control(input string phase, input int cycle);
    lite_control = lite_rsp & LITE_RSP_CONTROL;
    axi_control  = axi_req & AXI_REQ_CONTROL;
    if ((^lite_control) === 1'bx || (^axi_control) === 1'bx || irq !== 1'b0 && irq !== 1'b1) begin
      if (failures < 10)
        $display(
            "gate_reset: FAIL %s cycle %0d: lite_rsp control %h, axi_req control %h, irq %b",
            phase,
            cycle,
            lite_control,
            axi_control,
            irq
        );
      failures++;
    end
  endtask

  initial begin
    $display("gate_reset: flops and RAMs start unknown, inputs idle, reset unknown for 2 cycles");
    repeat (2) @(negedge clk);
    rst_n = 1'b0;

    // Reset, checked from its second cycle on
    for (int cycle = 0; cycle < RESET_CYCLES; cycle++) begin
      @(negedge clk);
      if (cycle > 0) check_control("in reset", cycle);
    end
    rst_n = 1'b1;
    $display("gate_reset: reset released after %0d cycles", RESET_CYCLES);

    // Idle after reset
    for (int cycle = 0; cycle < CHECK_CYCLES; cycle++) begin
      @(negedge clk);
      check_control("after reset", cycle);
    end

    // Count the data bits still unknown, which the check allows
    for (int b = 0; b < AXI_REQ_W; b++) if ($isunknown(axi_req[b])) unknown_data++;
    for (int b = 0; b < LITE_RSP_W; b++) if ($isunknown(lite_rsp[b])) unknown_data++;
    $display("gate_reset: %0d control checks failed, %0d data output bits unknown after %0d cycles",
             failures, unknown_data, CHECK_CYCLES);
    $display("gate_reset: %s", failures == 0 ? "passed" : "failed");
    $finish;
  end

endmodule

// ASAP7 flops for Verilator

`timescale 1ns / 1ps

// Plain flop, Q follows D at the rising edge
module DFFHQx4_ASAP7_75t_R (
    output reg  Q,
    input  wire D,
    input  wire CLK
);

  always @(posedge CLK) Q <= D;

endmodule

// Flop with asynchronous active-low reset and set and an inverted output. Set wins when both are
// low, as in the Liberty file.
module DFFASRHQNx1_ASAP7_75t_R (
    output wire QN,
    input  wire D,
    input  wire RESETN,
    input  wire SETN,
    input  wire CLK
);

  reg state;

  always @(posedge CLK or negedge RESETN or negedge SETN) begin
    if (!SETN) state <= 1'b1;
    else if (!RESETN) state <= 1'b0;
    else state <= D;
  end

  assign QN = !state;

endmodule

// One-port RAM model for gate-level simulation

module nbl_gate_ram_1p #(
    parameter int unsigned ADDR_W = 8,
    parameter int unsigned WIDTH  = 32
) (
    input  logic              clk,
    input  logic              en,
    input  logic              we,
    input  logic [ADDR_W-1:0] addr,
    input  logic [ WIDTH-1:0] wdata,
    output logic [ WIDTH-1:0] rdata
);

  logic [WIDTH-1:0] mem[2**ADDR_W];

  // Write, or read into the output register, which holds between reads
  always @(posedge clk) begin
    if (en) begin
      if (we) mem[addr] <= wdata;
      else rdata <= mem[addr];
    end
  end

endmodule

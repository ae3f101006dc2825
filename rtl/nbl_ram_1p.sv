// One-port RAM wrapper

module nbl_ram_1p #(
    parameter  int unsigned WORDS  = 256,
    parameter  int unsigned WIDTH  = 32,
    localparam int unsigned ADDR_W = (WORDS > 1) ? $clog2(WORDS) : 1
) (
    input  logic              clk,
    input  logic              en,
    input  logic              we,
    input  logic [ADDR_W-1:0] addr,
    input  logic [ WIDTH-1:0] wdata,
    output logic [ WIDTH-1:0] rdata
);

  // Behavioural model, mapped to a macro or flops by synthesis
  logic [WIDTH-1:0] mem[WORDS];

  always_ff @(posedge clk) begin
    if (en) begin
      if (we) mem[addr] <= wdata;
      else rdata <= mem[addr];
    end
  end

`ifndef SYNTHESIS
  // Check addresses in range
  assert property (@(posedge clk) en |-> (32'(addr) < WORDS))
  else $error("nbl_ram_1p: address %0d out of range", addr);
`endif

endmodule

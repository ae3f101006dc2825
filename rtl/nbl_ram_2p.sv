// Two-port RAM wrapper, one read and one write port

module nbl_ram_2p #(
    parameter  int unsigned WORDS  = 256,
    parameter  int unsigned WIDTH  = 32,
    localparam int unsigned ADDR_W = (WORDS > 1) ? $clog2(WORDS) : 1
) (
    input  logic              clk,
    input  logic              rd_en,
    input  logic [ADDR_W-1:0] rd_addr,
    output logic [ WIDTH-1:0] rd_data,
    input  logic              wr_en,
    input  logic [ADDR_W-1:0] wr_addr,
    input  logic [ WIDTH-1:0] wr_data
);

  // Behavioural model, read returns the old word on a same-cycle write
  logic [WIDTH-1:0] mem[WORDS];

  always_ff @(posedge clk) begin
    if (rd_en) rd_data <= mem[rd_addr];
  end

  always_ff @(posedge clk) begin
    if (wr_en) mem[wr_addr] <= wr_data;
  end

`ifndef SYNTHESIS
  // Check addresses in range
  assert property (@(posedge clk) rd_en |-> (32'(rd_addr) < WORDS))
  else $error("nbl_ram_2p: read address %0d out of range", rd_addr);
  assert property (@(posedge clk) wr_en |-> (32'(wr_addr) < WORDS))
  else $error("nbl_ram_2p: write address %0d out of range", wr_addr);
`endif

endmodule

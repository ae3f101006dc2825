// Synchronous FIFO

module nbl_fifo #(
    parameter  int unsigned DEPTH   = 4,
    parameter  int unsigned WIDTH   = 32,
    localparam int unsigned COUNT_W = $clog2(DEPTH + 1),
    localparam int unsigned PTR_W   = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic               clk,
    input  logic               rst_n,
    input  logic               flush,
    input  logic               in_valid,
    output logic               in_ready,
    input  logic [  WIDTH-1:0] in_data,
    output logic               out_valid,
    input  logic               out_ready,
    output logic [  WIDTH-1:0] out_data,
    output logic [COUNT_W-1:0] count
);

  logic [WIDTH-1:0] storage[DEPTH];
  logic [PTR_W-1:0] rd_ptr;
  logic [PTR_W-1:0] wr_ptr;
  logic push;
  logic pop;

  assign in_ready = (count < COUNT_W'(DEPTH));
  assign out_valid = (count != '0);
  assign out_data = storage[rd_ptr];
  assign push = in_valid && in_ready;
  assign pop = out_valid && out_ready;

  // Advance pointers and count
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_ptr <= '0;
      wr_ptr <= '0;
      count  <= '0;
    end else if (flush) begin
      rd_ptr <= '0;
      wr_ptr <= '0;
      count  <= '0;
    end else begin
      if (push) wr_ptr <= (32'(wr_ptr) == DEPTH - 1) ? '0 : wr_ptr + 1'b1;
      if (pop) rd_ptr <= (32'(rd_ptr) == DEPTH - 1) ? '0 : rd_ptr + 1'b1;
      count <= count + COUNT_W'(push) - COUNT_W'(pop);
    end
  end

  // Store data
  always_ff @(posedge clk) begin
    if (push) storage[wr_ptr] <= in_data;
  end

`ifndef SYNTHESIS
  // Never overflow or underflow
  assert property (@(posedge clk) disable iff (!rst_n) count <= COUNT_W'(DEPTH));
  assert property (@(posedge clk) disable iff (!rst_n) in_valid && !in_ready |=> in_valid)
  else $error("nbl_fifo: producer dropped valid while stalled");
  assert property (@(posedge clk) disable iff (!rst_n) out_valid && !out_ready && !flush |=> out_valid && $stable(
      out_data
  ));
`endif

endmodule

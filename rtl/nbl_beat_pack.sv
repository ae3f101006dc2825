// Byte to beat packer

module nbl_beat_pack #(
    parameter  int unsigned BEAT_BYTES = 16,
    localparam int unsigned FILL_W     = $clog2(BEAT_BYTES),
    localparam int unsigned BYTE_W     = nbl_pkg::BYTE_W
) (
    input  logic                         clk,
    input  logic                         rst_n,
    input  logic                         clear,
    input  logic                         push,
    input  logic [           BYTE_W-1:0] push_byte,
    input  logic                         push_last,
    input  logic                         pop,
    output logic                         full,
    output logic [BYTE_W*BEAT_BYTES-1:0] beat
);

  logic [FILL_W-1:0] fill;

  // Close a beat on its last byte or on the last byte of the stream
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fill <= '0;
      full <= 1'b0;
    end else if (clear) begin
      fill <= '0;
      full <= 1'b0;
    end else if (push) begin
      fill <= fill + 1'b1;
      full <= (fill == FILL_W'(BEAT_BYTES - 1)) || push_last;
    end else if (pop) begin
      full <= 1'b0;
    end
  end

  // Place each byte, clearing the beat with its first byte
  always_ff @(posedge clk) begin
    if (push) begin
      if (fill == '0) beat <= '0;
      beat[BYTE_W*fill+:BYTE_W] <= push_byte;
    end
  end

`ifndef SYNTHESIS
  // A byte enters a full beat only as the beat leaves
  assert property (@(posedge clk) disable iff (!rst_n) push && full |-> pop && fill == '0)
  else $error("nbl_beat_pack: byte pushed into a full beat");

  // Power-of-two beat
  initial begin
    assert ((BEAT_BYTES & (BEAT_BYTES - 1)) == 0 && BEAT_BYTES > 1)
    else $fatal(1, "nbl_beat_pack: BEAT_BYTES %0d is not a power of two", BEAT_BYTES);
  end
`endif

endmodule

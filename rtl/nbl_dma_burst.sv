// DMA burst walk

module nbl_dma_burst #(
    parameter int unsigned ADDR_W = 32,
    parameter int unsigned OFFSET_W = 4,
    parameter int unsigned BEATS_W = 13,
    parameter int unsigned MAX_BURST = 8,
    parameter int unsigned PAGE_BEATS = MAX_BURST,
    localparam int unsigned BURST_W = $clog2(MAX_BURST + 1),
    localparam int unsigned BEAT_ADDR_W = ADDR_W - OFFSET_W
) (
    input  logic                   clk,
    input  logic                   rst_n,
    input  logic                   start,
    input  logic [BEAT_ADDR_W-1:0] start_addr,
    input  logic [    BEATS_W-1:0] start_beats,
    input  logic                   grant,
    output logic [     ADDR_W-1:0] addr,
    output logic [    BURST_W-1:0] beats,
    output logic [    BEATS_W-1:0] left
);

  localparam int unsigned PAGE_W = $clog2(PAGE_BEATS);

  logic [BEAT_ADDR_W-1:0] beat_addr;
  logic [BURST_W-1:0] to_boundary;

  // Size the next burst up to the burst boundary
  assign to_boundary = BURST_W'(PAGE_BEATS) - BURST_W'(beat_addr[PAGE_W-1:0]);
  assign beats = (left < BEATS_W'(to_boundary)) ? BURST_W'(left) : to_boundary;
  assign addr = {beat_addr, OFFSET_W'(0)};

  // Step to the next boundary on every grant
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_addr <= '0;
      left <= '0;
    end else if (start) begin
      beat_addr <= start_addr;
      left <= start_beats;
    end else if (grant) begin
      beat_addr <= {beat_addr[BEAT_ADDR_W-1:PAGE_W] + 1'b1, PAGE_W'(0)};
      left <= left - BEATS_W'(beats);
    end
  end

`ifndef SYNTHESIS
  // Grants only for bursts that remain, never past the boundary
  assert property (@(posedge clk) disable iff (!rst_n) grant |-> !start && left != '0
      && beats != '0 && int'(beats) <= PAGE_BEATS)
  else $error("nbl_dma_burst: grant without a burst to issue");
  assert property (@(posedge clk) disable iff (!rst_n) int'(beats) <= MAX_BURST)
  else $error("nbl_dma_burst: burst longer than MAX_BURST");

  // Power-of-two page
  initial begin
    assert ((PAGE_BEATS & (PAGE_BEATS - 1)) == 0 && PAGE_BEATS > 1)
    else $fatal(1, "nbl_dma_burst: PAGE_BEATS %0d is not a power of two", PAGE_BEATS);
  end
`endif

endmodule

// DMA byte aligner

module nbl_dma_align #(
    parameter  int unsigned DATA_W   = 128,
    localparam int unsigned BYTE_W   = 8,
    localparam int unsigned OFFSET_W = $clog2(DATA_W / BYTE_W)
) (
    input  logic [  DATA_W-1:0] upper,
    input  logic [  DATA_W-1:0] lower,
    input  logic [OFFSET_W-1:0] shift,
    output logic [  DATA_W-1:0] aligned
);

  // Select bytes shift to shift + DATA_W/8 - 1 of the pair
  localparam int unsigned BIT_SHIFT_W = $clog2(BYTE_W);

  assign aligned = DATA_W'({upper, lower} >> {shift, BIT_SHIFT_W'(0)});

endmodule

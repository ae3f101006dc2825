// DMA byte aligner

module nbl_dma_align #(
    parameter  int unsigned DATA_W   = 128,
    localparam int unsigned OFFSET_W = $clog2(DATA_W / 8)
) (
    input  logic [  DATA_W-1:0] upper,
    input  logic [  DATA_W-1:0] lower,
    input  logic [OFFSET_W-1:0] shift,
    output logic [  DATA_W-1:0] aligned
);

  // Select bytes shift to shift + DATA_W/8 - 1 of the pair
  assign aligned = DATA_W'({upper, lower} >> {shift, 3'b000});

endmodule

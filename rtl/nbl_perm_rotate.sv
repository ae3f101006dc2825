// Lane rotator

module nbl_perm_rotate #(
    parameter  int unsigned COUNT    = 8,
    parameter  int unsigned WIDTH    = 8,
    localparam int unsigned AMOUNT_W = (COUNT > 1) ? $clog2(COUNT) : 1
) (
    amount,
    in_data,
    out_data
);

  input logic [AMOUNT_W-1:0] amount;
  input logic [COUNT-1:0][WIDTH-1:0] in_data;
  output logic [COUNT-1:0][WIDTH-1:0] out_data;  // out_data[i] = in_data[(i + amount) mod COUNT]

  // Rotate by powers of two
  for (genvar level = 0; level <= AMOUNT_W; level++) begin : gen_level
    logic [COUNT-1:0][WIDTH-1:0] stage;

    if (level == 0) begin : gen_input
      assign stage = in_data;
    end else begin : gen_rotate
      for (genvar i = 0; i < COUNT; i++) begin : gen_item
        assign stage[i] = amount[level-1]
            ? gen_level[level-1].stage[(i+(1<<(level-1)))%COUNT] : gen_level[level-1].stage[i];
      end
    end
  end

  assign out_data = gen_level[AMOUNT_W].stage;

`ifndef SYNTHESIS
  // Power-of-two lane count
  initial begin
    assert ((COUNT & (COUNT - 1)) == 0)
    else $fatal(1, "nbl_perm_rotate: COUNT %0d is not a power of two", COUNT);
  end
`endif

endmodule

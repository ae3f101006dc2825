// Count of set bits as a balanced adder tree

module nbl_vnu_count #(
    parameter int unsigned WIDTH   = 64,
    parameter int unsigned COUNT_W = $clog2(WIDTH + 1)
) (
    input  logic [  WIDTH-1:0] bits,
    output logic [COUNT_W-1:0] count
);

  localparam int unsigned LEVELS = $clog2(WIDTH);
  localparam int unsigned SPAN = 1 << LEVELS;

  logic [SPAN-1:0][COUNT_W-1:0] leaf;

  for (genvar n = 0; n < SPAN; n++) begin : gen_leaf
    if (n < WIDTH) begin : gen_bit
      assign leaf[n] = COUNT_W'(bits[n]);
    end else begin : gen_pad
      assign leaf[n] = '0;
    end
  end

  // Add pairs level by level
  for (genvar l = 1; l <= LEVELS; l++) begin : gen_level
    logic [(SPAN>>l)-1:0][COUNT_W-1:0] partial;
    for (genvar n = 0; n < (SPAN >> l); n++) begin : gen_node
      if (l == 1) begin : gen_pair
        assign partial[n] = leaf[2*n] + leaf[2*n+1];
      end else begin : gen_add
        assign partial[n] = gen_level[l-1].partial[2*n] + gen_level[l-1].partial[2*n+1];
      end
    end
  end

  assign count = gen_level[LEVELS].partial[0];

`ifndef SYNTHESIS
  // Count matches the set bits
  always_comb begin
    assert (count == COUNT_W'($countones(bits)))
    else $error("nbl_vnu_count: count wrong");
  end
`endif

endmodule

// Lowest set bit as a balanced tree

module nbl_vnu_lowest #(
    parameter  int unsigned WIDTH   = 64,
    localparam int unsigned INDEX_W = (WIDTH > 1) ? $clog2(WIDTH) : 1
) (
    input  logic [  WIDTH-1:0] bits,
    output logic               found,
    output logic [INDEX_W-1:0] index
);

  localparam int unsigned LEVELS = $clog2(WIDTH);
  localparam int unsigned SPAN = 1 << LEVELS;

  logic [SPAN-1:0] leaf;

  // Pad the input to a power of two
  for (genvar n = 0; n < SPAN; n++) begin : gen_leaf
    if (n < WIDTH) begin : gen_bit
      assign leaf[n] = bits[n];
    end else begin : gen_pad
      assign leaf[n] = 1'b0;
    end
  end

  // Merge pairs, preferring the lower half
  for (genvar l = 1; l <= LEVELS; l++) begin : gen_level
    logic [(SPAN>>l)-1:0] any;
    logic [(SPAN>>l)-1:0][INDEX_W-1:0] position;
    for (genvar n = 0; n < (SPAN >> l); n++) begin : gen_node
      if (l == 1) begin : gen_pair
        assign any[n] = leaf[2*n] || leaf[2*n+1];
        assign position[n] = leaf[2*n] ? INDEX_W'(0) : INDEX_W'(1);
      end else begin : gen_merge
        assign any[n] = gen_level[l-1].any[2*n] || gen_level[l-1].any[2*n+1];
        assign position[n] = gen_level[l-1].any[2*n] ? gen_level[l-1].position[2*n]
            : (gen_level[l-1].position[2*n+1] | INDEX_W'(1 << (l - 1)));
      end
    end
  end

  assign found = gen_level[LEVELS].any[0];
  assign index = gen_level[LEVELS].position[0];

`ifndef SYNTHESIS
  // Lowest set bit found
  always_comb begin
    assert (found == (bits != '0))
    else $error("nbl_vnu_lowest: found flag wrong");
    assert (!found || (bits[index] && (bits & ((WIDTH'(1) << index) - 1'b1)) == '0))
    else $error("nbl_vnu_lowest: index is not the lowest set bit");
  end
`endif

endmodule

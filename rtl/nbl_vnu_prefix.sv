// Sum of the values below each position

module nbl_vnu_prefix #(
    parameter int unsigned COUNT   = 16,
    parameter int unsigned VALUE_W = 1,
    parameter int unsigned SUM_W   = 5
) (
    input  logic [COUNT-1:0][VALUE_W-1:0] values,
    output logic [COUNT-1:0][  SUM_W-1:0] below,
    output logic [SUM_W-1:0]              total
);

  localparam int unsigned LEVELS = $clog2(COUNT);
  localparam int unsigned SPAN = 1 << LEVELS;

  logic [SPAN-1:0][SUM_W-1:0] leaf;

  for (genvar n = 0; n < SPAN; n++) begin : gen_leaf
    if (n < COUNT) begin : gen_value
      assign leaf[n] = SUM_W'(values[n]);
    end else begin : gen_pad
      assign leaf[n] = '0;
    end
  end

  // Add the total of each lower half into its upper half
  for (genvar l = 0; l < LEVELS; l++) begin : gen_level
    logic [SPAN-1:0][SUM_W-1:0] source;
    logic [SPAN-1:0][SUM_W-1:0] partial;
    if (l == 0) begin : gen_from_leaf
      assign source = leaf;
    end else begin : gen_from_level
      assign source = gen_level[l-1].partial;
    end
    for (genvar n = 0; n < SPAN; n++) begin : gen_node
      if (((n >> l) & 1) == 1) begin : gen_add
        assign partial[n] = source[n] + source[((n>>l)<<l)-1];
      end else begin : gen_keep
        assign partial[n] = source[n];
      end
    end
  end

  // Shift the inclusive sums up by one
  assign below[0] = '0;
  for (genvar n = 1; n < COUNT; n++) begin : gen_out
    assign below[n] = gen_level[LEVELS-1].partial[n-1];
  end

  assign total = gen_level[LEVELS-1].partial[COUNT-1];

`ifndef SYNTHESIS
  // Sums step by each value
  always_comb begin
    for (int unsigned n = 0; n + 1 < COUNT; n++) begin
      assert (below[n+1] == below[n] + SUM_W'(values[n]))
      else $error("nbl_vnu_prefix: sum below %0d wrong", n + 1);
    end
    assert (total == below[COUNT-1] + SUM_W'(values[COUNT-1]))
    else $error("nbl_vnu_prefix: total wrong");
  end
`endif

endmodule

// Population count tree

module nbl_perm_count #(
    parameter int unsigned WIDTH   = 63,
    parameter int unsigned COUNT_W = $clog2(WIDTH + 1)
) (
    bits,
    count
);

  localparam int unsigned LEVELS = (WIDTH > 1) ? $clog2(WIDTH) : 1;
  localparam int unsigned LEAVES = 1 << LEVELS;

  input logic [WIDTH-1:0] bits;
  output logic [COUNT_W-1:0] count;  // modulo 2^COUNT_W

  logic [LEAVES-1:0] padded;

  // Pad to a power of two
  assign padded = LEAVES'(bits);

  // Add pairs level by level
  for (genvar level = 1; level <= LEVELS; level++) begin : gen_level
    localparam int unsigned NODES = LEAVES >> level;
    localparam int unsigned SUM_W = (level + 1 < COUNT_W) ? level + 1 : COUNT_W;
    logic [NODES-1:0][SUM_W-1:0] total;

    for (genvar node = 0; node < NODES; node++) begin : gen_node
      if (level == 1) begin : gen_leaf
        assign total[node] = SUM_W'(padded[2*node]) + SUM_W'(padded[2*node+1]);
      end else begin : gen_inner
        assign total[node] = SUM_W'(gen_level[level-1].total[2*node])
            + SUM_W'(gen_level[level-1].total[2*node+1]);
      end
    end
  end

  assign count = COUNT_W'(gen_level[LEVELS].total[0]);

endmodule

// Minimum of many values

module nbl_vnu_min #(
    parameter  int unsigned COUNT   = 16,
    parameter  int unsigned WIDTH   = 7,
    parameter  int unsigned GROUP   = 2,
    parameter  bit          INDEXED = 1'b1,
    localparam int unsigned INDEX_W = (COUNT > 1) ? $clog2(COUNT) : 1
) (
    input  logic [  COUNT-1:0][WIDTH-1:0] values,
    input  logic [  COUNT-1:0]            enable,
    output logic [  WIDTH-1:0]            minimum,
    output logic [INDEX_W-1:0]            index
);

  localparam int unsigned NODE_W = WIDTH + INDEX_W;

  // Number of values left after a number of levels
  function automatic int unsigned left_after(int unsigned levels);
    int unsigned left = COUNT;
    for (int unsigned l = 0; l < levels; l++) left = (left + GROUP - 1) / GROUP;
    return left;
  endfunction

  function automatic int unsigned level_count();
    int unsigned levels = 0;
    while (left_after(levels) > 1) levels++;
    return levels;
  endfunction

  localparam int unsigned LEVELS = level_count();

  // A node is a value with its index below it
  logic [COUNT-1:0][NODE_W-1:0] leaf;

  // Read disabled values as the largest value; without INDEXED the index stays 0 and costs nothing
  for (genvar n = 0; n < COUNT; n++) begin : gen_leaf
    assign leaf[n] = {enable[n] ? values[n] : {WIDTH{1'b1}}, INDEXED ? INDEX_W'(n) : INDEX_W'(0)};
  end

  // Reduce each group by comparing every pair
  for (genvar l = 1; l <= LEVELS; l++) begin : gen_level
    localparam int unsigned INPUTS = left_after(l - 1);
    localparam int unsigned OUTPUTS = left_after(l);
    logic [ INPUTS-1:0][NODE_W-1:0] source;
    logic [OUTPUTS-1:0][NODE_W-1:0] result;

    if (l == 1) begin : gen_from_leaf
      assign source = leaf;
    end else begin : gen_from_level
      assign source = gen_level[l-1].result;
    end

    for (genvar g = 0; g < OUTPUTS; g++) begin : gen_group
      localparam int unsigned MEMBERS = (INPUTS - g * GROUP < GROUP) ? INPUTS - g * GROUP : GROUP;
      logic [MEMBERS-1:0] wins;

      // Keep the lowest index among equal values
      always_comb begin
        for (int unsigned i = 0; i < MEMBERS; i++) begin
          wins[i] = 1'b1;
          for (int unsigned j = 0; j < MEMBERS; j++) begin
            if (j < i && !(source[g*GROUP+i][INDEX_W+:WIDTH] < source[g*GROUP+j][INDEX_W+:WIDTH]))
              wins[i] = 1'b0;
            if (j > i && !(source[g*GROUP+i][INDEX_W+:WIDTH] <= source[g*GROUP+j][INDEX_W+:WIDTH]))
              wins[i] = 1'b0;
          end
        end
        result[g] = '0;
        for (int unsigned i = 0; i < MEMBERS; i++) begin
          if (wins[i]) result[g] = result[g] | source[g*GROUP+i];
        end
      end
    end
  end

  if (LEVELS == 0) begin : gen_single
    assign {minimum, index} = leaf[0];
  end else begin : gen_tree
    assign {minimum, index} = gen_level[LEVELS].result[0];
  end

`ifndef SYNTHESIS
  // Minimum of the enabled values at its lowest index, the largest value when none is enabled
  always_comb begin
    logic reached;
    reached = (enable == '0) && (minimum == '1);
    for (int unsigned n = 0; n < COUNT; n++) begin
      assert (!enable[n] || minimum <= values[n])
      else $error("nbl_vnu_min: minimum above value %0d", n);
      assert (!INDEXED || !enable[n] || minimum != values[n] || INDEX_W'(n) >= index)
      else $error("nbl_vnu_min: index %0d is not the lowest at the minimum", index);
      if (enable[n] && minimum == values[n]) reached = 1'b1;
    end
    assert (reached)
    else $error("nbl_vnu_min: minimum is none of the values");
  end
`endif

endmodule

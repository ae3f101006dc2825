// Winners of groups of four by key

module nbl_vnu_winners #(
    parameter  int unsigned COUNT   = 128,
    parameter  int unsigned NODE_W  = 16,
    parameter  int unsigned KEY_W   = 8,
    parameter  int unsigned LEVELS  = 2,
    localparam int unsigned GROUP   = 4,
    localparam int unsigned SPAN    = GROUP ** LEVELS,
    localparam int unsigned OUTPUTS = (COUNT + SPAN - 1) / SPAN
) (
    input  logic [  COUNT-1:0][NODE_W-1:0] nodes,
    output logic [OUTPUTS-1:0][NODE_W-1:0] winners
);

  function automatic int unsigned left_after(int unsigned levels);
    int unsigned left = COUNT;
    for (int unsigned l = 0; l < levels; l++) left = (left + GROUP - 1) / GROUP;
    return left;
  endfunction

  // Compare every pair of a group, keeping the first of equal keys, level by level
  for (genvar l = 1; l <= LEVELS; l++) begin : gen_level
    localparam int unsigned INPUTS = left_after(l - 1);
    localparam int unsigned RESULTS = left_after(l);
    logic [ INPUTS-1:0][NODE_W-1:0] source;
    logic [RESULTS-1:0][NODE_W-1:0] result;

    if (l == 1) begin : gen_from_nodes
      assign source = nodes;
    end else begin : gen_from_level
      assign source = gen_level[l-1].result;
    end

    for (genvar g = 0; g < RESULTS; g++) begin : gen_group
      localparam int unsigned MEMBERS = (INPUTS - g * GROUP < GROUP) ? INPUTS - g * GROUP : GROUP;
      logic [MEMBERS-1:0] wins;

      always_comb begin
        for (int unsigned i = 0; i < MEMBERS; i++) begin
          wins[i] = 1'b1;
          for (int unsigned j = 0; j < MEMBERS; j++) begin
            if (j < i && !(source[g*GROUP+i][NODE_W-1-:KEY_W] < source[g*GROUP+j][NODE_W-1-:KEY_W]))
              wins[i] = 1'b0;
            if (j > i && !(source[g*GROUP+i][NODE_W-1-:KEY_W] <= source[g*GROUP+j][NODE_W-1-:KEY_W]))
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

  assign winners = gen_level[LEVELS].result;

`ifndef SYNTHESIS
  // Each winner holds the lowest key of its span
  for (genvar w = 0; w < OUTPUTS; w++) begin : gen_check
    always_comb begin
      for (int unsigned n = w * SPAN; n < COUNT && n < (w + 1) * SPAN; n++) begin
        assert (winners[w][NODE_W-1-:KEY_W] <= nodes[n][NODE_W-1-:KEY_W])
        else $error("nbl_vnu_winners: winner %0d above node %0d", w, n);
      end
    end
  end
`endif

endmodule

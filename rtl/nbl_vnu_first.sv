// First candidate in rotated priority order

module nbl_vnu_first #(
    parameter nbl_pkg::cfg_t CFG = nbl_pkg::CFG_DEFAULT
) (
    input  logic [(1<<CFG.GF_PMAX)-1:0] candidates,
    input  logic [     CFG.GF_PMAX-1:0] rotate,
    output logic                        found,
    output logic [     CFG.GF_PMAX-1:0] index
);

  localparam int unsigned P = CFG.GF_PMAX;
  localparam int unsigned Q = 1 << P;

  logic [Q-1:0] upper;
  logic upper_found;
  logic [P-1:0] upper_index;
  logic lower_found;
  logic [P-1:0] lower_index;

  // Mark the indices that follow the rotation point
  always_comb begin
    for (int unsigned x = 0; x < Q; x++) begin
      upper[x] = candidates[x] && (P'(x) > rotate);
    end
  end

  nbl_vnu_lowest #(
      .WIDTH(Q)
  ) u_upper (
      .bits (upper),
      .found(upper_found),
      .index(upper_index)
  );

  nbl_vnu_lowest #(
      .WIDTH(Q)
  ) u_lower (
      .bits (candidates),
      .found(lower_found),
      .index(lower_index)
  );

  // Take index 0, then the indices above the rotation point, then the rest
  always_comb begin
    found = lower_found;
    if (candidates[0]) index = '0;
    else if (upper_found) index = upper_index;
    else index = lower_index;
  end

`ifndef SYNTHESIS
  // Found index is a candidate
  always_comb begin
    assert (!found || candidates[index])
    else $error("nbl_vnu_first: index is not a candidate");
  end
`endif

endmodule

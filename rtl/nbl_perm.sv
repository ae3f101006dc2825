// Circulant rotator and coefficient multiply

module nbl_perm #(
    parameter nbl_pkg::cfg_t CFG = nbl_pkg::CFG_DEFAULT,
    parameter int unsigned SIDE_W = 1,
    localparam int unsigned RD_LAT = 2,  // rd_valid to rd_out_valid
    localparam int unsigned WR_LAT = 2  // wr_valid to wr_out_valid
) (
    clk,
    rst_n,
    field_p,
    rd_valid,
    rd_run1,
    rd_run2,
    rd_rot1,
    rd_rot2,
    rd_split,
    rd_exponent,
    rd_side,
    rd_out_valid,
    rd_lane,
    rd_out_side,
    wr_valid,
    wr_lane,
    wr_rot1,
    wr_rot2,
    wr_split,
    wr_exponent,
    wr_side,
    wr_out_valid,
    wr_run1,
    wr_run2,
    wr_out_side
);

  localparam int unsigned P = CFG.GF_PMAX;
  localparam int unsigned Q = 1 << P;
  localparam int unsigned NM = CFG.NM;
  localparam int unsigned LANES = CFG.LANES;
  /* verilator lint_off UNUSEDPARAM */
  `include "nbl_types.svh"
  /* verilator lint_on UNUSEDPARAM */

  localparam int unsigned VEC_W = $bits(vec_t);

  input logic clk;
  input logic rst_n;
  input logic [nbl_pkg::FIELD_W-1:0] field_p;

  input logic rd_valid;
  input vec_t [LANES-1:0] rd_run1;
  input vec_t [LANES-1:0] rd_run2;
  input logic [LANE_W-1:0] rd_rot1;
  input logic [LANE_W-1:0] rd_rot2;
  input logic [LANE_W:0] rd_split;
  input logic [P-1:0] rd_exponent;
  input logic [SIDE_W-1:0] rd_side;
  output logic rd_out_valid;
  output vec_t [LANES-1:0] rd_lane;
  output logic [SIDE_W-1:0] rd_out_side;

  input logic wr_valid;
  input vec_t [LANES-1:0] wr_lane;
  input logic [LANE_W-1:0] wr_rot1;
  input logic [LANE_W-1:0] wr_rot2;
  input logic [LANE_W:0] wr_split;
  input logic [P-1:0] wr_exponent;
  input logic [SIDE_W-1:0] wr_side;
  output logic wr_out_valid;
  output vec_t [LANES-1:0] wr_run1;
  output vec_t [LANES-1:0] wr_run2;
  output logic [SIDE_W-1:0] wr_out_side;

  logic [LANE_W-1:0] rd_run2_amount;
  logic [LANES-1:0][VEC_W-1:0] rd_run1_lanes;
  logic [LANES-1:0][VEC_W-1:0] rd_run2_lanes;
  vec_t [LANES-1:0] rd_vec;
  logic [nbl_pkg::FIELD_W-1:0] perm_field;
  logic [RD_LAT-1:0] rd_valid_q;
  logic [RD_LAT-1:0][SIDE_W-1:0] rd_side_q;

  logic [P-1:0] order;
  logic [P-1:0] wr_inverse;
  vec_t [LANES-1:0] wr_product;
  logic [WR_LAT-1:0][LANE_W-1:0] wr_run1_amount_q;
  logic [WR_LAT-1:0][LANE_W-1:0] wr_run2_amount_q;
  logic [WR_LAT-1:0] wr_valid_q;
  logic [WR_LAT-1:0][SIDE_W-1:0] wr_side_q;

  // Rotate both runs from bank order to lane order
  assign rd_run2_amount = rd_rot2 - rd_split[LANE_W-1:0];

  nbl_perm_rotate #(
      .COUNT(LANES),
      .WIDTH(VEC_W)
  ) u_rd_rotate1 (
      .amount  (rd_rot1),
      .in_data (rd_run1),
      .out_data(rd_run1_lanes)
  );

  nbl_perm_rotate #(
      .COUNT(LANES),
      .WIDTH(VEC_W)
  ) u_rd_rotate2 (
      .amount  (rd_run2_amount),
      .in_data (rd_run2),
      .out_data(rd_run2_lanes)
  );

  // Take lanes below the split from run 1
  always_comb begin
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      if ((LANE_W + 1)'(lane) < rd_split) rd_vec[lane] = rd_run1_lanes[lane];
      else rd_vec[lane] = rd_run2_lanes[lane];
    end
  end

  // Register the field here, so that no one register drives every lane. nbl_core drives
  // field_p from the input of the field register of nbl_ctrl, so this copy is never behind.
  always_ff @(posedge clk) begin
    perm_field <= field_p;
  end

  // Multiply into the check domain
  for (genvar lane = 0; lane < LANES; lane++) begin : gen_rd_lane
    nbl_perm_mul #(
        .CFG(CFG)
    ) u_mul (
        .clk        (clk),
        .field_p    (perm_field),
        .in_exponent(rd_exponent[P-1:0]),
        .in_vec     (rd_vec[lane]),
        .out_vec    (rd_lane[lane])
    );
  end

  // Track read requests
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) rd_valid_q <= '0;
    else rd_valid_q <= {rd_valid_q[RD_LAT-2:0], rd_valid};
  end

  always_ff @(posedge clk) begin
    rd_side_q <= {rd_side_q[RD_LAT-2:0], rd_side};
  end

  assign rd_out_valid = rd_valid_q[RD_LAT-1];
  assign rd_out_side = rd_side_q[RD_LAT-1];

  // Divide by alpha^e as a multiply by alpha^(q-1-e)
  assign order = P'((nbl_pkg::ORDER_W'(1) << perm_field) - nbl_pkg::ORDER_W'(1));

  // Above GF(64) clear the exponent bits from the all-ones order instead of subtracting, because
  // e < q - 1 never borrows. This takes the carry chain off the longest write path.
  if (P > 6) begin : gen_inverse_mask
    assign wr_inverse = order & ~wr_exponent;
  end else begin : gen_inverse_subtract
    assign wr_inverse = order - wr_exponent;
  end

  for (genvar lane = 0; lane < LANES; lane++) begin : gen_wr_lane
    nbl_perm_mul #(
        .CFG(CFG)
    ) u_mul (
        .clk        (clk),
        .field_p    (perm_field),
        .in_exponent(wr_inverse),
        .in_vec     (wr_lane[lane]),
        .out_vec    (wr_product[lane])
    );
  end

  // Track write requests and their bank rotations
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) wr_valid_q <= '0;
    else wr_valid_q <= {wr_valid_q[WR_LAT-2:0], wr_valid};
  end

  always_ff @(posedge clk) begin
    wr_side_q <= {wr_side_q[WR_LAT-2:0], wr_side};
    wr_run1_amount_q <= {wr_run1_amount_q[WR_LAT-2:0], LANE_W'(0) - wr_rot1};
    wr_run2_amount_q <= {wr_run2_amount_q[WR_LAT-2:0], wr_split[LANE_W-1:0] - wr_rot2};
  end

  assign wr_out_valid = wr_valid_q[WR_LAT-1];
  assign wr_out_side  = wr_side_q[WR_LAT-1];

  // Rotate the products from lane order to bank order of each run. This follows the last
  // register, so wr_run1 and wr_run2 carry log2(LANES) mux levels into the RAM write ports.
  nbl_perm_rotate #(
      .COUNT(LANES),
      .WIDTH(VEC_W)
  ) u_wr_rotate1 (
      .amount  (wr_run1_amount_q[WR_LAT-1]),
      .in_data (wr_product),
      .out_data(wr_run1)
  );

  nbl_perm_rotate #(
      .COUNT(LANES),
      .WIDTH(VEC_W)
  ) u_wr_rotate2 (
      .amount  (wr_run2_amount_q[WR_LAT-1]),
      .in_data (wr_product),
      .out_data(wr_run2)
  );

`ifndef SYNTHESIS
  // Check that a vector is stored correctly for the run-time field
  function automatic logic well_formed(logic [nbl_pkg::FIELD_W-1:0] p, logic [Q-1:0] mask,
                                       logic [DEC_W-1:0] dec);
    int unsigned q;
    int unsigned expected;
    q = 1 << p;
    expected = (q <= NM) ? q : NM;
    return ($countones(mask) == expected) && ((mask >> q) == '0) && (32'(dec) < expected);
  endfunction

  logic [LANES-1:0] rd_formed;
  logic [LANES-1:0] wr_formed;
  logic [RD_LAT-1:0][LANES-1:0] rd_formed_q;
  logic [WR_LAT-1:0][LANES-1:0] wr_formed_q;
  logic [RD_LAT-1:0][nbl_pkg::FIELD_W-1:0] rd_field_q;
  logic [WR_LAT-1:0][nbl_pkg::FIELD_W-1:0] wr_field_q;
  logic [LANES-1:0] rd_out_formed;
  logic [LANES-1:0] wr_out_formed;

  // Follow well-formed inputs through the pipeline
  always_comb begin
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      rd_formed[lane] = well_formed(perm_field, rd_vec[lane].mask, rd_vec[lane].dec);
      wr_formed[lane] = well_formed(perm_field, wr_lane[lane].mask, wr_lane[lane].dec);
      rd_out_formed[lane] =
          well_formed(rd_field_q[RD_LAT-1], rd_lane[lane].mask, rd_lane[lane].dec);
      wr_out_formed[lane] =
          well_formed(wr_field_q[WR_LAT-1], wr_product[lane].mask, wr_product[lane].dec);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_formed_q <= '0;
      wr_formed_q <= '0;
      rd_field_q  <= '0;
      wr_field_q  <= '0;
    end else begin
      rd_formed_q <= {rd_formed_q[RD_LAT-2:0], rd_valid ? rd_formed : '0};
      wr_formed_q <= {wr_formed_q[WR_LAT-2:0], wr_valid ? wr_formed : '0};
      rd_field_q  <= {rd_field_q[RD_LAT-2:0], perm_field};
      wr_field_q  <= {wr_field_q[WR_LAT-2:0], perm_field};
    end
  end

  // Check request fields
  assert property (@(posedge clk) disable iff (!rst_n)
      rd_valid |-> perm_field >= nbl_pkg::FIELD_W'(nbl_pkg::P_GF16) && 32'(perm_field) <= P && rd_exponent < order)
  else $error("nbl_perm: read field %0d or exponent %0d out of range", perm_field, rd_exponent);
  assert property (@(posedge clk) disable iff (!rst_n)
      wr_valid |-> perm_field >= nbl_pkg::FIELD_W'(nbl_pkg::P_GF16) && 32'(perm_field) <= P && wr_exponent < order)
  else $error("nbl_perm: write field %0d or exponent %0d out of range", perm_field, wr_exponent);
  assume property (@(posedge clk) disable iff (!rst_n) rd_valid || wr_valid |-> perm_field == field_p)
  else $error("nbl_perm: request in the cycle after a field change");
  assert property (@(posedge clk) disable iff (!rst_n) rd_valid |-> 32'(rd_split) <= LANES)
  else $error("nbl_perm: read split %0d above LANES", rd_split);
  assert property (@(posedge clk) disable iff (!rst_n) wr_valid |-> 32'(wr_split) <= LANES)
  else $error("nbl_perm: write split %0d above LANES", wr_split);

  // Keep the copy of the field while a request is in either pipeline
  assert property (@(posedge clk) disable iff (!rst_n)
      rd_valid_q != '0 || wr_valid_q != '0 |-> $stable(
      perm_field
  ))
  else $error("nbl_perm: field copy changed to %0d with requests in flight", perm_field);

  // Keep every well-formed vector well formed. Idle lanes carry stale or undefined vectors,
  // so the inputs themselves are not checked.
  assert property (@(posedge clk) disable iff (!rst_n)
      rd_out_valid |-> (rd_formed_q[RD_LAT-1] & ~rd_out_formed) == '0)
  else $error("nbl_perm: read lanes %b lost their stored-vector form", rd_formed_q[RD_LAT-1]);
  assert property (@(posedge clk) disable iff (!rst_n)
      wr_out_valid |-> (wr_formed_q[WR_LAT-1] & ~wr_out_formed) == '0)
  else $error("nbl_perm: write lanes %b lost their stored-vector form", wr_formed_q[WR_LAT-1]);
`endif

endmodule

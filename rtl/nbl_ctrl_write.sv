// Phase-2 write path: inverse permutation, APP runs and edge decisions

module nbl_ctrl_write #(
    parameter nbl_pkg::cfg_t CFG = nbl_pkg::CFG_DEFAULT,
    parameter int unsigned PERM_SIDE_W = 32,
    parameter logic EDGE_WRITE_PARITY = 1'b0
) (
    clk,
    rst_n,
    slot_parity,
    in_valid,
    in_write,
    in_start1,
    in_count1,
    in_start2,
    in_count2,
    in_exponent,
    in_edge_addr,
    in_y_new,
    perm_wr_valid,
    perm_wr_rot1,
    perm_wr_rot2,
    perm_wr_split,
    perm_wr_exponent,
    perm_wr_side,
    perm_wr_out_valid,
    perm_wr_out_side,
    app_wr_valid,
    app_wr_start,
    app_wr_count,
    app_wr_second,
    run2_hold,
    edge_write,
    edge_write_addr,
    edge_write_data,
    idle
);

  localparam int unsigned P = CFG.GF_PMAX;
  localparam int unsigned LANES = CFG.LANES;
  localparam int unsigned LANE_W = (LANES > 1) ? nbl_pkg::clog2(LANES) : 1;
  localparam int unsigned SYM_W = nbl_pkg::SYM_W;
  localparam int unsigned COUNT_W = LANE_W + 1;
  localparam int unsigned EDGE_WORDS = nbl_pkg::EDGES_MAX / LANES;
  localparam int unsigned EDGE_ADDR_W = nbl_pkg::clog2(EDGE_WORDS);
  localparam int unsigned IN_FLIGHT_MAX = 4;
  localparam int unsigned IN_FLIGHT_W = $clog2(IN_FLIGHT_MAX + 1);

  input logic clk;
  input logic rst_n;
  input logic slot_parity;
  input logic in_valid;
  input logic in_write;
  input logic [SYM_W-1:0] in_start1;
  input logic [COUNT_W-1:0] in_count1;
  input logic [SYM_W-1:0] in_start2;
  input logic [COUNT_W-1:0] in_count2;
  input logic [P-1:0] in_exponent;
  input logic [EDGE_ADDR_W-1:0] in_edge_addr;
  input logic [LANES-1:0][P-1:0] in_y_new;
  output logic perm_wr_valid;
  output logic [LANE_W-1:0] perm_wr_rot1;
  output logic [LANE_W-1:0] perm_wr_rot2;
  output logic [COUNT_W-1:0] perm_wr_split;
  output logic [P-1:0] perm_wr_exponent;
  output logic [PERM_SIDE_W-1:0] perm_wr_side;
  input logic perm_wr_out_valid;
  input logic [PERM_SIDE_W-1:0] perm_wr_out_side;
  output logic app_wr_valid;
  output logic [SYM_W-1:0] app_wr_start;
  output logic [COUNT_W-1:0] app_wr_count;
  output logic app_wr_second;
  output logic run2_hold;
  output logic edge_write;
  output logic [EDGE_ADDR_W-1:0] edge_write_addr;
  output logic [LANES-1:0][P-1:0] edge_write_data;
  output logic idle;

  // Sideband of the permutation network, phase flag on top
  typedef struct packed {
    logic phase2;
    logic write;
    logic [SYM_W-1:0] start1;
    logic [COUNT_W-1:0] count1;
    logic [SYM_W-1:0] start2;
    logic [COUNT_W-1:0] count2;
  } side_t;

  side_t side_in;
  side_t side_out;
  logic second_valid;
  logic [SYM_W-1:0] second_start;
  logic [COUNT_W-1:0] second_count;
  logic [IN_FLIGHT_W-1:0] in_flight;
  logic edge_pending;
  logic single;

  // Send the new vectors through the inverse permutation
  always_comb begin
    side_in.phase2 = 1'b1;
    side_in.write  = in_write;
    side_in.start1 = in_start1;
    side_in.count1 = in_count1;
    side_in.start2 = in_start2;
    side_in.count2 = in_count2;
  end

  assign perm_wr_valid = in_valid;
  assign perm_wr_rot1 = in_start1[LANE_W-1:0];
  assign perm_wr_rot2 = in_start2[LANE_W-1:0];
  assign perm_wr_split = in_count1;
  assign perm_wr_exponent = in_exponent;
  assign perm_wr_side = PERM_SIDE_W'(side_in);
  assign side_out = side_t'(perm_wr_out_side);

  // Hold the new edge decisions for a cycle when the edge RAM is free
  assign edge_write = edge_pending && (slot_parity == EDGE_WRITE_PARITY);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      edge_pending <= 1'b0;
    end else if (in_valid && in_write) begin
      edge_pending <= 1'b1;
    end else if (edge_write) begin
      edge_pending <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (in_valid) begin
      edge_write_addr <= in_edge_addr;
      edge_write_data <= in_y_new;
    end
  end

  // Write run 1 as it leaves the permutation and run 2 one cycle later
  always_comb begin
    app_wr_valid  = 1'b0;
    app_wr_start  = side_out.start1;
    app_wr_count  = side_out.count1;
    app_wr_second = 1'b0;
    if (second_valid) begin
      app_wr_valid  = 1'b1;
      app_wr_start  = second_start;
      app_wr_count  = second_count;
      app_wr_second = 1'b1;
    end else if (perm_wr_out_valid) begin
      app_wr_valid = side_out.write;
    end
  end

  assign run2_hold = perm_wr_out_valid;
  assign single = !(side_out.write && (side_out.count2 != '0));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      second_valid <= 1'b0;
      second_start <= '0;
      second_count <= '0;
    end else begin
      second_valid <= perm_wr_out_valid && !single;
      second_start <= side_out.start2;
      second_count <= side_out.count2;
    end
  end

  // Count vectors between the VNU and their last APP write
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) in_flight <= '0;
    else
      in_flight <= in_flight + IN_FLIGHT_W'(in_valid) - IN_FLIGHT_W'(perm_wr_out_valid && single)
          - IN_FLIGHT_W'(second_valid);
  end

  assign idle = (in_flight == '0) && !second_valid && !edge_pending;

`ifndef SYNTHESIS
  // Keep one vector per slot on the write path
  assert property (@(posedge clk) disable iff (!rst_n) !(perm_wr_out_valid && second_valid))
  else $error("nbl_ctrl_write: permutation output met a second-run write");
  assert property (@(posedge clk) disable iff (!rst_n) !(in_valid && edge_pending && !edge_write))
  else $error("nbl_ctrl_write: edge decisions overrun before their write");
  assert property (@(posedge clk) disable iff (!rst_n) perm_wr_out_valid |-> side_out.phase2);
  assert property (@(posedge clk) disable iff (!rst_n) 32'(in_flight) <= IN_FLIGHT_MAX);
`endif

endmodule

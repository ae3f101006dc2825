// Check-node unit

module nbl_cnu #(
    parameter nbl_pkg::cfg_t CFG = nbl_pkg::CFG_DEFAULT
) (
    clk,
    rst_n,
    field_p,
    flush,
    in_valid,
    in_ready,
    in_u,
    in_y,
    in_edge,
    in_last,
    out_valid,
    out_ready,
    out_state
);

  localparam int unsigned P = CFG.GF_PMAX;
  localparam int unsigned Q = 1 << P;
  localparam int unsigned NM = CFG.NM;
  localparam int unsigned LANES = CFG.LANES;
  /* verilator lint_off UNUSEDPARAM */
  `include "nbl_types.svh"
  /* verilator lint_on UNUSEDPARAM */

  localparam int unsigned LLR_W = nbl_pkg::LLR_W;
  localparam int unsigned EDGE_W = nbl_pkg::EDGE_W;
  localparam int unsigned GROUP_N = NM / 4;
  localparam int unsigned LOW_SIZE = 1 << (P / 2);
  localparam int unsigned HIGH_SIZE = 1 << (P - P / 2);
  localparam int unsigned PENDING_MAX = 2;
  localparam int unsigned PENDING_W = $clog2(PENDING_MAX + 1);

  input logic clk;
  input logic rst_n;
  input logic [nbl_pkg::FIELD_W-1:0] field_p;
  input logic flush;
  input logic in_valid;
  output logic in_ready;
  input vec_t in_u;
  input logic [P-1:0] in_y;
  input logic [EDGE_W-1:0] in_edge;
  input logic in_last;
  output logic out_valid;
  input logic out_ready;
  output state_t out_state;

  // Extractor to trellis
  logic [nbl_pkg::FIELD_W-1:0] lane_field;
  logic extract_ready;
  logic dev_valid;
  logic [GROUP_N-1:0][LOW_SIZE-1:0] dev_low_hot;
  logic [GROUP_N-1:0][HIGH_SIZE-1:0] dev_high_hot;
  logic [GROUP_N-1:0][LLR_W-1:0] dev_llr;
  logic [EDGE_W-1:0] dev_edge;
  logic [P-1:0] dev_y_poly;
  logic dev_first;
  logic dev_row_end;

  // Trellis to basis constructor
  logic row_valid;
  logic row_ready;
  logic [Q-1:1][LLR_W-1:0] row_min1;
  logic [Q-1:1][LLR_W-1:0] row_min2;
  logic [Q-1:1][EDGE_W-1:0] row_edge;
  logic [P-1:0] row_syndrome;

  // Rows accepted but not yet handed to the basis constructor
  logic [PENDING_W-1:0] pending;
  logic row_gate;
  logic accept;
  logic transfer;

  // Admit a vector only when its row can reach the basis constructor in time
  assign row_gate = (pending == '0) || (pending == PENDING_W'(PENDING_MAX - 1) && row_ready);
  assign in_ready = extract_ready && row_gate && !flush;
  assign accept   = in_valid && in_ready;
  assign transfer = row_valid && row_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) pending <= '0;
    else if (flush) pending <= '0;
    else pending <= pending + PENDING_W'(accept && in_last) - PENDING_W'(transfer);
  end

  // Register the field here, so that no one register drives every lane. nbl_core drives
  // field_p from the input of the field register of nbl_ctrl, so this copy is never behind.
  always_ff @(posedge clk) begin
    lane_field <= field_p;
  end

  // Extract deviations
  nbl_cnu_extract #(
      .CFG(CFG)
  ) u_extract (
      .clk         (clk),
      .rst_n       (rst_n),
      .field_p     (lane_field),
      .flush       (flush),
      .in_valid    (in_valid && row_gate && !flush),
      .in_ready    (extract_ready),
      .in_u        (in_u),
      .in_y        (in_y),
      .in_edge     (in_edge),
      .in_last     (in_last),
      .dev_valid   (dev_valid),
      .dev_low_hot (dev_low_hot),
      .dev_high_hot(dev_high_hot),
      .dev_llr     (dev_llr),
      .dev_edge    (dev_edge),
      .dev_y_poly  (dev_y_poly),
      .dev_first   (dev_first),
      .dev_row_end (dev_row_end)
  );

  // Accumulate the trellis
  nbl_cnu_trellis #(
      .CFG(CFG)
  ) u_trellis (
      .clk         (clk),
      .rst_n       (rst_n),
      .flush       (flush),
      .dev_valid   (dev_valid),
      .dev_low_hot (dev_low_hot),
      .dev_high_hot(dev_high_hot),
      .dev_llr     (dev_llr),
      .dev_edge    (dev_edge),
      .dev_y_poly  (dev_y_poly),
      .dev_first   (dev_first),
      .dev_row_end (dev_row_end),
      .out_valid   (row_valid),
      .out_ready   (row_ready),
      .out_min1    (row_min1),
      .out_min2    (row_min2),
      .out_edge    (row_edge),
      .out_syndrome(row_syndrome)
  );

  // Build the minimum basis
  nbl_basis #(
      .CFG(CFG)
  ) u_basis (
      .clk        (clk),
      .rst_n      (rst_n),
      .field_p    (lane_field),
      .flush      (flush),
      .in_valid   (row_valid),
      .in_ready   (row_ready),
      .in_min1    (row_min1),
      .in_min2    (row_min2),
      .in_edge    (row_edge),
      .in_syndrome(row_syndrome),
      .out_valid  (out_valid),
      .out_ready  (out_ready),
      .out_state  (out_state)
  );

`ifndef SYNTHESIS
  // Input handshake held while stalled
  assert property (@(posedge clk) disable iff (!rst_n) in_valid && !in_ready && !flush |=> in_valid)
  else $error("nbl_cnu: in_valid dropped while stalled");

  // Output handshake held while stalled
  assert property (@(posedge clk) disable iff (!rst_n)
      out_valid && !out_ready && !flush |=> out_valid && $stable(
      out_state
  ))
  else $error("nbl_cnu: output changed while stalled");

  assume property (@(posedge clk) disable iff (!rst_n) in_valid |-> lane_field == field_p)
  else $error("nbl_cnu: row in the cycle after a field change");

  // Mark a row whose first vectors have entered and whose last has not
  logic row_open;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) row_open <= 1'b0;
    else if (flush) row_open <= 1'b0;
    else if (accept) row_open <= !in_last;
  end

  // Keep the copy of the field while the unit holds a row, from its first vector to its state
  assert property (@(posedge clk) disable iff (!rst_n)
      row_open || !extract_ready || dev_valid || pending != '0 || !row_ready || out_valid
      |-> $stable(
      lane_field
  ))
  else $error("nbl_cnu: field copy changed to %0d while a row is held", lane_field);

  // At most two rows between input and basis constructor
  assert property (@(posedge clk) disable iff (!rst_n) pending <= PENDING_W'(PENDING_MAX))
  else $error("nbl_cnu: pending row count overflow");

  // Output state invariants
  assert property (@(posedge clk) disable iff (!rst_n)
      out_valid |-> 32'(out_state.rank) <= 32'(lane_field))
  else $error("nbl_cnu: rank above p");
  for (genvar k = 0; k < P; k++) begin : gen_state
    assert property (@(posedge clk) disable iff (!rst_n)
        out_valid && 32'(k) < 32'(out_state.rank) |-> out_state.min1[k] <= out_state.min2[k])
    else $error("nbl_cnu: min1 above min2 at element %0d", k);
    if (k > 0) begin : gen_sorted
      assert property (@(posedge clk) disable iff (!rst_n)
          out_valid && 32'(k) < 32'(out_state.rank) |-> out_state.min1[k-1] <= out_state.min1[k])
      else $error("nbl_cnu: min1 not sorted at element %0d", k);
    end
    assert property (@(posedge clk) disable iff (!rst_n)
        out_valid && 32'(k) >= 32'(out_state.rank) |-> out_state.min1[k] == '0
        && out_state.min2[k] == '0 && out_state.edge_pos[k] == '0)
    else $error("nbl_cnu: element %0d above the rank not zero", k);
    assert property (@(posedge clk) disable iff (!rst_n)
        out_valid && 32'(k) >= 32'(lane_field) |-> out_state.coord[k] == '0)
    else $error("nbl_cnu: coordinate row %0d above p not zero", k);
  end
`endif

endmodule

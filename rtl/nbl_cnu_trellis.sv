// Check-node trellis table

module nbl_cnu_trellis #(
    parameter nbl_pkg::cfg_t CFG = nbl_pkg::CFG_DEFAULT
) (
    clk,
    rst_n,
    flush,
    dev_valid,
    dev_low_hot,
    dev_high_hot,
    dev_llr,
    dev_edge,
    dev_y_poly,
    dev_first,
    dev_row_end,
    out_valid,
    out_ready,
    out_min1,
    out_min2,
    out_edge,
    out_syndrome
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
  localparam logic [LLR_W-1:0] SAT = LLR_W'(nbl_pkg::SAT);
  localparam int unsigned SPLIT = P / 2;
  localparam int unsigned LOW_SIZE = 1 << SPLIT;
  localparam int unsigned HIGH_SIZE = 1 << (P - SPLIT);

  input logic clk;
  input logic rst_n;
  input logic flush;
  input logic dev_valid;
  input logic [GROUP_N-1:0][LOW_SIZE-1:0] dev_low_hot;
  input logic [GROUP_N-1:0][HIGH_SIZE-1:0] dev_high_hot;
  input logic [GROUP_N-1:0][LLR_W-1:0] dev_llr;
  input logic [EDGE_W-1:0] dev_edge;
  input logic [P-1:0] dev_y_poly;
  input logic dev_first;
  input logic dev_row_end;
  output logic out_valid;
  input logic out_ready;
  output logic [Q-1:1][LLR_W-1:0] out_min1;
  output logic [Q-1:1][LLR_W-1:0] out_min2;
  output logic [Q-1:1][EDGE_W-1:0] out_edge;
  output logic [P-1:0] out_syndrome;

  logic [Q-1:1] filled;
  logic [Q-1:1] hits;
  logic [Q-1:1][LLR_W-1:0] stored_min1;
  logic [Q-1:1][LLR_W-1:0] stored_min2;
  logic [Q-1:1][EDGE_W-1:0] stored_edge;
  logic [Q-1:1] current;
  logic [Q-1:1][LLR_W-1:0] next_min1;
  logic [Q-1:1][LLR_W-1:0] next_min2;
  logic [Q-1:1][EDGE_W-1:0] next_edge;
  logic [P-1:0] next_syndrome;
  logic [P-1:0] syndrome;
  logic row_done;
  logic transfer;

  // Read untouched entries as empty, so clearing the table needs only the fill flags
  always_comb begin
    for (int unsigned d = 1; d < Q; d++) begin
      out_min1[d] = filled[d] ? stored_min1[d] : SAT;
      out_min2[d] = filled[d] ? stored_min2[d] : SAT;
      out_edge[d] = filled[d] ? stored_edge[d] : '0;
    end
  end

  // Offer the finished row to the basis constructor from the registered table
  assign out_valid = row_done;
  assign out_syndrome = syndrome;
  assign transfer = row_done && out_ready;

  // Start the next row from an empty table in the cycle the finished row leaves
  assign current = transfer ? '0 : filled;

  // Apply the deviations of one group
  always_comb begin
    for (int unsigned d = 1; d < Q; d++) begin
      logic hit;
      logic [LLR_W-1:0] llr;
      logic [LLR_W-1:0] old_min1;
      logic [LLR_W-1:0] old_min2;
      hit = 1'b0;
      llr = '0;
      for (int unsigned s = 0; s < GROUP_N; s++) begin
        if (dev_low_hot[s][d%LOW_SIZE] && dev_high_hot[s][d/LOW_SIZE]) begin
          hit = 1'b1;
          llr = llr | dev_llr[s];
        end
      end
      old_min1 = current[d] ? stored_min1[d] : SAT;
      old_min2 = current[d] ? stored_min2[d] : SAT;
      hits[d] = hit;
      next_min1[d] = old_min1;
      next_min2[d] = old_min2;
      next_edge[d] = current[d] ? stored_edge[d] : '0;
      if (hit && llr < old_min1) begin
        next_min1[d] = llr;
        next_min2[d] = old_min1;
        next_edge[d] = dev_edge;
      end else if (hit && llr < old_min2) begin
        next_min2[d] = llr;
      end
    end
  end

  // Fold the decision into the syndrome once per vector
  assign next_syndrome = ((dev_valid && dev_first) ? dev_y_poly : '0) ^ (transfer ? '0 : syndrome);

  // Mark finished rows, a one-edge row may finish as the previous one leaves
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      filled   <= '0;
      syndrome <= '0;
      row_done <= 1'b0;
    end else if (flush) begin
      filled   <= '0;
      syndrome <= '0;
      row_done <= 1'b0;
    end else begin
      filled   <= current | hits;
      syndrome <= next_syndrome;
      if (dev_valid && dev_row_end) row_done <= 1'b1;
      else if (transfer) row_done <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    stored_min1 <= next_min1;
    stored_min2 <= next_min2;
    stored_edge <= next_edge;
  end

`ifndef SYNTHESIS
  // Deviations arrive only with a valid group
  assert property (@(posedge clk) disable iff (!rst_n) !dev_valid |-> dev_low_hot == '0)
  else $error("nbl_cnu_trellis: deviation outside a valid group");

  // Nothing arrives while a finished row waits, except in the cycle it leaves
  assert property (@(posedge clk) disable iff (!rst_n) row_done && !transfer |-> !dev_valid)
  else $error("nbl_cnu_trellis: deviation arrived while a finished row waits");

  // Offered row stays offered
  assert property (@(posedge clk) disable iff (!rst_n)
      out_valid && !out_ready && !flush |=> out_valid)
  else $error("nbl_cnu_trellis: row offer withdrawn");

  // Table entries keep min1 <= min2
  for (genvar d = 1; d < Q; d++) begin : gen_order
    assert property (@(posedge clk) disable iff (!rst_n) out_min1[d] <= out_min2[d])
    else $error("nbl_cnu_trellis: min1 above min2 at delta %0d", d);
  end
`endif

endmodule

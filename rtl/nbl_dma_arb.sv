// Round-robin arbiter

module nbl_dma_arb #(
    parameter int unsigned N = 4,
    localparam int unsigned INDEX_W = (N > 1) ? $clog2(N) : 1
) (
    input  logic               clk,
    input  logic               rst_n,
    input  logic [      N-1:0] request,
    input  logic               advance,
    output logic               grant_valid,
    output logic [INDEX_W-1:0] grant_index
);

  logic [INDEX_W-1:0] last;

  // Pick the first requester after the last one served
  always_comb begin
    logic found;
    found = 1'b0;
    grant_index = last;
    for (int unsigned step = 1; step <= N; step++) begin
      int unsigned candidate;
      candidate = int'(last) + step;
      if (candidate >= N) candidate = candidate - N;
      if (!found && request[candidate]) begin
        found = 1'b1;
        grant_index = INDEX_W'(candidate);
      end
    end
  end

  assign grant_valid = |request;

  // Remember the client served
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) last <= INDEX_W'(N - 1);
    else if (advance && grant_valid) last <= grant_index;
  end

`ifndef SYNTHESIS
  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  logic [N-1:0][INDEX_W:0] passed_over;

  // Count grants to others while each client keeps requesting
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      passed_over <= '0;
    end else begin
      for (int unsigned c = 0; c < N; c++) begin
        if (!request[c] || (advance && grant_valid && grant_index == INDEX_W'(c))) begin
          passed_over[c] <= '0;
        end else if (advance && grant_valid) begin
          passed_over[c] <= passed_over[c] + 1'b1;
        end
      end
    end
  end

  // No client waits for more than one grant to each other client
  for (genvar c = 0; c < N; c++) begin : g_fair
    assert property (int'(passed_over[c]) < N)
    else $error("nbl_dma_arb: client %0d passed over %0d times", c, passed_over[c]);
  end

  // Grant and pointer
  assert property (grant_valid |-> request[grant_index])
  else $error("nbl_dma_arb: grant to a client without a request");
  assert property (int'(last) < N)
  else $error("nbl_dma_arb: pointer out of range");
`endif

endmodule

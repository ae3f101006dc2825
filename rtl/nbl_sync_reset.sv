// Reset synchronizer

module nbl_sync_reset #(
    parameter int unsigned STAGES = 2
) (
    input  logic clk,
    input  logic rst_n_async,
    output logic rst_n_sync
);

  logic [STAGES-1:0] chain;

  // Assert at once, release after STAGES clock edges
  always_ff @(posedge clk or negedge rst_n_async) begin
    if (!rst_n_async) chain <= '0;
    else chain <= {chain[STAGES-2:0], 1'b1};
  end

  assign rst_n_sync = chain[STAGES-1];

endmodule

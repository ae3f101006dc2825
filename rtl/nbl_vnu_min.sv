// Minimum of many values, one bit at a time

module nbl_vnu_min #(
    parameter int unsigned COUNT = 16,
    parameter int unsigned WIDTH = 7
) (
    input  logic [COUNT-1:0][WIDTH-1:0] values,
    input  logic [COUNT-1:0]            enable,
    output logic [WIDTH-1:0]            minimum
);

  // Decide the bits from the top: a bit of the minimum is 0 when any value still in the running
  // has a 0 there, and then every value with a 1 drops out. Each bit costs one wide OR, so the
  // minimum takes far less area than a tree of comparators.
  for (genvar b = WIDTH; b >= 0; b--) begin : gen_bit
    // Nothing reads the values left after the last bit
    /* verilator lint_off UNUSEDSIGNAL */
    logic [COUNT-1:0] running;
    /* verilator lint_on UNUSEDSIGNAL */
    if (b == WIDTH) begin : gen_first
      assign running = enable;
    end else begin : gen_next
      logic zero;
      always_comb begin
        zero = 1'b0;
        for (int unsigned n = 0; n < COUNT; n++) begin
          zero = zero | (gen_bit[b+1].running[n] && !values[n][b]);
        end
        for (int unsigned n = 0; n < COUNT; n++) begin
          running[n] = gen_bit[b+1].running[n] && !(zero && values[n][b]);
        end
      end
      assign minimum[b] = !zero;
    end
  end

`ifndef SYNTHESIS
  // Minimum of the enabled values, the largest value when none is enabled
  always_comb begin
    logic reached;
    reached = (enable == '0) && (minimum == '1);
    for (int unsigned n = 0; n < COUNT; n++) begin
      assert (!enable[n] || minimum <= values[n])
      else $error("nbl_vnu_min: minimum above value %0d", n);
      if (enable[n] && minimum == values[n]) reached = 1'b1;
    end
    assert (reached)
    else $error("nbl_vnu_min: minimum is none of the values");
  end
`endif

endmodule

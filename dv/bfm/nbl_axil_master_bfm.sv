// AXI4-Lite master

module nbl_axil_master_bfm #(
    parameter type lite_req_t = nbl_pkg::lite_req_t,
    parameter type lite_rsp_t = nbl_pkg::lite_rsp_t
) (
    input  logic      clk,
    input  logic      rst_n,
    output lite_req_t lite_req,
    input  lite_rsp_t lite_rsp
);

  typedef enum int unsigned {
    STATE_IDLE,
    STATE_WAIT,
    STATE_ADDRESS,
    STATE_RESPONSE
  } state_e;

  // Knobs that the testbench sets between phases
  int unsigned start_delay_max = 3;
  int unsigned skew_max = 2;
  int unsigned ready_pct = 70;

  // Results for the testbench
  int unsigned errors = 0;
  longint unsigned writes_done = 0;
  longint unsigned reads_done = 0;
  longint unsigned last_start_cycle = 0;
  longint unsigned cycle = 0;

  // Requests in order of arrival and their results
  nbl_bfm_pkg::nbl_lite_port port = new;

  state_e state = STATE_IDLE;
  int unsigned wait_count = 0;
  int unsigned aw_delay = 0;
  int unsigned w_delay = 0;
  bit aw_done = 1'b0;
  bit w_done = 1'b0;

  function automatic void fail(string text);
    errors++;
    $display("[%0t] lite master: %s", $time, text);
  endfunction

  task automatic write(input logic [11:0] addr, input logic [31:0] data, output logic [1:0] resp,
                       input logic [3:0] strb = 4'hF);
    logic [31:0] unused;
    bit was_aborted;
    port.access(1'b1, addr, data, strb, unused, resp, was_aborted);
  endtask

  task automatic read(input logic [11:0] addr, output logic [31:0] data, output logic [1:0] resp);
    bit was_aborted;
    port.access(1'b0, addr, '0, '0, data, resp, was_aborted);
  endtask

  // Variant that also reports a transfer cut short by reset
  task automatic access (input bit is_write, input logic [11:0] addr, input logic [31:0] wdata,
                         output logic [31:0] rdata, output logic [1:0] resp,
                         output bit was_aborted);
    port.access(is_write, addr, wdata, 4'hF, rdata, resp, was_aborted);
  endtask

  // Channel engine
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      port.abandon();
      state = STATE_IDLE;
      lite_req <= '0;
    end else begin
      cycle++;
      case (state)
        STATE_IDLE: begin
          if (port.pending.size() > 0) begin
            wait_count = $urandom_range(start_delay_max);
            aw_delay = $urandom_range(skew_max);
            w_delay = $urandom_range(skew_max);
            aw_done = 1'b0;
            w_done = 1'b0;
            state = STATE_WAIT;
          end
        end
        STATE_WAIT: begin
          if (wait_count > 0) wait_count--;
        end
        default: ;
      endcase

      // Present the request after its start delay
      if (state == STATE_WAIT && wait_count == 0) begin
        state = STATE_ADDRESS;
        last_start_cycle = cycle;
        lite_req.aw.addr <= port.pending[0].addr;
        lite_req.aw.prot <= '0;
        lite_req.w.data  <= port.pending[0].data;
        lite_req.w.strb  <= port.pending[0].strb;
        lite_req.ar.addr <= port.pending[0].addr;
        lite_req.ar.prot <= '0;
        if (!port.pending[0].write) lite_req.ar_valid <= 1'b1;
      end else if (state == STATE_ADDRESS) begin
        if (port.pending[0].write) begin
          if (lite_req.aw_valid && lite_rsp.aw_ready) begin
            aw_done = 1'b1;
            lite_req.aw_valid <= 1'b0;
          end
          if (lite_req.w_valid && lite_rsp.w_ready) begin
            w_done = 1'b1;
            lite_req.w_valid <= 1'b0;
          end
          if (aw_done && w_done) state = STATE_RESPONSE;
          if (!aw_done && !lite_req.aw_valid) begin
            if (aw_delay == 0) lite_req.aw_valid <= 1'b1;
            else aw_delay--;
          end
          if (!w_done && !lite_req.w_valid) begin
            if (w_delay == 0) lite_req.w_valid <= 1'b1;
            else w_delay--;
          end
        end else if (lite_req.ar_valid && lite_rsp.ar_ready) begin
          lite_req.ar_valid <= 1'b0;
          state = STATE_RESPONSE;
        end
      end else if (state == STATE_RESPONSE) begin
        if (port.pending[0].write && lite_req.b_ready && lite_rsp.b_valid) begin
          writes_done++;
          port.complete('0, lite_rsp.b_resp, 1'b0);
          state = STATE_IDLE;
        end else if (!port.pending[0].write && lite_req.r_ready && lite_rsp.r_valid) begin
          reads_done++;
          port.complete(lite_rsp.r.data, lite_rsp.r.resp, 1'b0);
          state = STATE_IDLE;
        end
      end

      // Draw the response ready signals
      lite_req.b_ready <= state == STATE_RESPONSE && ($urandom_range(99) < ready_pct);
      lite_req.r_ready <= state == STATE_RESPONSE && ($urandom_range(99) < ready_pct);
    end
  end

  // Reset age of the slave, which leaves reset on the second edge
  logic [1:0] reset_age;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) reset_age <= '0;
    else reset_age <= {reset_age[0], 1'b1};
  end

`ifndef SYNTHESIS
  // Slave responses hold until taken
  b_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    lite_rsp.b_valid && !lite_req.b_ready |=> lite_rsp.b_valid && $stable(
      lite_rsp.b_resp
  ))
  else fail("B dropped or changed before B ready");

  r_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    lite_rsp.r_valid && !lite_req.r_ready |=> lite_rsp.r_valid && $stable(
      lite_rsp.r
  ))
  else fail("R dropped or changed before R ready");

  // Master requests hold until taken
  aw_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    lite_req.aw_valid && !lite_rsp.aw_ready |=> lite_req.aw_valid && $stable(
      lite_req.aw
  ))
  else fail("own AW dropped before AW ready");

  // The slave accepts AW and W in the same cycle
  write_together :
  assert property (@(posedge clk) disable iff (!rst_n)
    (lite_req.aw_valid && lite_rsp.aw_ready) == (lite_req.w_valid && lite_rsp.w_ready))
  else
    fail($sformatf(
         "AW and W taken in different cycles (AW valid %0d ready %0d, W valid %0d ready %0d)",
         $sampled(
             lite_req.aw_valid
         ),
         $sampled(
             lite_rsp.aw_ready
         ),
         $sampled(
             lite_req.w_valid
         ),
         $sampled(
             lite_rsp.w_ready
         )
         ));

  // No response without a request in flight
  response_owned :
  assert property (@(posedge clk) disable iff (!rst_n)
    lite_rsp.b_valid || lite_rsp.r_valid |-> state == STATE_RESPONSE)
  else fail("response without a request");

  // Nothing is accepted or sent while the slave is in reset
  quiet_in_reset :
  assert property (@(posedge clk)
    !reset_age[1] |-> !lite_rsp.aw_ready && !lite_rsp.w_ready && !lite_rsp.ar_ready && !lite_rsp.b_valid &&
                      !lite_rsp.r_valid)
  else fail("slave ready or valid while in reset");
`endif

endmodule

// Windows in flight, syndrome and verdict

module nbl_ctrl_verdict #(
    parameter nbl_pkg::cfg_t CFG = nbl_pkg::CFG_DEFAULT,
    parameter int unsigned INFLIGHT = 8
) (
    clk,
    rst_n,
    field_p,
    job_fire,
    job_et,
    job_max_iter,
    running,
    issue1,
    w1_iter,
    w1_iter_last,
    w1_group_first,
    w1_group_last,
    w1_edge_pos,
    issue2,
    w2_iter,
    w2_iter_last,
    w2_edge_addr,
    w2_exponent,
    w2_start1,
    w2_count1,
    w2_start2,
    w2_count2,
    flight1_count,
    flight2_count,
    busy,
    pop1,
    vnu_p1_out_valid,
    vnu_p1_app_dec,
    pop2,
    vnu_p2_out_valid,
    vnu_p2_flip,
    cnu_in_valid,
    cnu_in_edge,
    cnu_in_last,
    write_allowed,
    write_start1,
    write_count1,
    write_start2,
    write_count2,
    write_exponent,
    write_edge_addr,
    stopping,
    done_status,
    done_iterations
);

  localparam int unsigned P = CFG.GF_PMAX;
  localparam int unsigned LANES = CFG.LANES;
  localparam int unsigned LANE_W = (LANES > 1) ? nbl_pkg::clog2(LANES) : 1;
  localparam int unsigned ITER_W = nbl_pkg::ITER_W;
  localparam int unsigned EDGE_W = nbl_pkg::EDGE_W;
  localparam int unsigned SYM_W = nbl_pkg::SYM_W;
  localparam int unsigned EDGE_WORDS = nbl_pkg::EDGES_MAX / LANES;
  localparam int unsigned EDGE_ADDR_W = nbl_pkg::clog2(EDGE_WORDS);
  localparam int unsigned COUNT_W = LANE_W + 1;
  localparam int unsigned FIFO_COUNT_W = $clog2(INFLIGHT + 1);
  // Iterations i and i+1 overlap, so the verdict keeps flags per parity of the iteration
  localparam int unsigned ITER_PARITIES = 2;

  input logic clk;
  input logic rst_n;
  input logic [nbl_pkg::FIELD_W-1:0] field_p;
  input logic job_fire;
  input logic job_et;
  input logic [ITER_W-1:0] job_max_iter;
  input logic running;

  input logic issue1;
  input logic [ITER_W-1:0] w1_iter;
  input logic w1_iter_last;
  input logic w1_group_first;
  input logic w1_group_last;
  input logic [EDGE_W-1:0] w1_edge_pos;
  input logic issue2;
  input logic [ITER_W-1:0] w2_iter;
  input logic w2_iter_last;
  input logic [EDGE_ADDR_W-1:0] w2_edge_addr;
  input logic [P-1:0] w2_exponent;
  input logic [SYM_W-1:0] w2_start1;
  input logic [COUNT_W-1:0] w2_count1;
  input logic [SYM_W-1:0] w2_start2;
  input logic [COUNT_W-1:0] w2_count2;
  output logic [FIFO_COUNT_W-1:0] flight1_count;
  output logic [FIFO_COUNT_W-1:0] flight2_count;
  output logic busy;

  input logic pop1;
  input logic [LANES-1:0] vnu_p1_out_valid;
  input logic [LANES-1:0][P-1:0] vnu_p1_app_dec;
  input logic pop2;
  input logic [LANES-1:0] vnu_p2_out_valid;
  input logic [LANES-1:0] vnu_p2_flip;
  output logic [LANES-1:0] cnu_in_valid;
  output logic [EDGE_W-1:0] cnu_in_edge;
  output logic cnu_in_last;

  output logic write_allowed;
  output logic [SYM_W-1:0] write_start1;
  output logic [COUNT_W-1:0] write_count1;
  output logic [SYM_W-1:0] write_start2;
  output logic [COUNT_W-1:0] write_count2;
  output logic [P-1:0] write_exponent;
  output logic [EDGE_ADDR_W-1:0] write_edge_addr;
  output logic stopping;
  output nbl_pkg::status_e done_status;
  output logic [ITER_W-1:0] done_iterations;

  // Phase-1 window between issue and the VNU output
  typedef struct packed {
    logic [ITER_W-1:0] iter;
    logic iter_last;
    logic group_first;
    logic group_last;
    logic [EDGE_W-1:0] edge_pos;
  } flight1_t;

  // Phase-2 window between issue and the VNU output
  typedef struct packed {
    logic [ITER_W-1:0] iter;
    logic iter_last;
    logic [EDGE_ADDR_W-1:0] edge_addr;
    logic [P-1:0] exponent;
    logic [SYM_W-1:0] start1;
    logic [COUNT_W-1:0] count1;
    logic [SYM_W-1:0] start2;
    logic [COUNT_W-1:0] count2;
  } flight2_t;

  // In flight through the VNU
  flight1_t flight1_in;
  flight1_t flight1_out;
  flight2_t flight2_in;
  flight2_t flight2_out;
  logic flight1_ready;
  logic flight2_ready;
  logic flight1_valid;
  logic flight2_valid;
  logic [COUNT_W-1:0] pop1_active;
  logic [COUNT_W-1:0] pop2_active;

  // Syndrome, flips and verdict
  logic [LANES-1:0][P-1:0] syndrome;
  logic [LANES-1:0][P-1:0] syndrome_next;
  logic row_failed;
  logic [ITER_PARITIES-1:0] unsatisfied;
  logic [ITER_PARITIES-1:0] flipped;
  logic flip_now;
  logic verdict_clean;
  logic verdict_stop;
  logic [ITER_W-1:0] allow_iter;

  function automatic logic [LANES-1:0] lane_mask(logic [COUNT_W-1:0] active);
    logic [LANES-1:0] mask;
    for (int unsigned lane = 0; lane < LANES; lane++) mask[lane] = (COUNT_W'(lane) < active);
    return mask;
  endfunction

  // Track windows until the VNU returns them
  always_comb begin
    flight1_in.iter = w1_iter;
    flight1_in.iter_last = w1_iter_last;
    flight1_in.group_first = w1_group_first;
    flight1_in.group_last = w1_group_last;
    flight1_in.edge_pos = w1_edge_pos;
    flight2_in.iter = w2_iter;
    flight2_in.iter_last = w2_iter_last;
    flight2_in.edge_addr = w2_edge_addr;
    flight2_in.exponent = w2_exponent;
    flight2_in.start1 = w2_start1;
    flight2_in.count1 = w2_count1;
    flight2_in.start2 = w2_start2;
    flight2_in.count2 = w2_count2;
  end

  nbl_fifo #(
      .DEPTH(INFLIGHT),
      .WIDTH($bits(flight1_t))
  ) u_flight1 (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (1'b0),
      .in_valid (issue1),
      .in_ready (flight1_ready),
      .in_data  (flight1_in),
      .out_valid(flight1_valid),
      .out_ready(pop1),
      .out_data (flight1_out),
      .count    (flight1_count)
  );

  nbl_fifo #(
      .DEPTH(INFLIGHT),
      .WIDTH($bits(flight2_t))
  ) u_flight2 (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (1'b0),
      .in_valid (issue2),
      .in_ready (flight2_ready),
      .in_data  (flight2_in),
      .out_valid(flight2_valid),
      .out_ready(pop2),
      .out_data (flight2_out),
      .count    (flight2_count)
  );

  assign busy = flight1_valid || flight2_valid;

  // Feed the CNUs and accumulate each row's syndrome on the decisions read
  assign pop1_active = COUNT_W'($countones(vnu_p1_out_valid));
  assign cnu_in_valid = running ? vnu_p1_out_valid : '0;
  assign cnu_in_edge = flight1_out.edge_pos;
  assign cnu_in_last = flight1_out.group_last;

  always_comb begin
    row_failed = 1'b0;
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      syndrome_next[lane] = (flight1_out.group_first ? '0 : syndrome[lane]) ^
          P'(nbl_pkg::to_poly(field_p, nbl_pkg::P_MAX'(vnu_p1_app_dec[lane])));
      if (vnu_p1_out_valid[lane] && (syndrome_next[lane] != '0)) row_failed = 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (pop1) syndrome <= syndrome_next;
  end

  // Gate the writes of an iteration on the verdict of the one before
  assign pop2_active = COUNT_W'($countones(vnu_p2_out_valid));
  assign write_allowed = (flight2_out.iter <= allow_iter);
  assign flip_now = |(vnu_p2_flip & vnu_p2_out_valid);
  assign verdict_clean = !unsatisfied[flight2_out.iter[0]] && !flipped[flight2_out.iter[0]] && !flip_now;
  assign verdict_stop = (job_et && verdict_clean) || (flight2_out.iter == job_max_iter);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      unsatisfied <= '0;
      flipped <= '0;
      allow_iter <= '0;
      stopping <= 1'b0;
      done_status <= nbl_pkg::STATUS_OK;
      done_iterations <= '0;
    end else if (job_fire) begin
      unsatisfied <= '0;
      flipped <= '0;
      allow_iter <= ITER_W'(1);
      stopping <= 1'b0;
      done_status <= nbl_pkg::STATUS_MAX_ITER;
      done_iterations <= '0;
    end else begin
      if (pop1 && flight1_out.group_last && row_failed) unsatisfied[flight1_out.iter[0]] <= 1'b1;
      if (pop2 && flip_now) flipped[flight2_out.iter[0]] <= 1'b1;
      if (pop2 && write_allowed && flight2_out.iter_last && !stopping) begin
        unsatisfied[flight2_out.iter[0]] <= 1'b0;
        flipped[flight2_out.iter[0]] <= 1'b0;
        if (verdict_stop) begin
          stopping <= 1'b1;
          done_status <= verdict_clean ? nbl_pkg::STATUS_OK : nbl_pkg::STATUS_MAX_ITER;
          done_iterations <= flight2_out.iter;
        end else begin
          allow_iter <= flight2_out.iter + 1'b1;
        end
      end
    end
  end

  // Hand the phase-2 window to the write path
  assign write_start1 = flight2_out.start1;
  assign write_count1 = flight2_out.count1;
  assign write_start2 = flight2_out.start2;
  assign write_count2 = flight2_out.count2;
  assign write_edge_addr = flight2_out.edge_addr;

  if (P > 6) begin : gen_exponent_ahead
    // Register the exponent of the oldest window every cycle. A phase-2 vector leaves the lanes at
    // most once a slot, so the window has been at the head for a cycle when it pops, and the FIFO
    // read mux leaves the multiplier path of nbl_perm.
    logic [P-1:0] head_exponent;

    always_ff @(posedge clk) begin
      head_exponent <= flight2_out.exponent;
    end

    assign write_exponent = head_exponent;
  end else begin : gen_exponent_direct
    assign write_exponent = flight2_out.exponent;
  end

`ifndef SYNTHESIS
  // Write no iteration before the verdict on the one before
  assert property (@(posedge clk) disable iff (!rst_n) pop2 && !stopping |-> write_allowed)
  else
    $error(
        "nbl_ctrl_verdict: iteration %0d reached its write before the verdict", flight2_out.iter
    );
  assert property (@(posedge clk) !rst_n || !(pop2 && !stopping && !write_allowed));

  // Judge an iteration only after its last check row was evaluated
  logic [ITER_W-1:0] checked_iter;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) checked_iter <= '0;
    else if (job_fire) checked_iter <= '0;
    else if (pop1 && flight1_out.iter_last) checked_iter <= flight1_out.iter;
  end

  assert property (@(posedge clk) disable iff (!rst_n)
      pop2 && write_allowed && flight2_out.iter_last && !stopping |-> checked_iter >= flight2_out.iter)
  else
    $error(
        "nbl_ctrl_verdict: verdict on iteration %0d before its syndrome was complete",
        flight2_out.iter
    );

  // Keep VNU outputs paired with their windows
  assert property (@(posedge clk) disable iff (!rst_n) pop1 |-> flight1_valid
      && vnu_p1_out_valid == lane_mask(
      pop1_active
  ))
  else $error("nbl_ctrl_verdict: phase-1 VNU output without a window");
  assert property (@(posedge clk) disable iff (!rst_n) pop2 |-> flight2_valid
      && pop2_active == flight2_out.count1 + flight2_out.count2
      && vnu_p2_out_valid == lane_mask(
      pop2_active
  ))
  else $error("nbl_ctrl_verdict: phase-2 VNU output without a window");
  // Hand on the exponent of the window that pops
  assert property (@(posedge clk) disable iff (!rst_n) pop2 |-> write_exponent == flight2_out.exponent)
  else $error("nbl_ctrl_verdict: write exponent %0d of another window", write_exponent);
  if (P > 6) begin : gen_head_check
    assert property (@(posedge clk) disable iff (!rst_n) pop2 |-> $past(flight2_valid && !pop2))
    else $error("nbl_ctrl_verdict: phase-2 window popped in its first cycle at the head");
  end
  assert property (@(posedge clk) disable iff (!rst_n) issue1 |-> flight1_ready);
  assert property (@(posedge clk) disable iff (!rst_n) issue2 |-> flight2_ready);
`endif

endmodule

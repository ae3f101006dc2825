// Descriptor fetch and validation

module nbl_host_fetch (
    input  logic                                  clk,
    input  logic                                  rst_n,
    input  logic                                  ctrl_enable,
    input  logic                                  halted,
    input  logic           [ nbl_pkg::ADDR_W-1:0] sq_base,
    input  logic           [ nbl_pkg::RING_W-1:0] sq_size,
    input  logic           [ nbl_pkg::RING_W-1:0] sq_tail,
    input  logic                                  sq_reset,
    output logic           [ nbl_pkg::RING_W-1:0] sq_head,
    input  logic                                  commit_hold,
    input  logic                                  table_free,
    input  nbl_pkg::geom_t [  nbl_pkg::SLOTS-1:0] slot_geom,
    output logic                                  fetch_idle,
    output logic                                  rd_req_valid,
    input  logic                                  rd_req_ready,
    output logic           [ nbl_pkg::ADDR_W-1:0] rd_req_addr,
    output logic           [nbl_pkg::BYTES_W-1:0] rd_req_bytes,
    input  logic                                  rd_data_valid,
    output logic                                  rd_data_ready,
    input  logic           [ nbl_pkg::BEAT_W-1:0] rd_data,
    input  logic                                  rd_data_last,
    input  logic                                  rd_done_valid,
    input  logic                                  rd_done_err,
    output logic                                  rd_cancel,
    output logic                                  insert_valid,
    output nbl_pkg::job_t                         insert_job,
    output logic                                  fetch_err_event,
    output logic           [ nbl_pkg::RING_W-1:0] fetch_err_index
);

  import nbl_pkg::SYM_W;
  import nbl_pkg::desc_t;
  import nbl_pkg::geom_t;
  import nbl_pkg::op_e;
  import nbl_pkg::OP_DECODE;
  import nbl_pkg::OP_ENCODE;

  import nbl_pkg::RING_W;
  import nbl_pkg::BYTES_W;
  import nbl_pkg::COL_COUNT_W;

  localparam int unsigned DESC_BYTES = 32;
  localparam int unsigned BEAT_W = nbl_pkg::BEAT_W;
  localparam int unsigned K_W = 12;
  localparam int unsigned SPAN_W = 17;
  localparam int unsigned STATE_W = 3;
  localparam int unsigned DESC_OP_W = 8;
  localparam int unsigned SHORT_W = 16;
  localparam int unsigned OP_W = $bits(op_e);

  typedef enum logic [STATE_W-1:0] {
    FETCH_IDLE,
    FETCH_REQUEST,
    FETCH_DATA,
    FETCH_SIZE,
    FETCH_CHECK,
    FETCH_INSERT
  } fetch_state_e;

  fetch_state_e                   state;

  // Reserved descriptor bits and the entry count are not needed here
  /* verilator lint_off UNUSEDSIGNAL */
  desc_t                          desc;
  geom_t                          geom;
  /* verilator lint_on UNUSEDSIGNAL */

  logic                           beat_index;
  logic                           data_seen;
  logic                           done_seen;
  logic                           done_error;
  logic                           start;
  logic                           head_wrap;
  logic         [     RING_W-1:0] head_next;

  logic         [COL_COUNT_W-1:0] info_cols;
  logic         [        K_W-1:0] info_syms;
  logic         [     SPAN_W-1:0] punct_syms;
  logic                           op_known;
  logic                           is_decode;
  logic                           bad;
  logic                           bad_geometry;
  logic                           bad_rate;

  assign rd_data_ready = 1'b1;
  assign rd_cancel = 1'b0;
  assign rd_req_valid = (state == FETCH_REQUEST);
  assign rd_req_bytes = BYTES_W'(DESC_BYTES);
  assign fetch_idle = (state == FETCH_IDLE);
  assign insert_valid = (state == FETCH_INSERT);

  // Start a fetch when a descriptor waits and a job entry is free
  assign start = (state == FETCH_IDLE) && ctrl_enable && !halted && !commit_hold && table_free &&
      (sq_tail != sq_head) && !sq_reset;

  assign head_wrap = (sq_head + RING_W'(1) == sq_size);
  assign head_next = head_wrap ? '0 : sq_head + RING_W'(1);

  // Look up the slot of the descriptor
  assign geom = slot_geom[desc.slot];
  assign op_known = (desc.op == DESC_OP_W'(OP_DECODE)) || (desc.op == DESC_OP_W'(OP_ENCODE));
  assign is_decode = (desc.op == DESC_OP_W'(OP_DECODE));

  // Sequence the fetch
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state <= FETCH_IDLE;
      sq_head <= '0;
      rd_req_addr <= '0;
      desc <= '0;
      beat_index <= 1'b0;
      data_seen <= 1'b0;
      done_seen <= 1'b0;
      done_error <= 1'b0;
      info_cols <= '0;
      info_syms <= '0;
      punct_syms <= '0;
      bad_geometry <= 1'b0;
      fetch_err_event <= 1'b0;
      fetch_err_index <= '0;
    end else begin
      fetch_err_event <= 1'b0;
      if (sq_reset) sq_head <= '0;

      unique case (state)
        FETCH_IDLE: begin
          if (start) begin
            rd_req_addr <= sq_base + {11'b0, sq_head, 5'b0};
            beat_index <= 1'b0;
            data_seen <= 1'b0;
            done_seen <= 1'b0;
            done_error <= 1'b0;
            state <= FETCH_REQUEST;
          end
        end

        FETCH_REQUEST: begin
          if (rd_req_ready) state <= FETCH_DATA;
        end

        // Collect two beats and the done report in either order
        FETCH_DATA: begin
          if (rd_data_valid) begin
            if (beat_index) desc[2*BEAT_W-1:BEAT_W] <= rd_data;
            else desc[BEAT_W-1:0] <= rd_data;
            beat_index <= 1'b1;
            if (rd_data_last) data_seen <= 1'b1;
          end
          if (rd_done_valid) begin
            done_seen  <= 1'b1;
            done_error <= rd_done_err;
          end
          if (data_seen && done_seen) begin
            if (done_error) begin
              fetch_err_event <= 1'b1;
              fetch_err_index <= sq_head;
              state <= FETCH_IDLE;
            end else begin
              state <= FETCH_SIZE;
            end
          end
        end

        // Size the code
        FETCH_SIZE: begin
          info_cols <= geom.cols - COL_COUNT_W'(geom.rows);
          bad_geometry <= !geom.valid || !op_known;
          state <= FETCH_CHECK;
        end

        FETCH_CHECK: begin
          info_syms <= K_W'(info_cols) * K_W'(geom.z);
          punct_syms <= SPAN_W'(desc.punct_cols) * SPAN_W'(geom.z) + SPAN_W'(desc.short_syms);
          state <= FETCH_INSERT;
        end

        // Decide and enter the job table in one step
        FETCH_INSERT: begin
          sq_head <= head_next;
          state   <= FETCH_IDLE;
        end

        default: state <= FETCH_IDLE;
      endcase
    end
  end

  // Check the descriptor against its slot
  assign bad_rate = (punct_syms > SPAN_W'(info_syms)) || (desc.short_syms >= SHORT_W'(info_syms));
  always_comb begin
    bad = bad_geometry || bad_rate;
    if (is_decode && desc.max_iter == '0) bad = 1'b1;
    if (is_decode && desc.combine && desc.harq_addr == '0) bad = 1'b1;
  end

  // Build the job from the descriptor and the slot geometry
  always_comb begin
    insert_job = '0;
    insert_job.tag = desc.tag;
    insert_job.op = op_e'(desc.op[OP_W-1:0]);
    insert_job.slot = desc.slot;
    insert_job.bad = bad;
    insert_job.combine = desc.combine;
    insert_job.et = desc.et;
    insert_job.max_iter = desc.max_iter;
    insert_job.punct_cols = desc.punct_cols[COL_COUNT_W-1:0];
    insert_job.short_syms = desc.short_syms[SYM_W-1:0];
    insert_job.in_addr = desc.in_addr;
    insert_job.harq_addr = desc.harq_addr;
    insert_job.out_addr = desc.out_addr;
    insert_job.p = geom.p;
    insert_job.z = geom.z;
    insert_job.rows = geom.rows;
    insert_job.cols = geom.cols;
  end

`ifndef SYNTHESIS
  // Hold the request until taken
  assert property (@(posedge clk) disable iff (!rst_n) rd_req_valid && !rd_req_ready |=> rd_req_valid && $stable(
      rd_req_addr
  ))
  else $error("nbl_host_fetch: request changed while stalled");

  // Receive data only for a request in flight
  assert property (@(posedge clk) disable iff (!rst_n) rd_data_valid |-> state == FETCH_DATA)
  else $error("nbl_host_fetch: read data without a request");
  assert property (@(posedge clk) disable iff (!rst_n) rd_done_valid |-> state == FETCH_DATA && !done_seen)
  else $error("nbl_host_fetch: unexpected done");
  assert property (@(posedge clk) disable iff (!rst_n) rd_data_valid && beat_index |-> rd_data_last)
  else $error("nbl_host_fetch: descriptor longer than two beats");

  // Insert only into a free entry and never during a commit
  assert property (@(posedge clk) disable iff (!rst_n) state != FETCH_IDLE |-> !commit_hold)
  else $error("nbl_host_fetch: fetch overlaps a commit");
  assert property (@(posedge clk) disable iff (!rst_n) (state == FETCH_INSERT) |-> table_free)
  else $error("nbl_host_fetch: job table full at insertion");
`endif

endmodule

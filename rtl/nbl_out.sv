// Decoded output writer

module nbl_out #(
    parameter nbl_pkg::cfg_t CFG = nbl_pkg::CFG_DEFAULT
) (
    clk,
    rst_n,
    ret_valid,
    ret_ready,
    ret_job,
    ret_core,
    ret_done_valid,
    ret_done_err,
    ret_done_changed,
    core_done_valid,
    core_done_ready,
    out_valid,
    out_ready,
    out_row,
    out_rsp_valid,
    out_poly,
    out_changed,
    wr_req_valid,
    wr_req_ready,
    wr_req_addr,
    wr_req_bytes,
    wr_data_valid,
    wr_data_ready,
    wr_data,
    wr_done_valid,
    wr_done_err,
    wr_cancel,
    out_hold,
    out_frontier,
    out_core
);

  localparam int unsigned P = CFG.GF_PMAX;
  localparam int unsigned Q = 1 << P;
  localparam int unsigned NM = CFG.NM;
  localparam int unsigned LANES = CFG.LANES;
  /* verilator lint_off UNUSEDPARAM */
  `include "nbl_types.svh"
  /* verilator lint_on UNUSEDPARAM */

  localparam int unsigned SYM_W = nbl_pkg::SYM_W;
  localparam int unsigned COUNT_W = nbl_pkg::COUNT_W;
  localparam int unsigned BEAT_BYTES = 16;
  localparam int unsigned BYTE_W = nbl_pkg::BYTE_W;
  localparam int unsigned BEAT_W = BYTE_W * BEAT_BYTES;
  localparam int unsigned BYTES_W = 16;
  localparam int unsigned ROWS_PER_BEAT = BEAT_BYTES / LANES;
  localparam int unsigned GROUP_W = (ROWS_PER_BEAT > 1) ? $clog2(ROWS_PER_BEAT) : 1;
  localparam int unsigned CREDIT_W = $clog2(ROWS_PER_BEAT + 1);
  localparam int unsigned LANE_COUNT_W = $clog2(LANES + 1);
  localparam int unsigned STEP_W = 2;
  localparam int unsigned PIPES = CFG.PIPES;
  localparam int unsigned CORE_W = (PIPES > 1) ? $clog2(PIPES) : 1;

  input logic clk;
  input logic rst_n;

  input logic ret_valid;
  output logic ret_ready;
  // Read only the output fields of the job
  /* verilator lint_off UNUSEDSIGNAL */
  input nbl_pkg::job_t ret_job;
  /* verilator lint_on UNUSEDSIGNAL */
  input logic [CORE_W-1:0] ret_core;
  output logic ret_done_valid;
  output logic ret_done_err;
  output logic [nbl_pkg::CHANGED_W-1:0] ret_done_changed;

  input logic [PIPES-1:0] core_done_valid;
  input logic core_done_ready;

  output logic out_valid;
  input logic out_ready;
  output logic [SYM_W-1:0] out_row;
  input logic out_rsp_valid;
  input logic [LANES-1:0][nbl_pkg::P_MAX-1:0] out_poly;
  input logic [LANES-1:0] out_changed;

  output logic wr_req_valid;
  input logic wr_req_ready;
  output logic [nbl_pkg::ADDR_W-1:0] wr_req_addr;
  output logic [BYTES_W-1:0] wr_req_bytes;
  output logic wr_data_valid;
  input logic wr_data_ready;
  output logic [BEAT_W-1:0] wr_data;
  input logic wr_done_valid;
  input logic wr_done_err;
  output logic wr_cancel;

  output logic [PIPES-1:0] out_hold;
  output logic [SYM_W-1:0] out_frontier;
  output logic [CORE_W-1:0] out_core;

  typedef enum logic [1:0] {
    IDLE,
    SETUP,
    RUN,
    FINISH
  } state_e;

  state_e state;
  logic [STEP_W-1:0] step;
  logic ret_fire;

  // Job fields
  logic [nbl_pkg::FIELD_W-1:0] field_p;
  logic [nbl_pkg::Z_W-1:0] job_z;
  logic [nbl_pkg::ROW_COUNT_W-1:0] job_rows;
  logic [nbl_pkg::COL_COUNT_W-1:0] job_cols;
  logic [SYM_W-1:0] job_short_syms;
  logic [nbl_pkg::ADDR_W-1:0] job_out_addr;

  // Job geometry
  logic [SYM_W-1:0] info_syms;
  logic [SYM_W-1:0] out_syms;
  logic [SYM_W-1:0] row_count;

  // Row reads and responses
  logic [SYM_W-1:0] request_row;
  logic [SYM_W-1:0] response_row;
  logic [CREDIT_W-1:0] in_flight;
  logic [CREDIT_W-1:0] beat_rows;
  logic out_fire;
  logic [GROUP_W-1:0] group;
  logic [LANES-1:0] lane_valid;
  logic [LANE_W-1:0] tail_lanes;
  logic last_row;
  logic [LANE_COUNT_W-1:0] lane_changed;
  logic [COUNT_W-1:0] changed;
  logic beat_last;

  // Stream
  logic req_pending;
  logic wr_open;
  logic failed;
  logic [BEAT_W-1:0] beat;
  logic beat_full;
  logic [PIPES-1:0] pending;
  logic rows_read;

  assign ret_ready = (state == IDLE);
  assign ret_fire  = ret_valid && ret_ready;

  // Accept the job and derive its geometry
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state <= IDLE;
      step <= '0;
      field_p <= '0;
      job_z <= '0;
      job_rows <= '0;
      job_cols <= '0;
      job_short_syms <= '0;
      job_out_addr <= '0;
      out_core <= '0;
      info_syms <= '0;
      out_syms <= '0;
      row_count <= '0;
      req_pending <= 1'b0;
    end else begin
      unique case (state)
        IDLE: begin
          step <= '0;
          if (ret_fire) begin
            field_p <= ret_job.p;
            job_z <= ret_job.z;
            job_rows <= ret_job.rows;
            job_cols <= ret_job.cols;
            job_short_syms <= ret_job.short_syms;
            job_out_addr <= ret_job.out_addr;
            out_core <= ret_core;
            state <= SETUP;
          end
        end
        SETUP: begin
          step <= step + 1'b1;
          unique case (step)
            STEP_W'(0): begin
              info_syms <= SYM_W'(job_z) * SYM_W'(job_cols - nbl_pkg::COL_COUNT_W'(job_rows));
            end
            STEP_W'(1): out_syms <= info_syms - job_short_syms;
            default: begin
              row_count <= (out_syms + SYM_W'(LANES - 1)) >> LANE_W;
              req_pending <= (out_syms != '0);
              state <= RUN;
            end
          endcase
        end
        RUN: begin
          if (wr_req_ready) req_pending <= 1'b0;
          if (!req_pending && !wr_open && (response_row == row_count) && !beat_full) begin
            state <= FINISH;
          end
        end
        FINISH:  state <= IDLE;
        default: state <= IDLE;
      endcase
    end
  end

  // Request the output buffer
  assign wr_req_valid = (state == RUN) && req_pending;
  assign wr_req_addr = job_out_addr;
  assign wr_req_bytes = BYTES_W'(out_syms);
  assign wr_cancel = 1'b0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_open <= 1'b0;
      failed  <= 1'b0;
    end else if (state == SETUP) begin
      wr_open <= (out_syms != '0) && (step == STEP_W'(2));
      failed  <= 1'b0;
    end else if (wr_done_valid) begin
      wr_open <= 1'b0;
      failed  <= wr_done_err;
    end
  end

  // Read rows while their responses fit in the beat
  assign out_valid = (state == RUN) && (request_row != row_count)
      && ((in_flight + beat_rows) < CREDIT_W'(ROWS_PER_BEAT));
  assign out_row = request_row;
  assign out_fire = out_valid && out_ready;

  // Place each response in the beat and count changed symbols
  assign group = response_row[GROUP_W-1:0];
  assign beat_last = (group == GROUP_W'(ROWS_PER_BEAT - 1)) || last_row;

  // Drop the lanes past the last symbol of a partial last row
  assign tail_lanes = out_syms[LANE_W-1:0];
  assign last_row = (response_row == row_count - 1'b1);

  always_comb begin
    lane_changed = '0;
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      lane_valid[lane] = !last_row || (tail_lanes == '0) || (LANE_W'(lane) < tail_lanes);
      lane_changed = lane_changed + LANE_COUNT_W'(lane_valid[lane] && out_changed[lane]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      request_row <= '0;
      response_row <= '0;
      in_flight <= '0;
      beat_rows <= '0;
      beat_full <= 1'b0;
      changed <= '0;
    end else if (state == SETUP) begin
      request_row <= '0;
      response_row <= '0;
      in_flight <= '0;
      beat_rows <= '0;
      beat_full <= 1'b0;
      changed <= '0;
    end else begin
      if (out_fire) request_row <= request_row + 1'b1;
      in_flight <= in_flight + CREDIT_W'(out_fire) - CREDIT_W'(out_rsp_valid);
      if (out_rsp_valid) begin
        response_row <= response_row + 1'b1;
        changed <= changed + COUNT_W'(lane_changed);
        beat_rows <= beat_rows + 1'b1;
        if (beat_last) beat_full <= 1'b1;
      end else if (wr_data_valid && wr_data_ready) begin
        beat_rows <= '0;
        beat_full <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (out_rsp_valid) begin
      for (int unsigned lane = 0; lane < LANES; lane++) begin
        logic [BYTE_W-1:0] symbol;
        symbol = lane_valid[lane] ?
            (BYTE_W'(out_poly[lane]) & ((BYTE_W'(1) << field_p) - BYTE_W'(1))) : '0;
        if (group == GROUP_W'(0) && lane == 0) beat <= '0;
        beat[BYTE_W*(LANES*group+lane)+:BYTE_W] <= symbol;
      end
    end
  end

  assign wr_data_valid = beat_full;
  assign wr_data = beat;

  // Hold the init of the next job off rows not yet read
  assign rows_read = (out_rsp_valid && last_row)
      || ((state == SETUP) && (step == STEP_W'(2)) && (out_syms == '0));

  for (genvar core = 0; core < PIPES; core++) begin : gen_hold
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        pending[core] <= 1'b0;
      end else if (core_done_valid[core] && core_done_ready) begin
        pending[core] <= 1'b1;
      end else if (rows_read && out_core == CORE_W'(core)) begin
        pending[core] <= 1'b0;
      end
    end

    assign out_hold[core] = pending[core] || (core_done_valid[core] && core_done_ready);
  end

  assign out_frontier = (state == RUN) ? response_row : '0;

  // Report the retire
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ret_done_valid <= 1'b0;
      ret_done_err <= 1'b0;
      ret_done_changed <= '0;
    end else begin
      ret_done_valid <= (state == FINISH);
      ret_done_err <= (state == FINISH) && failed;
      ret_done_changed <= nbl_pkg::CHANGED_W'(changed);
    end
  end

`ifndef SYNTHESIS
  // Command and port handshakes
  assert property (@(posedge clk) disable iff (!rst_n) ret_valid && !ret_ready |=> ret_valid)
  else $error("nbl_out: retire command dropped");
  assert property (@(posedge clk) disable iff (!rst_n) out_valid && !out_ready
      |=> out_valid && $stable(
      out_row
  ))
  else $error("nbl_out: row read dropped");
  assert property (@(posedge clk) disable iff (!rst_n) wr_req_valid && !wr_req_ready
      |=> wr_req_valid && $stable(
      wr_req_bytes
  ))
  else $error("nbl_out: write request dropped");
  assert property (@(posedge clk) disable iff (!rst_n) wr_data_valid && !wr_data_ready
      |=> wr_data_valid && $stable(
      wr_data
  ))
  else $error("nbl_out: output beat dropped");

  // Responses only for reads in flight, done only for an open request
  assert property (@(posedge clk) disable iff (!rst_n) out_rsp_valid |-> in_flight != '0)
  else $error("nbl_out: row response without a read");
  assert property (@(posedge clk) disable iff (!rst_n) wr_done_valid |-> wr_open && !req_pending)
  else $error("nbl_out: write done without a request");
  assert property (@(posedge clk) disable iff (!rst_n) out_rsp_valid |-> !beat_full)
  else $error("nbl_out: row response into a full beat");

  // A retire follows the decode it reads, and only one decode waits
  assert property (@(posedge clk) disable iff (!rst_n) ret_fire |-> pending[ret_core])
  else $error("nbl_out: retire of core %0d without a finished decode", ret_core);
  for (genvar core = 0; core < PIPES; core++) begin : gen_hold_check
    assert property (@(posedge clk) disable iff (!rst_n) core_done_valid[core] && core_done_ready
        |-> !pending[core])
    else $error("nbl_out: core %0d finished before its previous output was read", core);
  end

  // Counters in range
  assert property (@(posedge clk) disable iff (!rst_n) (state == RUN) |-> request_row <= row_count
      && response_row <= request_row && (in_flight + beat_rows) <= CREDIT_W'(ROWS_PER_BEAT))
  else $error("nbl_out: row counters out of range");
`endif

endmodule

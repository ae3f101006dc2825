// Job geometry

module nbl_geom #(
    localparam int unsigned SYM_W = nbl_pkg::SYM_W,
    localparam int unsigned Z_W = nbl_pkg::Z_W,
    localparam int unsigned FIELD_W = nbl_pkg::FIELD_W,
    localparam int unsigned ROW_COUNT_W = nbl_pkg::ROW_COUNT_W,
    localparam int unsigned COL_COUNT_W = nbl_pkg::COL_COUNT_W
) (
    input  logic                            clk,
    input  logic                            rst_n,
    input  logic                            start,
    // Read only the code fields of the job
    /* verilator lint_off UNUSEDSIGNAL */
    input  nbl_pkg::job_t                   job,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                            done,
    output logic          [    FIELD_W-1:0] field_p,
    output logic          [        Z_W-1:0] z,
    output logic          [ROW_COUNT_W-1:0] rows,
    output logic          [COL_COUNT_W-1:0] info_cols,
    output logic          [      SYM_W-1:0] n_syms,
    output logic          [      SYM_W-1:0] k_syms,
    output logic          [      SYM_W-1:0] punct_end,
    output logic          [      SYM_W-1:0] short_start,
    output logic          [      SYM_W-1:0] tx_syms
);

  typedef enum logic [1:0] {
    STEP_LENGTH,
    STEP_INFO,
    STEP_PUNCT,
    STEP_SENT
  } step_e;

  logic running;
  step_e step;
  logic [COL_COUNT_W-1:0] cols;
  logic [COL_COUNT_W-1:0] punct_cols;
  logic [SYM_W-1:0] short_syms;
  logic [COL_COUNT_W-1:0] column_operand;
  logic [SYM_W-1:0] column_product;

  // Time-share one multiplier over the column counts
  always_comb begin
    unique case (step)
      STEP_LENGTH: column_operand = cols;
      STEP_INFO: column_operand = info_cols;
      default: column_operand = punct_cols;
    endcase
    column_product = SYM_W'(z) * SYM_W'(column_operand);
  end

  // Derive the lengths one step a cycle
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      running <= 1'b0;
      step <= STEP_LENGTH;
      done <= 1'b0;
      field_p <= '0;
      z <= '0;
      rows <= '0;
      cols <= '0;
      info_cols <= '0;
      punct_cols <= '0;
      short_syms <= '0;
      n_syms <= '0;
      k_syms <= '0;
      punct_end <= '0;
      short_start <= '0;
      tx_syms <= '0;
    end else begin
      done <= 1'b0;
      if (start) begin
        running <= 1'b1;
        step <= STEP_LENGTH;
        field_p <= job.p;
        z <= job.z;
        rows <= job.rows;
        cols <= job.cols;
        info_cols <= job.cols - COL_COUNT_W'(job.rows);
        punct_cols <= job.punct_cols;
        short_syms <= job.short_syms;
      end else if (running) begin
        unique case (step)
          STEP_LENGTH: begin
            n_syms <= column_product;
            step   <= STEP_INFO;
          end
          STEP_INFO: begin
            k_syms <= column_product;
            step   <= STEP_PUNCT;
          end
          STEP_PUNCT: begin
            punct_end <= column_product;
            short_start <= k_syms - short_syms;
            step <= STEP_SENT;
          end
          default: begin
            tx_syms <= n_syms - punct_end - short_syms;
            running <= 1'b0;
            done <= 1'b1;
          end
        endcase
      end
    end
  end

`ifndef SYNTHESIS
  // One job at a time
  assert property (@(posedge clk) disable iff (!rst_n) start |-> !running)
  else $error("nbl_geom: job started during a derivation");
`endif

endmodule

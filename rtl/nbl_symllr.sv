// Channel vectors and APP init

module nbl_symllr #(
    parameter nbl_pkg::cfg_t CFG = nbl_pkg::CFG_DEFAULT,
    localparam int unsigned STAGE_WORDS = nbl_pkg::N_MAX / 2,
    localparam int unsigned STAGE_W = 2 * CFG.GF_PMAX * nbl_pkg::CH_LLR_W,
    localparam int unsigned STAGE_ADDR_W = $clog2(STAGE_WORDS)
) (
    clk,
    rst_n,
    exec_valid,
    exec_ready,
    exec_job,
    job_valid,
    job_ready,
    job,
    stage_rd_en,
    stage_rd_addr,
    stage_rdata,
    stage_release,
    chan_valid,
    chan_sym,
    chan_value,
    chan_last,
    out_hold,
    out_frontier
);

  localparam int unsigned P = CFG.GF_PMAX;
  localparam int unsigned Q = 1 << P;
  localparam int unsigned NM = CFG.NM;
  localparam int unsigned LANES = CFG.LANES;
  /* verilator lint_off UNUSEDPARAM */
  `include "nbl_types.svh"
  /* verilator lint_on UNUSEDPARAM */

  localparam int unsigned SYM_W = nbl_pkg::SYM_W;
  localparam int unsigned LLR_W = nbl_pkg::CH_LLR_W;
  localparam logic [LLR_W-1:0] SAT = LLR_W'(nbl_pkg::SAT);
  localparam int unsigned SPC = (LANES >= 8) ? 2 : 1;
  localparam int unsigned LOW_BITS = (P > nbl_pkg::P_GF64) ? P / 2 : 3;
  localparam int unsigned HIGH_BITS = P - LOW_BITS;
  localparam int unsigned GROUP_BITS = (HIGH_BITS > LOW_BITS) ? HIGH_BITS : LOW_BITS;
  localparam int unsigned SUM_W = nbl_pkg::clog2(GROUP_BITS * (1 << (LLR_W - 1)) + 1);
  localparam int unsigned PART_W = LLR_W + 1;
  localparam int unsigned TOTAL_W = PART_W + 1;
  localparam int unsigned FIRST_FIELD = nbl_pkg::P_GF16;
  localparam int unsigned STEP_W = 2;

  input logic clk;
  input logic rst_n;

  input logic exec_valid;
  output logic exec_ready;
  input nbl_pkg::job_t exec_job;

  output logic job_valid;
  input logic job_ready;
  output nbl_pkg::job_t job;

  output logic stage_rd_en;
  output logic [STAGE_ADDR_W-1:0] stage_rd_addr;
  input logic [STAGE_W-1:0] stage_rdata;
  output logic stage_release;

  output logic chan_valid;
  output logic [SYM_W-1:0] chan_sym;
  output full_t [SPC-1:0] chan_value;
  output logic chan_last;

  input logic out_hold;
  input logic [SYM_W-1:0] out_frontier;

  typedef enum logic [1:0] {
    IDLE,
    SETUP,
    STREAM,
    DRAIN
  } state_e;

  typedef enum logic [1:0] {
    KIND_NORMAL,
    KIND_ERASED,
    KIND_KNOWN
  } kind_e;

  state_e state;
  logic [STEP_W-1:0] step;
  logic exec_fire;

  // Job fields
  logic [nbl_pkg::FIELD_W-1:0] field_p;
  logic [nbl_pkg::Z_W-1:0] job_z;
  logic [nbl_pkg::ROW_COUNT_W-1:0] job_rows;
  logic [nbl_pkg::COL_COUNT_W-1:0] job_cols;
  logic [nbl_pkg::COL_COUNT_W-1:0] job_punct_cols;
  logic [SYM_W-1:0] job_short_syms;

  // Job geometry
  logic [nbl_pkg::COL_COUNT_W-1:0] column_operand;
  logic [SYM_W-1:0] column_product;
  logic [SYM_W-1:0] n_syms;
  logic [SYM_W-1:0] k_syms;
  logic [SYM_W-1:0] punct_end;
  logic [SYM_W-1:0] short_start;
  logic [SYM_W-1:0] end_sym;
  logic [SYM_W-1:0] last_row;

  // Issue
  logic [SYM_W-1:0] issue_sym;
  logic [SYM_W-1:0] issue_row;
  logic issue_last;
  logic issue_go;
  logic issue_allowed;
  logic read_valid;
  logic read_last;
  logic [SYM_W-1:0] read_sym;

  // Bit LLRs
  logic capture_valid;
  logic [SYM_W-1:0] capture_sym;
  logic [SPC-1:0][P-1:0][LLR_W-1:0] capture_llr;
  kind_e [SPC-1:0] read_kind;
  kind_e [SPC-1:0] capture_kind;

  // Partial sums and full channel vectors
  logic capture_last;
  logic partial_valid;
  logic partial_last;
  logic [SYM_W-1:0] partial_sym;
  kind_e [SPC-1:0] partial_kind;

  // Pass the job to the core and take the command with it
  assign job_valid = exec_valid && (state == IDLE);
  assign job = exec_job;
  assign exec_ready = job_ready && (state == IDLE);
  assign exec_fire = exec_valid && exec_ready;

  // Time-share the geometry multiplier
  always_comb begin
    unique case (step)
      STEP_W'(0): column_operand = job_cols;
      STEP_W'(1): column_operand = job_cols - nbl_pkg::COL_COUNT_W'(job_rows);
      default: column_operand = job_punct_cols;
    endcase
    column_product = SYM_W'(job_z) * SYM_W'(column_operand);
  end

  // Take the job and derive its geometry
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state <= IDLE;
      step <= '0;
      field_p <= '0;
      job_z <= '0;
      job_rows <= '0;
      job_cols <= '0;
      job_punct_cols <= '0;
      job_short_syms <= '0;
      n_syms <= '0;
      k_syms <= '0;
      punct_end <= '0;
      short_start <= '0;
      end_sym <= '0;
      last_row <= '0;
    end else begin
      unique case (state)
        IDLE: begin
          step <= '0;
          if (exec_fire) begin
            field_p <= exec_job.p;
            job_z <= exec_job.z;
            job_rows <= exec_job.rows;
            job_cols <= exec_job.cols;
            job_punct_cols <= exec_job.punct_cols;
            job_short_syms <= exec_job.short_syms;
            state <= SETUP;
          end
        end
        SETUP: begin
          step <= step + 1'b1;
          unique case (step)
            STEP_W'(0): n_syms <= column_product;
            STEP_W'(1): begin
              k_syms  <= column_product;
              end_sym <= (n_syms + SYM_W'(LANES - 1)) & ~SYM_W'(LANES - 1);
            end
            STEP_W'(2): begin
              punct_end <= column_product;
              short_start <= k_syms - job_short_syms;
              last_row <= (end_sym >> LANE_W) - 1'b1;
            end
            default: state <= STREAM;
          endcase
        end
        STREAM:  if (issue_go && issue_last) state <= DRAIN;
        DRAIN:   if (chan_valid && chan_last) state <= IDLE;
        default: state <= IDLE;
      endcase
    end
  end

  // Issue the staging reads of a row only once the row may be written. The lanes that truncate
  // the channel vectors cannot stall, and both conditions stay true once met, so a row issued is
  // a row the core takes. The last row waits until the previous output has read every row.
  assign issue_row = issue_sym >> LANE_W;
  assign issue_last = (issue_sym + SYM_W'(SPC) == end_sym);
  assign issue_allowed = !out_hold || ((issue_row < out_frontier) && (issue_row != last_row));
  assign issue_go = (state == STREAM) && (issue_sym < end_sym) && issue_allowed;
  assign stage_rd_en = issue_go;
  assign stage_rd_addr = STAGE_ADDR_W'(issue_sym >> 1);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      issue_sym  <= '0;
      read_valid <= 1'b0;
      read_last  <= 1'b0;
      read_sym   <= '0;
    end else begin
      if (state == SETUP) issue_sym <= '0;
      else if (issue_go) issue_sym <= issue_sym + SYM_W'(SPC);
      read_valid <= issue_go;
      read_last  <= issue_go && issue_last;
      read_sym   <= issue_sym;
    end
  end

  // Classify the symbols and capture their bit LLRs
  always_comb begin
    for (int unsigned j = 0; j < SPC; j++) begin
      logic [SYM_W-1:0] sym;
      sym = read_sym + SYM_W'(j);
      if (sym >= short_start && sym < k_syms) read_kind[j] = KIND_KNOWN;
      else if (sym < punct_end || sym >= n_syms) read_kind[j] = KIND_ERASED;
      else read_kind[j] = KIND_NORMAL;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      capture_valid <= 1'b0;
      capture_last  <= 1'b0;
      capture_sym   <= '0;
      capture_kind  <= '0;
    end else begin
      capture_valid <= read_valid;
      capture_last  <= read_last;
      capture_sym   <= read_sym;
      capture_kind  <= read_kind;
    end
  end

  always_ff @(posedge clk) begin
    for (int unsigned j = 0; j < SPC; j++) begin
      capture_llr[j] <= stage_rdata[(read_sym[0]+j)*P*LLR_W+:P*LLR_W];
    end
  end

  // Tabulate sums of disagreeing magnitudes over the low and high bit groups
  for (genvar j = 0; j < SPC; j++) begin : gen_symbol
    logic [P-1:0][SUM_W-1:0] agree;
    logic [P-1:0][SUM_W-1:0] differ;
    logic [(1<<LOW_BITS)-1:0][PART_W-1:0] partial_low;
    logic [(1<<HIGH_BITS)-1:0][PART_W-1:0] partial_high;
    logic [Q-1:0][LLR_W-1:0] by_poly;
    full_t value;

    // Split each bit LLR into the cost of a 0 and of a 1
    always_comb begin
      for (int unsigned b = 0; b < P; b++) begin
        logic [LLR_W-1:0] llr;
        logic [LLR_W-1:0] magnitude;
        llr = capture_llr[j][b];
        magnitude = llr[LLR_W-1] ? (LLR_W'(0) - llr) : llr;
        if (nbl_pkg::FIELD_W'(b) >= field_p) magnitude = '0;
        agree[b]  = llr[LLR_W-1] ? SUM_W'(magnitude) : '0;
        differ[b] = llr[LLR_W-1] ? '0 : SUM_W'(magnitude);
      end
    end

    for (genvar b = 0; b < LOW_BITS; b++) begin : gen_low
      logic [(2<<b)-1:0][SUM_W-1:0] table_bits;
      if (b == 0) begin : gen_first
        assign table_bits = {differ[0], agree[0]};
      end else begin : gen_next
        for (genvar x = 0; x < (1 << b); x++) begin : gen_entry
          assign table_bits[x] = gen_low[b-1].table_bits[x] + agree[b];
          assign table_bits[x+(1<<b)] = gen_low[b-1].table_bits[x] + differ[b];
        end
      end
    end

    for (genvar b = 0; b < HIGH_BITS; b++) begin : gen_high
      logic [(2<<b)-1:0][SUM_W-1:0] table_bits;
      if (b == 0) begin : gen_first
        assign table_bits = {differ[LOW_BITS], agree[LOW_BITS]};
      end else begin : gen_next
        for (genvar x = 0; x < (1 << b); x++) begin : gen_entry
          assign table_bits[x] = gen_high[b-1].table_bits[x] + agree[LOW_BITS+b];
          assign table_bits[x+(1<<b)] = gen_high[b-1].table_bits[x] + differ[LOW_BITS+b];
        end
      end
    end

    // Clamp each half above SAT, which keeps the sum above SAT in fewer bits
    always_ff @(posedge clk) begin
      for (int unsigned x = 0; x < (1 << LOW_BITS); x++) begin
        partial_low[x] <= {
          |gen_low[LOW_BITS-1].table_bits[x][SUM_W-1:LLR_W],
          gen_low[LOW_BITS-1].table_bits[x][LLR_W-1:0]
        };
      end
      for (int unsigned x = 0; x < (1 << HIGH_BITS); x++) begin
        partial_high[x] <= {
          |gen_high[HIGH_BITS-1].table_bits[x][SUM_W-1:LLR_W],
          gen_high[HIGH_BITS-1].table_bits[x][LLR_W-1:0]
        };
      end
    end

    // Combine the halves, saturate and reorder into power indices
    always_comb begin
      for (int unsigned x = 0; x < Q; x++) begin
        logic [TOTAL_W-1:0] total;
        total = TOTAL_W'(partial_low[x%(1<<LOW_BITS)]) + TOTAL_W'(partial_high[x>>LOW_BITS]);
        by_poly[x] = (total > TOTAL_W'(SAT)) ? SAT : total[LLR_W-1:0];
      end
    end

    always_ff @(posedge clk) begin
      for (int unsigned i = 0; i < Q; i++) begin
        logic [LLR_W-1:0] entry;
        entry = '0;
        for (int unsigned field = FIRST_FIELD; field <= P; field++) begin
          if (field_p == nbl_pkg::FIELD_W'(field) && i < (1 << field)) begin
            entry = by_poly[nbl_pkg::to_poly(nbl_pkg::FIELD_W'(field), nbl_pkg::P_MAX'(i))];
          end
        end
        unique case (partial_kind[j])
          KIND_KNOWN: value[i] <= (i == 0) ? '0 : SAT;
          KIND_ERASED: value[i] <= '0;
          default: value[i] <= entry;
        endcase
      end
    end

    assign chan_value[j] = value;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      partial_valid <= 1'b0;
      partial_last <= 1'b0;
      partial_sym <= '0;
      partial_kind <= '0;
      chan_valid <= 1'b0;
      chan_last <= 1'b0;
      chan_sym <= '0;
    end else begin
      partial_valid <= capture_valid;
      partial_last <= capture_last;
      partial_sym <= capture_sym;
      partial_kind <= capture_kind;
      chan_valid <= partial_valid;
      chan_last <= partial_last;
      chan_sym <= partial_sym;
    end
  end

  // Release the staging RAM once its last read has returned
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) stage_release <= 1'b0;
    else stage_release <= read_last;
  end

`ifndef SYNTHESIS
  logic [SYM_W-1:0] chan_row;

  assign chan_row = chan_sym >> LANE_W;

  // Command handshake
  assert property (@(posedge clk) disable iff (!rst_n) exec_valid && !exec_ready |=> exec_valid)
  else $error("nbl_symllr: exec command dropped");

  // Channel vectors in symbol order, aligned to the lanes, only within a job
  assert property (@(posedge clk) disable iff (!rst_n) chan_valid |-> state == STREAM || state == DRAIN)
  else $error("nbl_symllr: channel vector outside a job");
  assert property (@(posedge clk) disable iff (!rst_n) chan_valid |-> (SPC == 1 || !chan_sym[0])
      && chan_sym < end_sym && chan_last == (chan_sym + SYM_W'(SPC) == end_sym))
  else $error("nbl_symllr: channel vector out of place");

  // Staging RAM read only while it holds the job
  assert property (@(posedge clk) disable iff (!rst_n) stage_rd_en |-> state == STREAM)
  else $error("nbl_symllr: staging read outside a job");
  assert property (@(posedge clk) disable iff (!rst_n) stage_release |-> state == DRAIN)
  else $error("nbl_symllr: release before the last read");

  // Counters in range
  assert property (@(posedge clk) disable iff (!rst_n) (state == STREAM) |-> issue_sym <= end_sym
      && end_sym <= SYM_W'(nbl_pkg::N_MAX))
  else $error("nbl_symllr: symbol counter out of range");

  // A row once issued may still be written, and the last row waits for the previous output
  assert property (@(posedge clk) disable iff (!rst_n) chan_valid |-> !out_hold
      || ((chan_row < out_frontier) && (chan_row != last_row)))
  else $error("nbl_symllr: row %0d issued before the previous output read it", chan_row);

  // Count decode jobs of each field
  for (genvar field = FIRST_FIELD; field <= P; field++) begin : gen_field_cover
    int unsigned field_decode_hits = 0;
    field_decode :
    cover property (@(posedge clk) disable iff (!rst_n)
        exec_fire && exec_job.p == nbl_pkg::FIELD_W'(field))
      field_decode_hits++;
  end

  // Find channel vectors whose entries are all equal
  logic [SPC-1:0] chan_tied;
  always_comb begin
    for (int unsigned j = 0; j < SPC; j++) chan_tied[j] = chan_value[j] == {Q{chan_value[j][0]}};
  end

  // Count channel vectors of GF(256) tied among all 256 symbols
  int unsigned tied_all_256_hits = 0;
  tied_all_256 :
  cover property (@(posedge clk) disable iff (!rst_n)
      chan_valid && 32'(field_p) == nbl_pkg::P_GF256 && chan_tied != '0)
    tied_all_256_hits++;
`endif

endmodule

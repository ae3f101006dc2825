// Rate matching and HARQ combine

module nbl_ratemat #(
    parameter nbl_pkg::cfg_t CFG = nbl_pkg::CFG_DEFAULT,
    localparam int unsigned STAGE_WORDS = nbl_pkg::N_MAX / 2,
    localparam int unsigned STAGE_W = 2 * CFG.GF_PMAX * nbl_pkg::CH_LLR_W,
    localparam int unsigned STAGE_ADDR_W = $clog2(STAGE_WORDS)
) (
    clk,
    rst_n,
    stage_valid,
    stage_ready,
    stage_job,
    stage_done_valid,
    stage_done_err,
    llr_req_valid,
    llr_req_ready,
    llr_req_addr,
    llr_req_bytes,
    llr_data_valid,
    llr_data_ready,
    llr_data,
    llr_data_last,
    llr_done_valid,
    llr_done_err,
    llr_cancel,
    harq_req_valid,
    harq_req_ready,
    harq_req_addr,
    harq_req_bytes,
    harq_data_valid,
    harq_data_ready,
    harq_data,
    harq_data_last,
    harq_done_valid,
    harq_done_err,
    harq_cancel,
    wb_req_valid,
    wb_req_ready,
    wb_req_addr,
    wb_req_bytes,
    wb_data_valid,
    wb_data_ready,
    wb_data,
    wb_done_valid,
    wb_done_err,
    wb_cancel,
    stage_free,
    sym_release,
    enc_claim,
    enc_release,
    sym_rd_en,
    sym_rd_addr,
    enc_en,
    enc_we,
    enc_addr,
    enc_wdata,
    stage_rdata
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
  localparam int unsigned BEAT_BYTES = 16;
  localparam int unsigned BYTE_W = nbl_pkg::BYTE_W;
  localparam int unsigned BEAT_W = BYTE_W * BEAT_BYTES;
  localparam int unsigned BEAT_BYTE_W = $clog2(BEAT_BYTES);
  localparam int unsigned BYTES_W = 16;
  localparam int unsigned BEATS_W = BYTES_W - BEAT_BYTE_W;
  localparam int unsigned ADDR_W = nbl_pkg::ADDR_W;
  localparam int unsigned FIELD_W = nbl_pkg::FIELD_W;
  localparam int unsigned WORD_SYMS = STAGE_W / (P * LLR_W);
  localparam logic signed [LLR_W:0] LLR_MAX = (LLR_W + 1)'(31);
  localparam logic signed [LLR_W:0] LLR_MIN = -(LLR_W + 1)'(32);

  input logic clk;
  input logic rst_n;

  input logic stage_valid;
  output logic stage_ready;
  // Read only the staging fields of the job
  /* verilator lint_off UNUSEDSIGNAL */
  input nbl_pkg::job_t stage_job;
  /* verilator lint_on UNUSEDSIGNAL */
  output logic stage_done_valid;
  output logic stage_done_err;

  output logic llr_req_valid;
  input logic llr_req_ready;
  output logic [ADDR_W-1:0] llr_req_addr;
  output logic [BYTES_W-1:0] llr_req_bytes;
  input logic llr_data_valid;
  output logic llr_data_ready;
  input logic [BEAT_W-1:0] llr_data;
  input logic llr_data_last;
  input logic llr_done_valid;
  input logic llr_done_err;
  output logic llr_cancel;

  output logic harq_req_valid;
  input logic harq_req_ready;
  output logic [ADDR_W-1:0] harq_req_addr;
  output logic [BYTES_W-1:0] harq_req_bytes;
  input logic harq_data_valid;
  output logic harq_data_ready;
  input logic [BEAT_W-1:0] harq_data;
  input logic harq_data_last;
  input logic harq_done_valid;
  input logic harq_done_err;
  output logic harq_cancel;

  output logic wb_req_valid;
  input logic wb_req_ready;
  output logic [ADDR_W-1:0] wb_req_addr;
  output logic [BYTES_W-1:0] wb_req_bytes;
  output logic wb_data_valid;
  input logic wb_data_ready;
  output logic [BEAT_W-1:0] wb_data;
  input logic wb_done_valid;
  input logic wb_done_err;
  output logic wb_cancel;

  output logic stage_free;
  input logic sym_release;
  input logic enc_claim;
  input logic enc_release;
  input logic sym_rd_en;
  input logic [STAGE_ADDR_W-1:0] sym_rd_addr;
  input logic enc_en;
  input logic enc_we;
  input logic [STAGE_ADDR_W-1:0] enc_addr;
  input logic [STAGE_W-1:0] enc_wdata;
  output logic [STAGE_W-1:0] stage_rdata;

  typedef enum logic [2:0] {
    IDLE,
    SETUP,
    RUN,
    FINISH
  } state_e;

  typedef enum logic [1:0] {
    OWN_FREE,
    OWN_FILL,
    OWN_HELD,
    OWN_ENC
  } own_e;

  state_e state;
  own_e own;
  logic sizing;

  // Job fields
  logic job_combine;
  logic [ADDR_W-1:0] job_in_addr;
  logic [ADDR_W-1:0] job_harq_addr;

  // Job geometry
  logic geom_done;
  logic [FIELD_W-1:0] job_p;
  // Only the lengths are read
  /* verilator lint_off UNUSEDSIGNAL */
  logic [nbl_pkg::Z_W-1:0] job_z;
  logic [nbl_pkg::ROW_COUNT_W-1:0] job_rows;
  logic [nbl_pkg::COL_COUNT_W-1:0] info_cols;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [SYM_W-1:0] symbol_operand;
  logic [SYM_W+FIELD_W-1:0] byte_product;
  logic [SYM_W-1:0] n_syms;
  logic [SYM_W-1:0] k_syms;
  logic [SYM_W-1:0] punct_end;
  logic [SYM_W-1:0] short_start;
  logic [SYM_W-1:0] tx_syms;
  logic [BYTES_W-1:0] llr_bytes;
  logic [BYTES_W-1:0] mother_bytes;
  logic [BEATS_W-1:0] wb_beats;

  // Streams
  logic llr_pending;
  logic harq_pending;
  logic wb_pending;
  logic llr_open;
  logic harq_open;
  logic wb_open;
  logic stream_error;
  logic failed;
  logic abort;

  // Byte walk
  logic walking;
  logic [SYM_W-1:0] symbol;
  logic [FIELD_W-1:0] bit_index;
  logic symbol_short;
  logic symbol_punct;
  logic need_llr;
  logic need_harq;
  logic need_wb;
  logic advance;
  logic last_bit;
  logic last_byte;
  logic word_done;

  logic [BEAT_BYTE_W-1:0] llr_byte;
  logic [BEAT_BYTE_W-1:0] harq_byte;
  logic llr_pop;
  logic harq_pop;
  logic llr_release;
  logic harq_release;

  logic signed [LLR_W:0] llr_term;
  logic signed [LLR_W:0] harq_term;
  logic signed [LLR_W:0] sum;
  logic [LLR_W-1:0] combined;
  logic [WORD_SYMS-1:0][P-1:0][LLR_W-1:0] assembly;
  logic [WORD_SYMS-1:0][P-1:0][LLR_W-1:0] assembly_next;

  logic [BEAT_W-1:0] wb_beat;
  logic wb_full;
  logic [BEATS_W-1:0] wb_sent;
  logic wb_fire;

  // Staging RAM port
  logic ram_en;
  logic ram_we;
  logic [STAGE_ADDR_W-1:0] ram_addr;
  logic [STAGE_W-1:0] ram_wdata;
  logic fill_we;

  logic stage_fire;
  logic finish_ok;

  assign stage_fire  = stage_valid && stage_ready;
  assign stage_ready = (state == IDLE) && (own == OWN_FREE) && !enc_claim;
  assign stage_free  = (own == OWN_FREE);

  // Derive the code lengths, then the byte counts with one multiplier
  nbl_geom u_geom (
      .clk        (clk),
      .rst_n      (rst_n),
      .start      (stage_fire),
      .job        (stage_job),
      .done       (geom_done),
      .field_p    (job_p),
      .z          (job_z),
      .rows       (job_rows),
      .info_cols  (info_cols),
      .n_syms     (n_syms),
      .k_syms     (k_syms),
      .punct_end  (punct_end),
      .short_start(short_start),
      .tx_syms    (tx_syms)
  );

  assign symbol_operand = sizing ? tx_syms : n_syms;
  assign byte_product   = (SYM_W + FIELD_W)'(symbol_operand) * (SYM_W + FIELD_W)'(job_p);

  // Accept the job and size its streams
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state <= IDLE;
      sizing <= 1'b0;
      job_combine <= 1'b0;
      job_in_addr <= '0;
      job_harq_addr <= '0;
      llr_bytes <= '0;
      mother_bytes <= '0;
      wb_beats <= '0;
      llr_pending <= 1'b0;
      harq_pending <= 1'b0;
      wb_pending <= 1'b0;
    end else begin
      unique case (state)
        IDLE: begin
          sizing <= 1'b0;
          if (stage_fire) begin
            job_combine <= stage_job.combine;
            job_in_addr <= stage_job.in_addr;
            job_harq_addr <= stage_job.harq_addr;
            state <= SETUP;
          end
        end
        SETUP: begin
          if (geom_done) begin
            mother_bytes <= BYTES_W'(byte_product);
            sizing <= 1'b1;
          end else if (sizing) begin
            llr_bytes <= BYTES_W'(byte_product);
            wb_beats <= BEATS_W'((mother_bytes + BYTES_W'(BEAT_BYTES - 1)) >> 4);
            llr_pending <= (tx_syms != '0);
            harq_pending <= job_combine;
            wb_pending <= (job_harq_addr != '0);
            state <= RUN;
          end
        end
        RUN: begin
          if (llr_req_ready) llr_pending <= 1'b0;
          if (harq_req_ready) harq_pending <= 1'b0;
          if (wb_req_ready) wb_pending <= 1'b0;
          if (finish_ok) state <= FINISH;
        end
        FINISH:  state <= IDLE;
        default: state <= IDLE;
      endcase
    end
  end

  // Requests
  assign llr_req_valid = (state == RUN) && llr_pending;
  assign llr_req_addr = job_in_addr;
  assign llr_req_bytes = llr_bytes;
  assign harq_req_valid = (state == RUN) && harq_pending;
  assign harq_req_addr = job_harq_addr;
  assign harq_req_bytes = mother_bytes;
  assign wb_req_valid = (state == RUN) && wb_pending;
  assign wb_req_addr = job_harq_addr;
  assign wb_req_bytes = mother_bytes;

  // Take the error of an accepted stream in the cycle that the DMA shows it, long before the
  // stream ends, and stop the whole job on it
  assign stream_error = (llr_open && !llr_pending && llr_done_err) ||
      (harq_open && !harq_pending && harq_done_err) || (wb_open && !wb_pending && wb_done_err);
  assign abort = failed || stream_error;

  // Track open streams and errors
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      llr_open <= 1'b0;
      harq_open <= 1'b0;
      wb_open <= 1'b0;
      failed <= 1'b0;
    end else if (stage_fire) begin
      failed <= 1'b0;
    end else if (state == SETUP && sizing) begin
      llr_open  <= (tx_syms != '0);
      harq_open <= job_combine;
      wb_open   <= (job_harq_addr != '0);
    end else begin
      if (llr_done_valid) llr_open <= 1'b0;
      if (harq_done_valid) harq_open <= 1'b0;
      if (wb_done_valid) wb_open <= 1'b0;
      if (stream_error) failed <= 1'b1;
    end
  end

  // Cancel the other streams in the cycle of the error
  assign llr_cancel = abort && llr_open && !llr_pending;
  assign harq_cancel = abort && harq_open && !harq_pending;
  assign wb_cancel = abort && wb_open && !wb_pending;

  // Classify the symbol under the walk
  assign symbol_short = (symbol >= short_start) && (symbol < k_syms);
  assign symbol_punct = (symbol < punct_end);
  assign need_llr = !symbol_short && !symbol_punct;
  assign need_harq = job_combine;
  assign need_wb = (job_harq_addr != '0);

  // Step one bit LLR when every stream has room
  assign advance = walking && !abort && (!need_llr || llr_data_valid)
      && (!need_harq || harq_data_valid) && (!need_wb || !wb_full || wb_data_ready);
  assign llr_pop = advance && need_llr;
  assign harq_pop = advance && need_harq;
  assign last_bit = (bit_index == job_p - FIELD_W'(1));
  assign last_byte = last_bit && (symbol == n_syms - 1'b1);
  assign word_done = last_bit && (symbol[0] || last_byte);

  // Take bytes from the presented beats in place, release each beat after its last byte
  // (the final LLR of the mother codeword is always transmitted), drain after an error
  assign llr_release = llr_pop && ((llr_byte == BEAT_BYTE_W'(BEAT_BYTES - 1)) || last_byte);
  assign harq_release = harq_pop && ((harq_byte == BEAT_BYTE_W'(BEAT_BYTES - 1)) || last_byte);
  assign llr_data_ready = abort ? llr_open : llr_release;
  assign harq_data_ready = abort ? harq_open : harq_release;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      llr_byte  <= '0;
      harq_byte <= '0;
    end else if (state == SETUP) begin
      llr_byte  <= '0;
      harq_byte <= '0;
    end else begin
      if (llr_pop) llr_byte <= llr_byte + 1'b1;
      if (harq_pop) harq_byte <= harq_byte + 1'b1;
    end
  end

  // Combine with saturation
  always_comb begin
    llr_term = need_llr ? (LLR_W + 1)'($signed(llr_data[BYTE_W*llr_byte+:LLR_W])) : '0;
    harq_term = need_harq ? (LLR_W + 1)'($signed(harq_data[BYTE_W*harq_byte+:LLR_W])) : '0;
    sum = llr_term + harq_term;
    if (sum > LLR_MAX) combined = LLR_MAX[LLR_W-1:0];
    else if (sum < LLR_MIN) combined = LLR_MIN[LLR_W-1:0];
    else combined = sum[LLR_W-1:0];
  end

  // Place the LLR in the two-symbol word
  always_comb begin
    assembly_next = assembly;
    assembly_next[symbol[0]][bit_index] = combined;
  end

  // Walk the mother codeword. Clear walking at the first error, because failed clears when the next
  // job is taken, and a walk left set would then run in its first SETUP cycle against its geometry.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walking <= 1'b0;
      symbol <= '0;
      bit_index <= '0;
      assembly <= '0;
    end else if (state == SETUP) begin
      walking <= sizing;
      symbol <= '0;
      bit_index <= '0;
      assembly <= '0;
    end else if (abort) begin
      walking <= 1'b0;
    end else if (advance) begin
      if (last_byte) walking <= 1'b0;
      if (last_bit) begin
        bit_index <= '0;
        symbol <= symbol + 1'b1;
      end else begin
        bit_index <= bit_index + 1'b1;
      end
      assembly <= word_done ? '0 : assembly_next;
    end
  end

  assign fill_we = advance && word_done;

  // Assemble write-back beats
  assign wb_data_valid = abort ? (wb_open && !wb_pending && (wb_sent != wb_beats)) : wb_full;
  assign wb_data = wb_beat;
  assign wb_fire = wb_data_valid && wb_data_ready;

  nbl_beat_pack #(
      .BEAT_BYTES(BEAT_BYTES)
  ) u_pack (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (state == SETUP),
      .push     (advance && need_wb),
      .push_byte({{(8 - LLR_W) {combined[LLR_W-1]}}, combined}),
      .push_last(last_byte),
      .pop      (wb_fire),
      .full     (wb_full),
      .beat     (wb_beat)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) wb_sent <= '0;
    else if (state == SETUP) wb_sent <= '0;
    else if (wb_fire) wb_sent <= wb_sent + 1'b1;
  end

  // Finish when the walk, the write-back and every response are done
  assign finish_ok = (state == RUN) && !llr_pending && !harq_pending && !wb_pending && !llr_open
      && !harq_open && !wb_open && (failed || (!walking && !wb_full
      && (!need_wb || (wb_sent == wb_beats))));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_done_valid <= 1'b0;
      stage_done_err   <= 1'b0;
    end else begin
      stage_done_valid <= finish_ok;
      stage_done_err   <= finish_ok && failed;
    end
  end

  // Hand the staging RAM between owners
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      own <= OWN_FREE;
    end else begin
      unique case (own)
        OWN_FREE: begin
          if (stage_fire) own <= OWN_FILL;
          else if (enc_claim) own <= OWN_ENC;
        end
        OWN_FILL: begin
          if (abort) own <= OWN_FREE;
          else if (finish_ok) own <= OWN_HELD;
        end
        OWN_HELD: if (sym_release) own <= OWN_FREE;
        OWN_ENC:  if (enc_release) own <= OWN_FREE;
        default:  own <= OWN_FREE;
      endcase
    end
  end

  // Route the owner to the RAM
  always_comb begin
    ram_en   = 1'b0;
    ram_we   = 1'b0;
    ram_addr = symbol[SYM_W-1:1];
    unique case (own)
      OWN_FILL: begin
        ram_en = fill_we;
        ram_we = 1'b1;
      end
      OWN_HELD: begin
        ram_en   = sym_rd_en;
        ram_addr = sym_rd_addr;
      end
      OWN_ENC: begin
        ram_en   = enc_en;
        ram_we   = enc_we;
        ram_addr = enc_addr;
      end
      default: ;
    endcase
    ram_wdata = (own == OWN_ENC) ? enc_wdata : STAGE_W'(assembly_next);
  end

  nbl_ram_1p #(
      .WORDS(STAGE_WORDS),
      .WIDTH(STAGE_W)
  ) u_stage_ram (
      .clk  (clk),
      .en   (ram_en),
      .we   (ram_we),
      .addr (ram_addr),
      .wdata(ram_wdata),
      .rdata(stage_rdata)
  );

`ifndef SYNTHESIS
  logic llr_last_seen;
  logic harq_last_seen;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      llr_last_seen  <= 1'b0;
      harq_last_seen <= 1'b0;
    end else if (state == SETUP) begin
      llr_last_seen  <= 1'b0;
      harq_last_seen <= 1'b0;
    end else begin
      if (llr_data_valid && llr_data_ready && llr_data_last) llr_last_seen <= 1'b1;
      if (harq_data_valid && harq_data_ready && harq_data_last) harq_last_seen <= 1'b1;
    end
  end

  // Command and request handshakes
  assert property (@(posedge clk) disable iff (!rst_n) stage_valid && !stage_ready |=> stage_valid)
  else $error("nbl_ratemat: stage command dropped");
  assert property (@(posedge clk) disable iff (!rst_n) llr_req_valid && !llr_req_ready
      |=> llr_req_valid && $stable(
      llr_req_bytes
  ))
  else $error("nbl_ratemat: LLR request dropped");
  assert property (@(posedge clk) disable iff (!rst_n) harq_req_valid && !harq_req_ready
      |=> harq_req_valid && $stable(
      harq_req_bytes
  ))
  else $error("nbl_ratemat: HARQ request dropped");
  assert property (@(posedge clk) disable iff (!rst_n) wb_req_valid && !wb_req_ready
      |=> wb_req_valid && $stable(
      wb_req_bytes
  ))
  else $error("nbl_ratemat: write-back request dropped");
  assert property (@(posedge clk) disable iff (!rst_n) wb_data_valid && !wb_data_ready && !abort
      |=> abort || (wb_data_valid && $stable(
      wb_data
  )))
  else $error("nbl_ratemat: write-back beat dropped");

  // Beats taken in place must hold still until released
  assert property (@(posedge clk) disable iff (!rst_n) llr_data_valid && !llr_data_ready
      |=> llr_data_valid && $stable(
      llr_data
  ))
  else $error("nbl_ratemat: LLR beat changed before its release");
  assert property (@(posedge clk) disable iff (!rst_n) harq_data_valid && !harq_data_ready
      |=> harq_data_valid && $stable(
      harq_data
  ))
  else $error("nbl_ratemat: HARQ beat changed before its release");

  // Responses only on open streams, data only before the last beat
  assert property (@(posedge clk) disable iff (!rst_n) llr_done_valid |-> llr_open && !llr_pending)
  else $error("nbl_ratemat: LLR done without a request");
  assert property (@(posedge clk) disable iff (!rst_n) harq_done_valid
      |-> harq_open && !harq_pending)
  else $error("nbl_ratemat: HARQ done without a request");
  assert property (@(posedge clk) disable iff (!rst_n) wb_done_valid |-> wb_open && !wb_pending)
  else $error("nbl_ratemat: write-back done without a request");
  assert property (@(posedge clk) disable iff (!rst_n) llr_data_valid
      |-> llr_open && !llr_last_seen)
  else $error("nbl_ratemat: LLR beat outside the stream");
  assert property (@(posedge clk) disable iff (!rst_n) harq_data_valid
      |-> harq_open && !harq_last_seen)
  else $error("nbl_ratemat: HARQ beat outside the stream");

  // Staging RAM ownership
  assert property (@(posedge clk) disable iff (!rst_n) sym_rd_en |-> own == OWN_HELD)
  else $error("nbl_ratemat: staging RAM read without ownership");
  assert property (@(posedge clk) disable iff (!rst_n) sym_release |-> own == OWN_HELD)
  else $error("nbl_ratemat: release of a staging RAM that is not held");
  assert property (@(posedge clk) disable iff (!rst_n) enc_en || enc_release |-> own == OWN_ENC)
  else $error("nbl_ratemat: encoder access without ownership");
  assert property (@(posedge clk) disable iff (!rst_n) enc_claim
      |-> own == OWN_FREE && !stage_valid)
  else $error("nbl_ratemat: encoder claim of a busy staging RAM");
  assert property (@(posedge clk) disable iff (!rst_n) fill_we |-> own == OWN_FILL)
  else $error("nbl_ratemat: staging write without ownership");

  // Counters in range
  assert property (@(posedge clk) disable iff (!rst_n) walking |-> symbol < n_syms
      && bit_index < job_p)
  else $error("nbl_ratemat: walk out of range");
  assert property (@(posedge clk) disable iff (!rst_n) llr_release && !failed
      |-> (llr_byte == BEAT_BYTE_W'(BEAT_BYTES - 1)) || llr_data_last)
  else $error("nbl_ratemat: LLR beat released early");
  assert property (@(posedge clk) disable iff (!rst_n) harq_release && !failed
      |-> (harq_byte == BEAT_BYTE_W'(BEAT_BYTES - 1)) || harq_data_last)
  else $error("nbl_ratemat: HARQ beat released early");
  assert property (@(posedge clk) disable iff (!rst_n) (state == RUN) |-> wb_sent <= wb_beats)
  else $error("nbl_ratemat: too many write-back beats");
  assert property (@(posedge clk) disable iff (!rst_n) (state == RUN)
      |-> n_syms <= SYM_W'(nbl_pkg::N_MAX)
      && job_p <= FIELD_W'(P))
  else $error("nbl_ratemat: job outside the envelope");

  // Abort: from the first error the walk stops, the other accepted streams are cancelled in the
  // same cycle, and the staging RAM is free in the next
  assert property (@(posedge clk) disable iff (!rst_n) abort |-> !advance && !fill_we)
  else $error("nbl_ratemat: walk goes on after an error");
  assert property (@(posedge clk) disable iff (!rst_n) walking |-> state == RUN && !failed)
  else $error("nbl_ratemat: walk outside a running job");
  assert property (@(posedge clk) disable iff (!rst_n) finish_ok |-> !wb_full)
  else $error("nbl_ratemat: write-back beat left at the end of a job");
  assert property (@(posedge clk) disable iff (!rst_n) abort
      |-> (llr_cancel || !llr_open || llr_pending) && (harq_cancel || !harq_open || harq_pending)
      && (wb_cancel || !wb_open || wb_pending))
  else $error("nbl_ratemat: stream left running after an error");
  assert property (@(posedge clk) disable iff (!rst_n) abort && (own == OWN_FILL)
      |=> own == OWN_FREE)
  else $error("nbl_ratemat: staging RAM held after an error");
`endif

endmodule

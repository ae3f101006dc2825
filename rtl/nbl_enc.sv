// Systematic QC encoder

module nbl_enc #(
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
    slot_geom,
    table_req_valid,
    table_req_slot,
    table_req_index,
    table_rsp_valid,
    table_rsp_entry,
    info_req_valid,
    info_req_ready,
    info_req_addr,
    info_req_bytes,
    info_data_valid,
    info_data_ready,
    info_data,
    info_data_last,
    info_done_valid,
    info_done_err,
    info_cancel,
    cw_req_valid,
    cw_req_ready,
    cw_req_addr,
    cw_req_bytes,
    cw_data_valid,
    cw_data_ready,
    cw_data,
    cw_done_valid,
    cw_done_err,
    cw_cancel,
    stage_free,
    stage_claim,
    stage_release,
    stage_en,
    stage_we,
    stage_addr,
    stage_wdata,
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
  localparam int unsigned Z_W = nbl_pkg::Z_W;
  localparam int unsigned CIRC_W = nbl_pkg::CIRC_W;
  localparam int unsigned COL_W = nbl_pkg::COL_W;
  localparam int unsigned COL_COUNT_W = nbl_pkg::COL_COUNT_W;
  localparam int unsigned ROW_COUNT_W = nbl_pkg::ROW_COUNT_W;
  localparam int unsigned FIELD_W = nbl_pkg::FIELD_W;
  localparam int unsigned EXP_W = nbl_pkg::EXP_W;
  localparam int unsigned SLOTS = nbl_pkg::SLOTS;
  localparam int unsigned SLOT_W = nbl_pkg::SLOT_W;
  localparam int unsigned HALVES = 2;
  localparam int unsigned HALF_W = STAGE_W / HALVES;
  localparam int unsigned BYTE_W = 8;
  localparam int unsigned BEAT_BYTES = 16;
  localparam int unsigned BEAT_W = BYTE_W * BEAT_BYTES;
  localparam int unsigned BYTE_INDEX_W = nbl_pkg::clog2(BEAT_BYTES);
  localparam int unsigned BYTES_W = nbl_pkg::BYTES_W;
  localparam int unsigned ADDR_W = CFG.AXI_ADDR_W;
  localparam int unsigned STATE_W = 3;

  input logic clk;
  input logic rst_n;

  input logic stage_valid;
  output logic stage_ready;
  // Read only the encoding fields of the job
  /* verilator lint_off UNUSEDSIGNAL */
  input nbl_pkg::job_t stage_job;
  /* verilator lint_on UNUSEDSIGNAL */
  output logic stage_done_valid;
  output logic stage_done_err;

  // Only the entry count of the geometry is read, the job carries the rest
  /* verilator lint_off UNUSEDSIGNAL */
  input nbl_pkg::geom_t [SLOTS-1:0] slot_geom;
  /* verilator lint_on UNUSEDSIGNAL */
  output logic table_req_valid;
  output logic [SLOT_W-1:0] table_req_slot;
  output logic [CIRC_W-1:0] table_req_index;
  input logic table_rsp_valid;
  input nbl_pkg::entry_t table_rsp_entry;

  output logic info_req_valid;
  input logic info_req_ready;
  output logic [ADDR_W-1:0] info_req_addr;
  output logic [BYTES_W-1:0] info_req_bytes;
  input logic info_data_valid;
  output logic info_data_ready;
  input logic [BEAT_W-1:0] info_data;
  input logic info_data_last;
  input logic info_done_valid;
  input logic info_done_err;
  output logic info_cancel;

  output logic cw_req_valid;
  input logic cw_req_ready;
  output logic [ADDR_W-1:0] cw_req_addr;
  output logic [BYTES_W-1:0] cw_req_bytes;
  output logic cw_data_valid;
  input logic cw_data_ready;
  output logic [BEAT_W-1:0] cw_data;
  input logic cw_done_valid;
  input logic cw_done_err;
  output logic cw_cancel;

  input logic stage_free;
  output logic stage_claim;
  output logic stage_release;
  output logic stage_en;
  output logic stage_we;
  output logic [STAGE_ADDR_W-1:0] stage_addr;
  output logic [STAGE_W-1:0] stage_wdata;
  input logic [STAGE_W-1:0] stage_rdata;

  typedef enum logic [STATE_W-1:0] {
    IDLE,
    SETUP,
    LOAD,
    MAC,
    DRAIN,
    OUTPUT,
    FINISH
  } state_e;

  state_e state;
  logic stage_fire;
  logic failed;

  // Job fields
  logic [SLOT_W-1:0] job_slot;
  logic [ADDR_W-1:0] job_in_addr;
  logic [ADDR_W-1:0] job_out_addr;
  logic [CIRC_W-1:0] job_entries;

  // Job geometry
  logic geom_done;
  logic [FIELD_W-1:0] field_p;
  logic [Z_W-1:0] job_z;
  logic [ROW_COUNT_W-1:0] job_rows;
  logic [SYM_W-1:0] n_syms;
  logic [SYM_W-1:0] k_syms;
  logic [SYM_W-1:0] punct_end;
  logic [SYM_W-1:0] short_start;
  logic [SYM_W-1:0] cw_syms;
  logic [COL_COUNT_W-1:0] info_cols;
  logic [P-1:0] order;

  // Codeword placement
  logic [SYM_W-1:0] place_sym;
  logic [HALVES-1:0][P-1:0] assembly;
  logic place_valid;
  logic [P-1:0] place_index;
  logic place_flush;
  logic write_now;
  logic [STAGE_ADDR_W-1:0] write_addr;

  // Information load
  logic info_pending;
  logic info_open;
  logic [BYTE_INDEX_W-1:0] info_byte;
  logic info_need;
  logic info_pop;
  logic info_release;
  logic load_step;

  // Block-row walk
  logic scan_done;
  logic row_last;
  logic [P-1:0] diag_inverse;
  logic walk_valid;
  logic [COL_W-1:0] walk_column;
  logic [Z_W-1:0] walk_shift;
  logic [P-1:0] walk_exponent;
  logic walk_first;
  logic walk_last;
  logic walk_diag;
  logic walk_row_last;
  logic [Z_W-1:0] walk_check_row;
  logic front_go;
  logic front_last;

  // Multiply-accumulate pipeline
  logic mac_read;
  logic [STAGE_ADDR_W-1:0] mac_addr;
  logic mac_busy;
  logic par_valid;
  logic [P-1:0] par_index;
  logic [Z_W-1:0] parity_count;
  logic pipe_empty;

  // Codeword output
  logic cw_pending;
  logic cw_open;
  logic [SYM_W-1:0] out_sym;
  logic [SYM_W-1:0] out_next;
  logic [SYM_W-1:0] out_first;
  logic out_active;
  logic word_ready;
  logic out_read;
  logic output_start;
  logic [SYM_W-1:0] out_read_sym;
  logic emit_go;
  logic emit_valid;
  logic [P-1:0] emit_index;
  logic emit_last;
  logic emit_take;
  logic [BEAT_W-1:0] cw_beat;
  logic cw_full;
  logic output_done;

  assign stage_ready = (state == IDLE) && stage_free;
  assign stage_fire  = stage_valid && stage_ready;
  assign stage_claim = stage_fire;

  // Derive the code lengths
  nbl_geom u_geom (
      .clk        (clk),
      .rst_n      (rst_n),
      .start      (stage_fire),
      .job        (stage_job),
      .done       (geom_done),
      .field_p    (field_p),
      .z          (job_z),
      .rows       (job_rows),
      .info_cols  (info_cols),
      .n_syms     (n_syms),
      .k_syms     (k_syms),
      .punct_end  (punct_end),
      .short_start(short_start),
      .tx_syms    (cw_syms)
  );

  // Skip the shortened information symbols on output
  assign out_first = (punct_end == short_start) ? k_syms : punct_end;
  assign out_next  = (out_sym + 1'b1 == short_start) ? k_syms : out_sym + 1'b1;

  // Sequence the job
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state <= IDLE;
      job_slot <= '0;
      job_in_addr <= '0;
      job_out_addr <= '0;
      job_entries <= '0;
      order <= '0;
      info_pending <= 1'b0;
      cw_pending <= 1'b0;
    end else begin
      unique case (state)
        IDLE: begin
          if (stage_fire) begin
            job_slot <= stage_job.slot;
            job_in_addr <= stage_job.in_addr;
            job_out_addr <= stage_job.out_addr;
            job_entries <= slot_geom[stage_job.slot].entries;
            state <= SETUP;
          end
        end
        SETUP: begin
          if (geom_done) begin
            order <= P'((1 << field_p) - 1);
            info_pending <= (short_start != '0);
            state <= LOAD;
          end
        end
        LOAD: begin
          if (info_req_ready) info_pending <= 1'b0;
          if (failed) state <= FINISH;
          else if ((place_sym == k_syms) && !info_pending && !info_open && !write_now && scan_done)
          begin
            state <= MAC;
          end
        end
        MAC: if (front_go && front_last) state <= DRAIN;
        DRAIN: begin
          if (pipe_empty) begin
            if (row_last) begin
              cw_pending <= 1'b1;
              state <= OUTPUT;
            end else begin
              state <= MAC;
            end
          end
        end
        OUTPUT: begin
          if (cw_req_ready) cw_pending <= 1'b0;
          if (output_done) state <= FINISH;
        end
        FINISH: state <= IDLE;
        default: state <= IDLE;
      endcase
    end
  end

  // Report the job and return the staging RAM
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_done_valid <= 1'b0;
      stage_done_err <= 1'b0;
      stage_release <= 1'b0;
    end else begin
      stage_done_valid <= (state == FINISH);
      stage_done_err <= (state == FINISH) && failed;
      stage_release <= (state == FINISH);
    end
  end

  // Track the streams and their errors
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      info_open <= 1'b0;
      cw_open <= 1'b0;
      failed <= 1'b0;
    end else if (stage_fire) begin
      failed <= 1'b0;
    end else begin
      if ((state == SETUP) && geom_done) info_open <= (short_start != '0);
      else if (info_done_valid) info_open <= 1'b0;
      if (output_start) cw_open <= 1'b1;
      else if (cw_done_valid) cw_open <= 1'b0;
      if ((info_done_valid && info_done_err) || (cw_done_valid && cw_done_err)) failed <= 1'b1;
    end
  end

  assign info_req_valid = (state == LOAD) && info_pending;
  assign info_req_addr = job_in_addr;
  assign info_req_bytes = BYTES_W'(short_start);
  assign info_cancel = 1'b0;
  assign cw_req_valid = (state == OUTPUT) && cw_pending;
  assign cw_req_addr = job_out_addr;
  assign cw_req_bytes = BYTES_W'(cw_syms);
  assign cw_cancel = 1'b0;

  // Load information symbols, then zeros for the shortened ones. Bytes are taken from the
  // presented beat in place, and the beat is released after its last byte.
  assign info_need = (place_sym < short_start);
  assign load_step = (state == LOAD) && !failed && (place_sym != k_syms)
      && (!info_need || info_data_valid);
  assign info_pop = load_step && info_need;
  assign info_release = info_pop && ((info_byte == BYTE_INDEX_W'(BEAT_BYTES - 1))
      || (place_sym == short_start - 1'b1));
  assign info_data_ready = (state == LOAD) && (failed ? info_open : info_release);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      info_byte <= '0;
    end else if (state == SETUP) begin
      info_byte <= '0;
    end else if (info_pop) begin
      info_byte <= info_byte + 1'b1;
    end
  end

  // Walk the block rows of the code table
  nbl_enc_walk #(
      .CFG(CFG)
  ) u_walk (
      .clk            (clk),
      .rst_n          (rst_n),
      .clear          (stage_fire || (state == FINISH)),
      .scan_start     ((state == SETUP) && geom_done),
      .job_slot       (job_slot),
      .job_entries    (job_entries),
      .job_z          (job_z),
      .job_rows       (job_rows),
      .info_cols      (info_cols),
      .order          (order),
      .scan_done      (scan_done),
      .row_next       ((state == DRAIN) && pipe_empty),
      .row_last       (row_last),
      .diag_inverse   (diag_inverse),
      .ent_valid      (walk_valid),
      .ent_take       (front_go),
      .ent_column     (walk_column),
      .ent_shift      (walk_shift),
      .ent_exponent   (walk_exponent),
      .ent_first      (walk_first),
      .ent_last       (walk_last),
      .ent_diag       (walk_diag),
      .ent_row_last   (walk_row_last),
      .ent_check_row  (walk_check_row),
      .table_req_valid(table_req_valid),
      .table_req_slot (table_req_slot),
      .table_req_index(table_req_index),
      .table_rsp_valid(table_rsp_valid),
      .table_rsp_entry(table_rsp_entry)
  );

  assign front_go   = (state == MAC) && walk_valid && !write_now;
  assign front_last = walk_row_last;

  // Multiply and accumulate the row sums
  nbl_enc_mac #(
      .CFG(CFG)
  ) u_mac (
      .clk         (clk),
      .rst_n       (rst_n),
      .field_p     (field_p),
      .job_z       (job_z),
      .hold        (write_now),
      .take        (front_go),
      .column      (walk_column),
      .shift       (walk_shift),
      .exponent    (walk_exponent),
      .first       (walk_first),
      .last        (walk_last),
      .diag        (walk_diag),
      .check_row   (walk_check_row),
      .stage_rdata (stage_rdata),
      .read_valid  (mac_read),
      .read_addr   (mac_addr),
      .parity_valid(par_valid),
      .parity_index(par_index),
      .busy        (mac_busy)
  );

  // Divide by the diagonal coefficient and place the parity symbol
  always_comb begin
    place_valid = 1'b0;
    place_index = '0;
    place_flush = 1'b0;
    if (state == LOAD) begin
      place_valid = load_step;
      place_index = info_need ?
          P'(nbl_pkg::to_index(field_p, EXP_W'(info_data[BYTE_W*info_byte+:P] & order))) : '0;
      place_flush = (place_sym == k_syms - 1'b1);
    end else begin
      place_valid = par_valid;
      place_index = P'(nbl_pkg::gf_scale(field_p, EXP_W'(par_index), EXP_W'(diag_inverse)));
      place_flush = (parity_count == job_z - 1'b1);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      place_sym <= '0;
      parity_count <= '0;
      write_now <= 1'b0;
      write_addr <= '0;
    end else if (state == SETUP) begin
      place_sym <= '0;
      parity_count <= '0;
      write_now <= 1'b0;
    end else begin
      write_now <= place_valid && (place_sym[0] || place_flush);
      if (place_valid) begin
        place_sym  <= place_sym + 1'b1;
        write_addr <= STAGE_ADDR_W'(place_sym >> 1);
        if (state != LOAD) parity_count <= place_flush ? '0 : parity_count + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (place_valid) assembly[place_sym[0]] <= place_index;
  end

  assign pipe_empty = !mac_busy && !write_now;

  // Read the codeword back in transmitted order
  assign emit_take = emit_valid && (!cw_full || cw_data_ready);
  assign emit_go = (state == OUTPUT) && out_active && word_ready && (!emit_valid || emit_take);
  assign output_start = (state == DRAIN) && pipe_empty && row_last;
  assign out_read = output_start
      || (emit_go && (out_next != n_syms) && (out_next[SYM_W-1:1] != out_sym[SYM_W-1:1]));
  assign out_read_sym = output_start ? out_first : out_next;
  assign output_done = !cw_pending && !cw_open && !out_active && !emit_valid && !cw_full;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_sym <= '0;
      out_active <= 1'b0;
      word_ready <= 1'b0;
      emit_valid <= 1'b0;
      emit_last <= 1'b0;
    end else if (output_start) begin
      out_sym <= out_first;
      out_active <= 1'b1;
      word_ready <= 1'b1;
      emit_valid <= 1'b0;
    end else begin
      if (emit_go) begin
        out_sym <= out_next;
        if (out_next == n_syms) out_active <= 1'b0;
        emit_last <= (out_next == n_syms);
      end
      if (emit_go) emit_valid <= 1'b1;
      else if (emit_take) emit_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (emit_go) emit_index <= stage_rdata[out_sym[0]*HALF_W+:P];
  end

  // Pack codeword bytes into beats
  nbl_beat_pack #(
      .BEAT_BYTES(BEAT_BYTES)
  ) u_pack (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (state == SETUP),
      .push     (emit_take),
      .push_byte(BYTE_W'(nbl_pkg::to_poly(field_p, EXP_W'(emit_index)))),
      .push_last(emit_last),
      .pop      (cw_data_valid && cw_data_ready),
      .full     (cw_full),
      .beat     (cw_beat)
  );

  assign cw_data_valid = cw_full;
  assign cw_data = cw_beat;

  // Share the staging RAM port between the phases
  always_comb begin
    stage_en = 1'b0;
    stage_we = 1'b0;
    stage_addr = out_read ? STAGE_ADDR_W'(out_read_sym >> 1) : mac_addr;
    stage_wdata = '0;
    for (int unsigned half = 0; half < HALVES; half++) begin
      stage_wdata[half*HALF_W+:P] = assembly[half];
    end
    if (write_now) begin
      stage_en   = 1'b1;
      stage_we   = 1'b1;
      stage_addr = write_addr;
    end else if (mac_read || out_read) begin
      stage_en = 1'b1;
    end
  end

`ifndef SYNTHESIS
  logic info_last_seen;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) info_last_seen <= 1'b0;
    else if (state == SETUP) info_last_seen <= 1'b0;
    else if (info_data_valid && info_data_ready && info_data_last) info_last_seen <= 1'b1;
  end

  // Command and port handshakes
  assert property (@(posedge clk) disable iff (!rst_n) stage_valid && !stage_ready |=> stage_valid)
  else $error("nbl_enc: stage command dropped");
  assert property (@(posedge clk) disable iff (!rst_n) info_req_valid && !info_req_ready
      |=> info_req_valid && $stable(
      info_req_bytes
  ))
  else $error("nbl_enc: information request dropped");
  assert property (@(posedge clk) disable iff (!rst_n) cw_req_valid && !cw_req_ready
      |=> cw_req_valid && $stable(
      cw_req_bytes
  ))
  else $error("nbl_enc: codeword request dropped");
  assert property (@(posedge clk) disable iff (!rst_n) cw_data_valid && !cw_data_ready
      |=> cw_data_valid && $stable(
      cw_data
  ))
  else $error("nbl_enc: codeword beat dropped");
  assert property (@(posedge clk) disable iff (!rst_n) info_done_valid
      |-> info_open && !info_pending)
  else $error("nbl_enc: information done without a request");
  assert property (@(posedge clk) disable iff (!rst_n) cw_done_valid |-> cw_open && !cw_pending)
  else $error("nbl_enc: codeword done without a request");
  assert property (@(posedge clk) disable iff (!rst_n) info_data_valid
      |-> info_open && !info_last_seen)
  else $error("nbl_enc: information beat outside the stream");
  assert property (@(posedge clk) disable iff (!rst_n) info_data_valid && !info_data_ready
      |=> info_data_valid && $stable(
      info_data
  ))
  else $error("nbl_enc: information beat changed before its release");
  assert property (@(posedge clk) disable iff (!rst_n) info_release && !failed
      |-> (info_byte == BYTE_INDEX_W'(BEAT_BYTES - 1)) || info_data_last)
  else $error("nbl_enc: information beat released early");

  // Staging RAM only between claim and release, one access per cycle
  assert property (@(posedge clk) disable iff (!rst_n) stage_en
      |-> (state != IDLE) && (state != SETUP)
      && (state != FINISH))
  else $error("nbl_enc: staging access without ownership");
  assert property (@(posedge clk) disable iff (!rst_n) !(write_now && out_read))
  else $error("nbl_enc: staging write and read in one cycle");
  assert property (@(posedge clk) disable iff (!rst_n) (state == LOAD) |-> !mac_read && !out_read)
  else $error("nbl_enc: read during the load");

  // Counters in range
  assert property (@(posedge clk) disable iff (!rst_n) place_valid |-> place_sym < n_syms)
  else $error("nbl_enc: placement past the codeword");
  assert property (@(posedge clk) disable iff (!rst_n) front_go |-> walk_check_row < job_z)
  else $error("nbl_enc: walk out of range");
  assert property (@(posedge clk) disable iff (!rst_n) (state == OUTPUT) && out_active
      |-> out_sym < n_syms && !((out_sym >= short_start) && (out_sym < k_syms)))
  else $error("nbl_enc: output symbol not transmitted");
  assert property (@(posedge clk) disable iff (!rst_n) mac_busy |-> (state == MAC)
      || (state == DRAIN))
  else $error("nbl_enc: parity outside a block row");
`endif

endmodule

// Kamsack-LDPC top level

module nbl_top #(
    parameter nbl_pkg::cfg_t CFG = nbl_pkg::CFG_DEFAULT,
    parameter type lite_req_t = nbl_pkg::lite_req_t,
    parameter type lite_rsp_t = nbl_pkg::lite_rsp_t,
    parameter type axi_req_t = nbl_pkg::axi_req_t,
    parameter type axi_rsp_t = nbl_pkg::axi_rsp_t
) (
    input  logic      clk,
    input  logic      rst_n,
    input  lite_req_t lite_req,
    output lite_rsp_t lite_rsp,
    output axi_req_t  axi_req,
    input  axi_rsp_t  axi_rsp,
    output logic      irq
);

  localparam int unsigned P = CFG.GF_PMAX;
  localparam int unsigned Q = 1 << P;
  localparam int unsigned NM = CFG.NM;
  localparam int unsigned LANES = CFG.LANES;
  localparam int unsigned PIPES = CFG.PIPES;
  localparam int unsigned CORE_W = (PIPES > 1) ? $clog2(PIPES) : 1;
  /* verilator lint_off UNUSEDPARAM */
  `include "nbl_types.svh"
  /* verilator lint_on UNUSEDPARAM */

  // Refuse builds that were never synthesized or that the package cannot carry
  localparam int unsigned ENVELOPE = nbl_pkg::envelope_of(P);
  if (nbl_pkg::P_MAX != ENVELOPE) begin : gen_field_check
    $error(
        "nbl_top: GF_PMAX %0d needs the field envelope %0d, the compile has %0d (set NBL_GF_PMAX)",
        P,
        ENVELOPE,
        nbl_pkg::P_MAX
    );
  end
  if (PIPES > 1 && P > nbl_pkg::P_GF64) begin : gen_pipes_check
    $error("nbl_top: two decode pipelines are not offered with GF_PMAX %0d, only up to GF(64)", P);
  end

  localparam int unsigned SLOTS = nbl_pkg::SLOTS;
  localparam int unsigned SLOT_W = nbl_pkg::SLOT_W;
  localparam int unsigned CIRC_W = nbl_pkg::CIRC_W;
  localparam int unsigned SYM_W = nbl_pkg::SYM_W;
  localparam int unsigned CHAN_SYMS = (LANES >= 8) ? 2 : 1;
  localparam int unsigned POLY_W = nbl_pkg::P_MAX;
  localparam int unsigned ITER_W = nbl_pkg::ITER_W;
  localparam int unsigned ADDR_W = CFG.AXI_ADDR_W;
  localparam int unsigned DATA_W = CFG.AXI_DATA_W;
  localparam int unsigned BYTES_W = 16;
  localparam int unsigned N_RD = 3;
  localparam int unsigned N_WR = 4;
  localparam int unsigned STAGE_WORDS = nbl_pkg::N_MAX / 2;
  localparam int unsigned STAGE_W = 2 * P * nbl_pkg::CH_LLR_W;
  localparam int unsigned STAGE_ADDR_W = $clog2(STAGE_WORDS);

  // DMA clients
  localparam int unsigned RD_FETCH = 0;
  localparam int unsigned RD_INPUT = 1;
  localparam int unsigned RD_HARQ = 2;
  localparam int unsigned WR_COMPLETION = 0;
  localparam int unsigned WR_HARQ = 1;
  localparam int unsigned WR_OUTPUT = 2;
  localparam int unsigned WR_CODEWORD = 3;

  // Size the DMA buffers in beats: four 2-beat bursts for each input stream, so that the two
  // reach 8 reads together, and one 2-beat burst for every other client
  localparam int unsigned DMA_BURST = nbl_pkg::DMA_BURST_BEATS;
  localparam int unsigned RD_CLIENT_BEATS[N_RD] = nbl_pkg::DMA_RD_BEATS;
  localparam int unsigned WR_CLIENT_BEATS[N_WR] = nbl_pkg::DMA_WR_BEATS;

  logic                                                         rst_n_sync;

  // DMA client arrays
  logic             [        N_RD-1:0]                          rd_req_valid;
  logic             [        N_RD-1:0]                          rd_req_ready;
  logic             [        N_RD-1:0][ ADDR_W-1:0]             rd_req_addr;
  logic             [        N_RD-1:0][BYTES_W-1:0]             rd_req_bytes;
  logic             [        N_RD-1:0]                          rd_data_valid;
  logic             [        N_RD-1:0]                          rd_data_ready;
  logic             [        N_RD-1:0][ DATA_W-1:0]             rd_data;
  logic             [        N_RD-1:0]                          rd_data_last;
  logic             [        N_RD-1:0]                          rd_done_valid;
  logic             [        N_RD-1:0]                          rd_done_err;
  logic             [        N_RD-1:0]                          rd_cancel;
  logic             [        N_WR-1:0]                          wr_req_valid;
  logic             [        N_WR-1:0]                          wr_req_ready;
  logic             [        N_WR-1:0][ ADDR_W-1:0]             wr_req_addr;
  logic             [        N_WR-1:0][BYTES_W-1:0]             wr_req_bytes;
  logic             [        N_WR-1:0]                          wr_data_valid;
  logic             [        N_WR-1:0]                          wr_data_ready;
  logic             [        N_WR-1:0][ DATA_W-1:0]             wr_data;
  logic             [        N_WR-1:0]                          wr_done_valid;
  logic             [        N_WR-1:0]                          wr_done_err;
  logic             [        N_WR-1:0]                          wr_cancel;

  // Code slots
  nbl_pkg::geom_t   [       SLOTS-1:0]                          slot_geom;
  logic                                                         commit_valid;
  logic             [      SLOT_W-1:0]                          commit_slot;
  logic                                                         commit_busy;
  logic             [       PIPES-1:0]                          core_commit_busy;
  logic             [       PIPES-1:0]                          code_req_valid;
  logic             [       PIPES-1:0][ SLOT_W-1:0]             code_req_slot;
  logic             [       PIPES-1:0][ CIRC_W-1:0]             code_req_index;
  logic             [       PIPES-1:0]                          code_rsp_valid;
  nbl_pkg::entry_t  [       PIPES-1:0]                          code_rsp_entry;
  logic                                                         enc_req_valid;
  logic             [      SLOT_W-1:0]                          enc_req_slot;
  logic             [      CIRC_W-1:0]                          enc_req_index;
  logic                                                         enc_rsp_valid;
  nbl_pkg::entry_t                                              enc_rsp_entry;

  // Job commands
  logic                                                         dec_stage_valid;
  logic                                                         dec_stage_ready;
  nbl_pkg::job_t                                                dec_stage_job;
  logic                                                         dec_stage_done_valid;
  logic                                                         dec_stage_done_err;
  logic                                                         enc_stage_valid;
  logic                                                         enc_stage_ready;
  nbl_pkg::job_t                                                enc_stage_job;
  logic                                                         enc_stage_done_valid;
  logic                                                         enc_stage_done_err;
  logic                                                         exec_valid;
  logic                                                         exec_ready;
  nbl_pkg::job_t                                                exec_job;
  logic             [      CORE_W-1:0]                          exec_core;
  logic                                                         ret_valid;
  logic                                                         ret_ready;
  nbl_pkg::job_t                                                ret_job;
  logic             [      CORE_W-1:0]                          ret_core;
  logic                                                         ret_done_valid;
  logic                                                         ret_done_err;
  logic             [            15:0]                          ret_done_changed;

  // Decode cores
  logic                                                         core_job_valid;
  logic                                                         core_job_ready;
  nbl_pkg::job_t                                                core_job;
  logic             [      CORE_W-1:0]                          init_core;
  logic             [       PIPES-1:0]                          pipe_job_valid;
  logic             [       PIPES-1:0]                          pipe_job_ready;
  logic                                                         chan_valid;
  logic             [       SYM_W-1:0]                          chan_sym;
  full_t            [   CHAN_SYMS-1:0]                          chan_value;
  logic                                                         chan_last;
  logic             [       PIPES-1:0]                          pipe_chan_valid;
  logic             [       SYM_W-1:0]                          pipe_chan_sym;
  full_t            [   CHAN_SYMS-1:0]                          pipe_chan_value;
  logic                                                         pipe_chan_last;
  logic             [       PIPES-1:0]                          done_valid;
  logic                                                         done_ready;
  nbl_pkg::status_e [       PIPES-1:0]                          done_status;
  logic             [       PIPES-1:0][ ITER_W-1:0]             done_iterations;

  // Output reads of the core that nbl_out retires
  logic                                                         out_valid;
  logic                                                         out_ready;
  logic             [       SYM_W-1:0]                          out_row;
  logic                                                         out_rsp_valid;
  logic             [       LANES-1:0][ POLY_W-1:0]             out_poly;
  logic             [       LANES-1:0]                          out_changed;
  logic             [       PIPES-1:0]                          out_hold;
  logic             [       SYM_W-1:0]                          out_frontier;
  logic             [      CORE_W-1:0]                          out_core;
  logic             [       PIPES-1:0]                          pipe_out_valid;
  logic             [       PIPES-1:0]                          pipe_out_ready;
  logic             [       PIPES-1:0]                          pipe_out_rsp_valid;
  logic             [       PIPES-1:0][  LANES-1:0][POLY_W-1:0] pipe_out_poly;
  logic             [       PIPES-1:0][  LANES-1:0]             pipe_out_changed;
  logic                                                         init_hold;
  logic             [       SYM_W-1:0]                          init_frontier;

  // Staging RAM
  logic                                                         stage_free;
  logic                                                         sym_release;
  logic                                                         enc_claim;
  logic                                                         enc_release;
  logic                                                         sym_rd_en;
  logic             [STAGE_ADDR_W-1:0]                          sym_rd_addr;
  logic                                                         enc_en;
  logic                                                         enc_we;
  logic             [STAGE_ADDR_W-1:0]                          enc_addr;
  logic             [     STAGE_W-1:0]                          enc_wdata;
  logic             [     STAGE_W-1:0]                          stage_rdata;

  // Input read shared by the LLR and information streams
  logic                                                         llr_req_valid;
  logic                                                         llr_req_ready;
  logic             [            31:0]                          llr_req_addr;
  logic             [     BYTES_W-1:0]                          llr_req_bytes;
  logic                                                         llr_data_valid;
  logic                                                         llr_data_ready;
  logic                                                         llr_done_valid;
  logic                                                         llr_cancel;
  logic                                                         info_req_valid;
  logic                                                         info_req_ready;
  logic             [            31:0]                          info_req_addr;
  logic             [     BYTES_W-1:0]                          info_req_bytes;
  logic                                                         info_data_valid;
  logic                                                         info_data_ready;
  logic                                                         info_done_valid;
  logic                                                         info_cancel;
  logic                                                         input_owner_enc;

  // Synchronize the reset release
  nbl_sync_reset u_sync_reset (
      .clk        (clk),
      .rst_n_async(rst_n),
      .rst_n_sync (rst_n_sync)
  );

  nbl_host #(
      .CFG       (CFG),
      .lite_req_t(lite_req_t),
      .lite_rsp_t(lite_rsp_t)
  ) u_host (
      .clk                 (clk),
      .rst_n               (rst_n_sync),
      .lite_req            (lite_req),
      .lite_rsp            (lite_rsp),
      .irq                 (irq),
      .fetch_req_valid     (rd_req_valid[RD_FETCH]),
      .fetch_req_ready     (rd_req_ready[RD_FETCH]),
      .fetch_req_addr      (rd_req_addr[RD_FETCH]),
      .fetch_req_bytes     (rd_req_bytes[RD_FETCH]),
      .fetch_data_valid    (rd_data_valid[RD_FETCH]),
      .fetch_data_ready    (rd_data_ready[RD_FETCH]),
      .fetch_data          (rd_data[RD_FETCH]),
      .fetch_data_last     (rd_data_last[RD_FETCH]),
      .fetch_done_valid    (rd_done_valid[RD_FETCH]),
      .fetch_done_err      (rd_done_err[RD_FETCH]),
      .fetch_cancel        (rd_cancel[RD_FETCH]),
      .cpl_req_valid       (wr_req_valid[WR_COMPLETION]),
      .cpl_req_ready       (wr_req_ready[WR_COMPLETION]),
      .cpl_req_addr        (wr_req_addr[WR_COMPLETION]),
      .cpl_req_bytes       (wr_req_bytes[WR_COMPLETION]),
      .cpl_data_valid      (wr_data_valid[WR_COMPLETION]),
      .cpl_data_ready      (wr_data_ready[WR_COMPLETION]),
      .cpl_data            (wr_data[WR_COMPLETION]),
      .cpl_done_valid      (wr_done_valid[WR_COMPLETION]),
      .cpl_done_err        (wr_done_err[WR_COMPLETION]),
      .cpl_cancel          (wr_cancel[WR_COMPLETION]),
      .slot_geom           (slot_geom),
      .code_req_valid      (code_req_valid),
      .code_req_slot       (code_req_slot),
      .code_req_index      (code_req_index),
      .code_rsp_valid      (code_rsp_valid),
      .code_rsp_entry      (code_rsp_entry),
      .enc_req_valid       (enc_req_valid),
      .enc_req_slot        (enc_req_slot),
      .enc_req_index       (enc_req_index),
      .enc_rsp_valid       (enc_rsp_valid),
      .enc_rsp_entry       (enc_rsp_entry),
      .commit_valid        (commit_valid),
      .commit_slot         (commit_slot),
      .commit_busy         (commit_busy),
      .dec_stage_valid     (dec_stage_valid),
      .dec_stage_ready     (dec_stage_ready),
      .dec_stage_job       (dec_stage_job),
      .dec_stage_done_valid(dec_stage_done_valid),
      .dec_stage_done_err  (dec_stage_done_err),
      .enc_stage_valid     (enc_stage_valid),
      .enc_stage_ready     (enc_stage_ready),
      .enc_stage_job       (enc_stage_job),
      .enc_stage_done_valid(enc_stage_done_valid),
      .enc_stage_done_err  (enc_stage_done_err),
      .exec_valid          (exec_valid),
      .exec_ready          (exec_ready),
      .exec_job            (exec_job),
      .exec_core           (exec_core),
      .done_valid          (done_valid),
      .done_ready          (done_ready),
      .done_status         (done_status),
      .done_iterations     (done_iterations),
      .ret_valid           (ret_valid),
      .ret_ready           (ret_ready),
      .ret_job             (ret_job),
      .ret_core            (ret_core),
      .out_hold            (out_hold),
      .ret_done_valid      (ret_done_valid),
      .ret_done_err        (ret_done_err),
      .ret_done_changed    (ret_done_changed)
  );

  nbl_dma #(
      .CFG            (CFG),
      .axi_req_t      (axi_req_t),
      .axi_rsp_t      (axi_rsp_t),
      .N_RD           (N_RD),
      .N_WR           (N_WR),
      .MAX_BURST      (DMA_BURST),
      .RD_CLIENT_BEATS(RD_CLIENT_BEATS),
      .WR_CLIENT_BEATS(WR_CLIENT_BEATS)
  ) u_dma (
      .clk          (clk),
      .rst_n        (rst_n_sync),
      .axi_req      (axi_req),
      .axi_rsp      (axi_rsp),
      .rd_req_valid (rd_req_valid),
      .rd_req_ready (rd_req_ready),
      .rd_req_addr  (rd_req_addr),
      .rd_req_bytes (rd_req_bytes),
      .rd_data_valid(rd_data_valid),
      .rd_data_ready(rd_data_ready),
      .rd_data      (rd_data),
      .rd_data_last (rd_data_last),
      .rd_done_valid(rd_done_valid),
      .rd_done_err  (rd_done_err),
      .rd_cancel    (rd_cancel),
      .wr_req_valid (wr_req_valid),
      .wr_req_ready (wr_req_ready),
      .wr_req_addr  (wr_req_addr),
      .wr_req_bytes (wr_req_bytes),
      .wr_data_valid(wr_data_valid),
      .wr_data_ready(wr_data_ready),
      .wr_data      (wr_data),
      .wr_done_valid(wr_done_valid),
      .wr_done_err  (wr_done_err),
      .wr_cancel    (wr_cancel)
  );

  // Share read client 1 between staging units, which never run at once
  assign rd_req_valid[RD_INPUT] = llr_req_valid || info_req_valid;
  assign rd_req_addr[RD_INPUT] = info_req_valid ? info_req_addr : llr_req_addr;
  assign rd_req_bytes[RD_INPUT] = info_req_valid ? info_req_bytes : llr_req_bytes;
  assign llr_req_ready = rd_req_ready[RD_INPUT] && !info_req_valid;
  assign info_req_ready = rd_req_ready[RD_INPUT] && info_req_valid;

  always_ff @(posedge clk or negedge rst_n_sync) begin
    if (!rst_n_sync) input_owner_enc <= 1'b0;
    else if (rd_req_valid[RD_INPUT] && rd_req_ready[RD_INPUT]) input_owner_enc <= info_req_valid;
  end

  assign llr_data_valid = rd_data_valid[RD_INPUT] && !input_owner_enc;
  assign info_data_valid = rd_data_valid[RD_INPUT] && input_owner_enc;
  assign rd_data_ready[RD_INPUT] = input_owner_enc ? info_data_ready : llr_data_ready;
  assign llr_done_valid = rd_done_valid[RD_INPUT] && !input_owner_enc;
  assign info_done_valid = rd_done_valid[RD_INPUT] && input_owner_enc;
  assign rd_cancel[RD_INPUT] = input_owner_enc ? info_cancel : llr_cancel;

  nbl_ratemat #(
      .CFG(CFG)
  ) u_ratemat (
      .clk             (clk),
      .rst_n           (rst_n_sync),
      .stage_valid     (dec_stage_valid),
      .stage_ready     (dec_stage_ready),
      .stage_job       (dec_stage_job),
      .stage_done_valid(dec_stage_done_valid),
      .stage_done_err  (dec_stage_done_err),
      .llr_req_valid   (llr_req_valid),
      .llr_req_ready   (llr_req_ready),
      .llr_req_addr    (llr_req_addr),
      .llr_req_bytes   (llr_req_bytes),
      .llr_data_valid  (llr_data_valid),
      .llr_data_ready  (llr_data_ready),
      .llr_data        (rd_data[RD_INPUT]),
      .llr_data_last   (rd_data_last[RD_INPUT]),
      .llr_done_valid  (llr_done_valid),
      .llr_done_err    (rd_done_err[RD_INPUT]),
      .llr_cancel      (llr_cancel),
      .harq_req_valid  (rd_req_valid[RD_HARQ]),
      .harq_req_ready  (rd_req_ready[RD_HARQ]),
      .harq_req_addr   (rd_req_addr[RD_HARQ]),
      .harq_req_bytes  (rd_req_bytes[RD_HARQ]),
      .harq_data_valid (rd_data_valid[RD_HARQ]),
      .harq_data_ready (rd_data_ready[RD_HARQ]),
      .harq_data       (rd_data[RD_HARQ]),
      .harq_data_last  (rd_data_last[RD_HARQ]),
      .harq_done_valid (rd_done_valid[RD_HARQ]),
      .harq_done_err   (rd_done_err[RD_HARQ]),
      .harq_cancel     (rd_cancel[RD_HARQ]),
      .wb_req_valid    (wr_req_valid[WR_HARQ]),
      .wb_req_ready    (wr_req_ready[WR_HARQ]),
      .wb_req_addr     (wr_req_addr[WR_HARQ]),
      .wb_req_bytes    (wr_req_bytes[WR_HARQ]),
      .wb_data_valid   (wr_data_valid[WR_HARQ]),
      .wb_data_ready   (wr_data_ready[WR_HARQ]),
      .wb_data         (wr_data[WR_HARQ]),
      .wb_done_valid   (wr_done_valid[WR_HARQ]),
      .wb_done_err     (wr_done_err[WR_HARQ]),
      .wb_cancel       (wr_cancel[WR_HARQ]),
      .stage_free      (stage_free),
      .sym_release     (sym_release),
      .enc_claim       (enc_claim),
      .enc_release     (enc_release),
      .sym_rd_en       (sym_rd_en),
      .sym_rd_addr     (sym_rd_addr),
      .enc_en          (enc_en),
      .enc_we          (enc_we),
      .enc_addr        (enc_addr),
      .enc_wdata       (enc_wdata),
      .stage_rdata     (stage_rdata)
  );

  nbl_enc #(
      .CFG(CFG)
  ) u_enc (
      .clk             (clk),
      .rst_n           (rst_n_sync),
      .stage_valid     (enc_stage_valid),
      .stage_ready     (enc_stage_ready),
      .stage_job       (enc_stage_job),
      .stage_done_valid(enc_stage_done_valid),
      .stage_done_err  (enc_stage_done_err),
      .slot_geom       (slot_geom),
      .table_req_valid (enc_req_valid),
      .table_req_slot  (enc_req_slot),
      .table_req_index (enc_req_index),
      .table_rsp_valid (enc_rsp_valid),
      .table_rsp_entry (enc_rsp_entry),
      .info_req_valid  (info_req_valid),
      .info_req_ready  (info_req_ready),
      .info_req_addr   (info_req_addr),
      .info_req_bytes  (info_req_bytes),
      .info_data_valid (info_data_valid),
      .info_data_ready (info_data_ready),
      .info_data       (rd_data[RD_INPUT]),
      .info_data_last  (rd_data_last[RD_INPUT]),
      .info_done_valid (info_done_valid),
      .info_done_err   (rd_done_err[RD_INPUT]),
      .info_cancel     (info_cancel),
      .cw_req_valid    (wr_req_valid[WR_CODEWORD]),
      .cw_req_ready    (wr_req_ready[WR_CODEWORD]),
      .cw_req_addr     (wr_req_addr[WR_CODEWORD]),
      .cw_req_bytes    (wr_req_bytes[WR_CODEWORD]),
      .cw_data_valid   (wr_data_valid[WR_CODEWORD]),
      .cw_data_ready   (wr_data_ready[WR_CODEWORD]),
      .cw_data         (wr_data[WR_CODEWORD]),
      .cw_done_valid   (wr_done_valid[WR_CODEWORD]),
      .cw_done_err     (wr_done_err[WR_CODEWORD]),
      .cw_cancel       (wr_cancel[WR_CODEWORD]),
      .stage_free      (stage_free),
      .stage_claim     (enc_claim),
      .stage_release   (enc_release),
      .stage_en        (enc_en),
      .stage_we        (enc_we),
      .stage_addr      (enc_addr),
      .stage_wdata     (enc_wdata),
      .stage_rdata     (stage_rdata)
  );

  nbl_symllr #(
      .CFG(CFG)
  ) u_symllr (
      .clk          (clk),
      .rst_n        (rst_n_sync),
      .exec_valid   (exec_valid),
      .exec_ready   (exec_ready),
      .exec_job     (exec_job),
      .job_valid    (core_job_valid),
      .job_ready    (core_job_ready),
      .job          (core_job),
      .stage_rd_en  (sym_rd_en),
      .stage_rd_addr(sym_rd_addr),
      .stage_rdata  (stage_rdata),
      .stage_release(sym_release),
      .chan_valid   (chan_valid),
      .chan_sym     (chan_sym),
      .chan_value   (chan_value),
      .chan_last    (chan_last),
      .out_hold     (init_hold),
      .out_frontier (init_frontier)
  );

  // Give the decode to the core that the host chose, and remember it for the init
  for (genvar core = 0; core < PIPES; core++) begin : gen_pipe_job
    assign pipe_job_valid[core] = core_job_valid && (exec_core == CORE_W'(core));
  end
  assign core_job_ready = pipe_job_ready[exec_core];

  always_ff @(posedge clk or negedge rst_n_sync) begin
    if (!rst_n_sync) init_core <= '0;
    else if (core_job_valid && core_job_ready) init_core <= exec_core;
  end

  // Hold the init behind the output read of its own core only
  assign init_hold = out_hold[init_core];
  assign init_frontier = (out_core == init_core) ? out_frontier : '0;

  // Route output reads to the core that nbl_out retires
  for (genvar core = 0; core < PIPES; core++) begin : gen_pipe_out
    assign pipe_out_valid[core] = out_valid && (out_core == CORE_W'(core));
  end
  assign out_ready   = pipe_out_ready[out_core];
  assign commit_busy = |core_commit_busy;

  // The channel vectors and the output rows cross between the cores, so a build with two cores
  // registers both on the way, where the wires are long.
  if (PIPES > 1) begin : gen_pipe_stages
    always_ff @(posedge clk or negedge rst_n_sync) begin
      if (!rst_n_sync) begin
        pipe_chan_valid <= '0;
        out_rsp_valid   <= 1'b0;
      end else begin
        for (int unsigned core = 0; core < PIPES; core++) begin
          pipe_chan_valid[core] <= chan_valid && (init_core == CORE_W'(core));
        end
        out_rsp_valid <= pipe_out_rsp_valid[out_core];
      end
    end

    always_ff @(posedge clk) begin
      if (chan_valid) begin
        pipe_chan_sym   <= chan_sym;
        pipe_chan_value <= chan_value;
        pipe_chan_last  <= chan_last;
      end
      out_poly    <= pipe_out_poly[out_core];
      out_changed <= pipe_out_changed[out_core];
    end
  end else begin : gen_pipe_wires
    assign pipe_chan_valid = chan_valid;
    assign pipe_chan_sym = chan_sym;
    assign pipe_chan_value = chan_value;
    assign pipe_chan_last = chan_last;
    assign out_rsp_valid = pipe_out_rsp_valid;
    assign out_poly = pipe_out_poly;
    assign out_changed = pipe_out_changed;
  end

  for (genvar core = 0; core < PIPES; core++) begin : gen_core
    nbl_core #(
        .CFG(CFG)
    ) u_core (
        .clk            (clk),
        .rst_n          (rst_n_sync),
        .slot_geom      (slot_geom),
        .table_req_valid(code_req_valid[core]),
        .table_req_slot (code_req_slot[core]),
        .table_req_index(code_req_index[core]),
        .table_rsp_valid(code_rsp_valid[core]),
        .table_rsp_entry(code_rsp_entry[core]),
        .commit_valid   (commit_valid),
        .commit_slot    (commit_slot),
        .commit_busy    (core_commit_busy[core]),
        .job_valid      (pipe_job_valid[core]),
        .job_ready      (pipe_job_ready[core]),
        .job            (core_job),
        .chan_valid     (pipe_chan_valid[core]),
        .chan_sym       (pipe_chan_sym),
        .chan_value     (pipe_chan_value),
        .chan_last      (pipe_chan_last),
        .done_valid     (done_valid[core]),
        .done_ready     (done_ready),
        .done_status    (done_status[core]),
        .done_iterations(done_iterations[core]),
        .out_valid      (pipe_out_valid[core]),
        .out_ready      (pipe_out_ready[core]),
        .out_row        (out_row),
        .out_rsp_valid  (pipe_out_rsp_valid[core]),
        .out_poly       (pipe_out_poly[core]),
        .out_changed    (pipe_out_changed[core])
    );
  end

  nbl_out #(
      .CFG(CFG)
  ) u_out (
      .clk             (clk),
      .rst_n           (rst_n_sync),
      .ret_valid       (ret_valid),
      .ret_ready       (ret_ready),
      .ret_job         (ret_job),
      .ret_core        (ret_core),
      .ret_done_valid  (ret_done_valid),
      .ret_done_err    (ret_done_err),
      .ret_done_changed(ret_done_changed),
      .core_done_valid (done_valid),
      .core_done_ready (done_ready),
      .out_valid       (out_valid),
      .out_ready       (out_ready),
      .out_row         (out_row),
      .out_rsp_valid   (out_rsp_valid),
      .out_poly        (out_poly),
      .out_changed     (out_changed),
      .wr_req_valid    (wr_req_valid[WR_OUTPUT]),
      .wr_req_ready    (wr_req_ready[WR_OUTPUT]),
      .wr_req_addr     (wr_req_addr[WR_OUTPUT]),
      .wr_req_bytes    (wr_req_bytes[WR_OUTPUT]),
      .wr_data_valid   (wr_data_valid[WR_OUTPUT]),
      .wr_data_ready   (wr_data_ready[WR_OUTPUT]),
      .wr_data         (wr_data[WR_OUTPUT]),
      .wr_done_valid   (wr_done_valid[WR_OUTPUT]),
      .wr_done_err     (wr_done_err[WR_OUTPUT]),
      .wr_cancel       (wr_cancel[WR_OUTPUT]),
      .out_hold        (out_hold),
      .out_frontier    (out_frontier),
      .out_core        (out_core)
  );

`ifndef SYNTHESIS
  // Keep the two staging units off the shared read client at the same time
  assert property (@(posedge clk) disable iff (!rst_n_sync) !(llr_req_valid && info_req_valid))
  else $error("nbl_top: LLR and information reads requested together");
  assert property (@(posedge clk) disable iff (!rst_n_sync) !(dec_stage_valid && enc_stage_valid))
  else $error("nbl_top: decode and encode staged together");

  // Keep every port silent in reset
  assert property (@(posedge clk) !rst_n_sync |-> !lite_rsp.aw_ready && !lite_rsp.w_ready && !lite_rsp.ar_ready &&
                   !lite_rsp.b_valid && !lite_rsp.r_valid && !irq)
  else $error("nbl_top: AXI4-Lite port active in reset");
  assert property (@(posedge clk) !rst_n_sync |-> !axi_req.ar_valid && !axi_req.aw_valid && !axi_req.w_valid)
  else $error("nbl_top: AXI4 master active in reset");

  // Number the decodes of each core as it accepts them, as they finish and as nbl_out takes them
  logic [PIPES-1:0][nbl_pkg::WORD_W-1:0] decode_accepted;
  logic [PIPES-1:0][nbl_pkg::WORD_W-1:0] decode_done;
  logic [PIPES-1:0][nbl_pkg::WORD_W-1:0] decode_retired;
  logic [PIPES-1:0][nbl_pkg::FIELD_W-1:0] decode_field;
  logic [PIPES-1:0][nbl_pkg::FIELD_W-1:0] app_field;
  logic [nbl_pkg::FIELD_W-1:0] retire_field;
  logic output_running;

  always_ff @(posedge clk or negedge rst_n_sync) begin
    if (!rst_n_sync) begin
      decode_accepted <= '0;
      decode_done <= '0;
      decode_retired <= '0;
      decode_field <= '0;
      app_field <= '0;
      retire_field <= '0;
      output_running <= 1'b0;
    end else begin
      for (int unsigned core = 0; core < PIPES; core++) begin
        if (pipe_job_valid[core] && pipe_job_ready[core]) begin
          decode_accepted[core] <= decode_accepted[core] + 1;
          decode_field[core] <= core_job.p;
        end
        if (done_valid[core] && done_ready) begin
          decode_done[core] <= decode_accepted[core];
          app_field[core]   <= decode_field[core];
        end
      end
      if (ret_valid && ret_ready) begin
        decode_retired[ret_core] <= decode_retired[ret_core] + 1;
        retire_field <= ret_job.p;
        output_running <= 1'b1;
      end else if (ret_done_valid) begin
        output_running <= 1'b0;
      end
    end
  end

  // Read and mask the output rows of the decode that nbl_out retires, with its field
  assert property (@(posedge clk) disable iff (!rst_n_sync) ret_valid && ret_ready
      |-> decode_retired[ret_core] + 1 == decode_done[ret_core] && ret_job.p == app_field[ret_core])
  else
    $error(
        "nbl_top: nbl_out takes decode %0d of core %0d while its APP holds decode %0d",
        decode_retired[ret_core] + 1,
        ret_core,
        decode_done[ret_core]
    );
  assert property (@(posedge clk) disable iff (!rst_n_sync) out_valid || out_rsp_valid
      |-> output_running && decode_retired[out_core] == decode_done[out_core]
      && retire_field == app_field[out_core])
  else
    $error(
        "nbl_top: output row of core %0d decode %0d (field %0d) read for decode %0d (field %0d)",
        out_core,
        decode_done[out_core],
        app_field[out_core],
        decode_retired[out_core],
        retire_field
    );

  // Answer output reads only from the core that nbl_out retires, and feed the init of one core
  assert property (@(posedge clk) disable iff (!rst_n_sync)
      (pipe_out_rsp_valid & ~(PIPES'(1) << out_core)) == '0)
  else
    $error(
        "nbl_top: output rows from cores %b while nbl_out reads core %0d",
        pipe_out_rsp_valid,
        out_core
    );
  assert property (@(posedge clk) disable iff (!rst_n_sync) $onehot0(pipe_chan_valid))
  else $error("nbl_top: channel vectors sent to cores %b at once", pipe_chan_valid);

  // Count decodes of another field accepted while an output runs
  int unsigned field_change_during_output_hits = 0;
  field_change_during_output :
  cover property (@(posedge clk) disable iff (!rst_n_sync)
      core_job_valid && core_job_ready && output_running && core_job.p != retire_field)
    field_change_during_output_hits++;

  // Track an LLR fetch that has delivered a beat and a job in the core
  logic llr_beat_seen;
  logic [PIPES-1:0] core_busy;
  always_ff @(posedge clk or negedge rst_n_sync) begin
    if (!rst_n_sync) begin
      llr_beat_seen <= 1'b0;
      core_busy <= '0;
    end else begin
      if (llr_done_valid) llr_beat_seen <= 1'b0;
      else if (llr_data_valid && llr_data_ready) llr_beat_seen <= 1'b1;
      for (int unsigned core = 0; core < PIPES; core++) begin
        if (pipe_job_valid[core] && pipe_job_ready[core]) core_busy[core] <= 1'b1;
        else if (done_valid[core] && done_ready) core_busy[core] <= 1'b0;
      end
    end
  end

  // Count LLR fetch errors after the first beat while another job decodes
  int unsigned llr_error_mid_fetch_hits = 0;
  llr_error_mid_fetch :
  cover property (@(posedge clk) disable iff (!rst_n_sync)
      llr_done_valid && rd_done_err[RD_INPUT] && llr_beat_seen && core_busy != '0)
    llr_error_mid_fetch_hits++;
`endif

endmodule

// Host register file

module nbl_host_regs #(
    parameter nbl_pkg::cfg_t CFG = nbl_pkg::CFG_DEFAULT,
    parameter type lite_req_t = nbl_pkg::lite_req_t,
    parameter type lite_rsp_t = nbl_pkg::lite_rsp_t,
    parameter int unsigned JOBS = 4,
    localparam int unsigned JOB_COUNT_W = $clog2(JOBS + 1)
) (
    input  logic                                                clk,
    input  logic                                                rst_n,
    input  lite_req_t                                           lite_req,
    output lite_rsp_t                                           lite_rsp,
    output logic                                                irq,
    output logic                                                ctrl_enable,
    output logic      [nbl_pkg::ADDR_W-1:0]                     sq_base,
    output logic      [nbl_pkg::RING_W-1:0]                     sq_size,
    output logic      [nbl_pkg::RING_W-1:0]                     sq_tail,
    output logic                                                sq_reset,
    output logic      [nbl_pkg::ADDR_W-1:0]                     cq_base,
    output logic      [nbl_pkg::RING_W-1:0]                     cq_size,
    output logic      [nbl_pkg::RING_W-1:0]                     cq_head,
    output logic                                                cq_reset,
    output logic                                                err_fetch,
    output logic                                                err_cpl,
    input  logic      [nbl_pkg::RING_W-1:0]                     sq_head,
    input  logic      [nbl_pkg::RING_W-1:0]                     cq_tail,
    input  logic                                                cq_phase,
    input  logic                                                block_idle,
    input  logic      [    JOB_COUNT_W-1:0]                     job_count,
    input  logic                                                cpl_event,
    input  logic                                                fetch_err_event,
    input  logic      [nbl_pkg::RING_W-1:0]                     fetch_err_index,
    input  logic                                                cpl_err_event,
    input  logic      [nbl_pkg::RING_W-1:0]                     cpl_err_index,
    input  logic                                                load_event,
    input  logic                                                load_busy,
    input  logic      [ nbl_pkg::REG_W-1:0]                     load_status_word,
    input  logic      [ nbl_pkg::REG_W-1:0]                     code_geom_word,
    input  logic      [ nbl_pkg::REG_W-1:0]                     code_entries_word,
    input  logic      [ nbl_pkg::REG_W-1:0]                     code_index_word,
    input  logic      [ nbl_pkg::REG_W-1:0]                     code_data_word,
    input  logic      [ nbl_pkg::SLOTS-1:0][nbl_pkg::REG_W-1:0] slot_geom_word,
    output logic                                                code_geom_we,
    output logic                                                code_entries_we,
    output logic                                                code_index_we,
    output logic                                                code_data_we,
    output logic                                                code_commit_we,
    output logic      [ nbl_pkg::REG_W-1:0]                     code_wdata
);

  import nbl_pkg::SLOTS;
  import nbl_pkg::SLOT_W;
  import nbl_pkg::CIRC_W;
  import nbl_pkg::AXI_RESP_OKAY;
  import nbl_pkg::AXI_RESP_SLVERR;

  import nbl_pkg::REG_W;
  import nbl_pkg::RING_W;
  import nbl_pkg::ADDR_W;

  localparam int unsigned WORD_W = 10;
  localparam int unsigned INT_W = 3;
  localparam int unsigned ERR_W = 2;
  localparam int unsigned STRB_W = REG_W / 8;
  localparam int unsigned RESP_W = 2;
  localparam int unsigned BYTE_SHIFT = $clog2(STRB_W);
  localparam int unsigned SQ_ALIGN = 5;
  localparam int unsigned CQ_ALIGN = 4;
  localparam int unsigned JOBS_FIELD_W = 8;
  localparam int unsigned SLOTS_FIELD_W = 4;
  localparam int unsigned PMAX_FIELD_W = 4;
  localparam int unsigned NM_FIELD_W = 8;
  localparam int unsigned LANES_FIELD_W = 8;
  localparam int unsigned PIPES_FIELD_W = 4;
  localparam int unsigned STATUS_IDLE_BIT = 0;
  localparam int unsigned STATUS_HALTED_BIT = 1;
  localparam int unsigned STATUS_JOBS_LSB = 8;
  localparam int unsigned ENTRIES = CFG.SLOT_ENTRIES;

  // Register word offsets
  localparam logic [WORD_W-1:0] REG_ID = WORD_W'('h000);
  localparam logic [WORD_W-1:0] REG_CONFIG = WORD_W'('h001);
  localparam logic [WORD_W-1:0] REG_CTRL = WORD_W'('h002);
  localparam logic [WORD_W-1:0] REG_STATUS = WORD_W'('h003);
  localparam logic [WORD_W-1:0] REG_INT_STATUS = WORD_W'('h004);
  localparam logic [WORD_W-1:0] REG_INT_ENABLE = WORD_W'('h005);
  localparam logic [WORD_W-1:0] REG_ERR_STATUS = WORD_W'('h006);
  localparam logic [WORD_W-1:0] REG_ERR_POSITION = WORD_W'('h007);
  localparam logic [WORD_W-1:0] REG_SQ_BASE = WORD_W'('h008);
  localparam logic [WORD_W-1:0] REG_SQ_SIZE = WORD_W'('h009);
  localparam logic [WORD_W-1:0] REG_SQ_TAIL = WORD_W'('h00A);
  localparam logic [WORD_W-1:0] REG_SQ_HEAD = WORD_W'('h00B);
  localparam logic [WORD_W-1:0] REG_CQ_BASE = WORD_W'('h00C);
  localparam logic [WORD_W-1:0] REG_CQ_SIZE = WORD_W'('h00D);
  localparam logic [WORD_W-1:0] REG_CQ_TAIL = WORD_W'('h00E);
  localparam logic [WORD_W-1:0] REG_CQ_HEAD = WORD_W'('h00F);
  localparam logic [WORD_W-1:0] REG_CODE_GEOM = WORD_W'('h010);
  localparam logic [WORD_W-1:0] REG_CODE_ENTRIES = WORD_W'('h011);
  localparam logic [WORD_W-1:0] REG_CODE_INDEX = WORD_W'('h012);
  localparam logic [WORD_W-1:0] REG_CODE_DATA = WORD_W'('h013);
  localparam logic [WORD_W-1:0] REG_CODE_COMMIT = WORD_W'('h014);
  localparam logic [WORD_W-1:0] REG_LOAD_STATUS = WORD_W'('h015);
  localparam logic [WORD_W-1:0] REG_SLOT_ENTRIES = WORD_W'('h017);
  localparam logic [WORD_W-1:0] REG_SLOT_GEOM = WORD_W'('h018);
  localparam logic [WORD_W-1:0] REG_PIPES = WORD_W'('h01C);
  localparam logic [WORD_W-1:0] REG_BUILD = WORD_W'('h01D);

  localparam logic [REG_W-1:0] ID_VALUE = REG_W'('h4E42_4C12);
  localparam logic [RING_W-1:0] RING_SIZE_MIN = RING_W'(2);

  // Interrupt and error bits
  localparam int unsigned INT_COMPLETION = 0;
  localparam int unsigned INT_ERROR = 1;
  localparam int unsigned INT_LOAD = 2;
  localparam int unsigned ERR_FETCH = 0;
  localparam int unsigned ERR_COMPLETION = 1;

  logic              lite_active;
  logic              write_take;
  logic              write_held;
  logic              ar_held;
  logic [WORD_W-1:0] aw_word;
  logic [WORD_W-1:0] ar_word;
  logic [ REG_W-1:0] w_data;
  logic [STRB_W-1:0] w_strb;
  logic              b_valid;
  logic [RESP_W-1:0] b_resp;
  logic              r_valid;
  logic [ REG_W-1:0] r_data;
  logic [RESP_W-1:0] r_resp;

  logic              write_go;
  logic              read_go;
  logic              write_ok;
  logic              read_ok;
  logic [ REG_W-1:0] read_value;
  logic              ring_config_ok;

  logic [ INT_W-1:0] int_status;
  logic [ INT_W-1:0] int_enable;
  logic [ INT_W-1:0] int_set;
  logic [ ERR_W-1:0] err_status;
  logic [RING_W-1:0] err_sq_index;
  logic [RING_W-1:0] err_cq_index;

  logic [ REG_W-1:0] config_word;
  logic [ REG_W-1:0] build_word;
  logic [ REG_W-1:0] status_word;
  logic              slot_word_hit;

  // Take AW and W together and AR alone, one transaction of each direction at a time
  assign write_take = lite_active && !write_held && !b_valid && lite_req.aw_valid
      && lite_req.w_valid;
  assign lite_rsp.aw_ready = write_take;
  assign lite_rsp.w_ready = write_take;
  assign lite_rsp.ar_ready = lite_active && !ar_held && !r_valid;
  assign lite_rsp.b_valid = b_valid;
  assign lite_rsp.b_resp = b_resp;
  assign lite_rsp.r_valid = r_valid;
  assign lite_rsp.r.data = r_data;
  assign lite_rsp.r.resp = r_resp;

  // Perform a waiting write before a waiting read
  assign write_go = write_held;
  assign read_go = ar_held && !r_valid && !write_held;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lite_active <= 1'b0;
      write_held <= 1'b0;
      ar_held <= 1'b0;
      aw_word <= '0;
      ar_word <= '0;
      w_data <= '0;
      w_strb <= '0;
      b_valid <= 1'b0;
      b_resp <= AXI_RESP_OKAY;
      r_valid <= 1'b0;
      r_data <= '0;
      r_resp <= AXI_RESP_OKAY;
    end else begin
      lite_active <= 1'b1;

      // Capture requests
      if (write_take) begin
        write_held <= 1'b1;
        aw_word <= lite_req.aw.addr[BYTE_SHIFT+:WORD_W];
        w_data <= lite_req.w.data;
        w_strb <= lite_req.w.strb;
      end
      if (lite_req.ar_valid && lite_rsp.ar_ready) begin
        ar_held <= 1'b1;
        ar_word <= lite_req.ar.addr[BYTE_SHIFT+:WORD_W];
      end

      // Answer writes
      if (write_go) begin
        write_held <= 1'b0;
        b_valid <= 1'b1;
        b_resp <= write_ok ? AXI_RESP_OKAY : AXI_RESP_SLVERR;
      end else if (b_valid && lite_req.b_ready) begin
        b_valid <= 1'b0;
      end

      // Answer reads
      if (read_go) begin
        ar_held <= 1'b0;
        r_valid <= 1'b1;
        r_data  <= read_ok ? read_value : '0;
        r_resp  <= read_ok ? AXI_RESP_OKAY : AXI_RESP_SLVERR;
      end else if (r_valid && lite_req.r_ready) begin
        r_valid <= 1'b0;
      end
    end
  end

  // Decide whether a write is taken
  assign ring_config_ok = !ctrl_enable && block_idle && !load_busy;

  always_comb begin
    write_ok = 1'b0;
    if (w_strb == '1) begin
      unique case (aw_word)
        REG_CTRL, REG_INT_STATUS, REG_INT_ENABLE, REG_ERR_STATUS: write_ok = 1'b1;
        REG_SQ_BASE, REG_CQ_BASE: write_ok = ring_config_ok;
        REG_SQ_SIZE, REG_CQ_SIZE:
        write_ok = ring_config_ok && (w_data[RING_W-1:0] >= RING_SIZE_MIN);
        REG_SQ_TAIL: write_ok = w_data[RING_W-1:0] < sq_size;
        REG_CQ_HEAD: write_ok = w_data[RING_W-1:0] < cq_size;
        REG_CODE_GEOM, REG_CODE_ENTRIES, REG_CODE_COMMIT: write_ok = !load_busy;
        REG_CODE_INDEX: write_ok = !load_busy && (w_data[CIRC_W-1:0] < CIRC_W'(ENTRIES));
        REG_CODE_DATA: write_ok = !load_busy && (code_index_word < ENTRIES);
        default: write_ok = 1'b0;
      endcase
    end
  end

  // Strobe the code-loading registers
  assign code_wdata = w_data;
  assign code_geom_we = write_go && write_ok && (aw_word == REG_CODE_GEOM);
  assign code_entries_we = write_go && write_ok && (aw_word == REG_CODE_ENTRIES);
  assign code_index_we = write_go && write_ok && (aw_word == REG_CODE_INDEX);
  assign code_data_we = write_go && write_ok && (aw_word == REG_CODE_DATA);
  assign code_commit_we = write_go && write_ok && (aw_word == REG_CODE_COMMIT);
  assign sq_reset = write_go && write_ok && (aw_word == REG_SQ_SIZE);
  assign cq_reset = write_go && write_ok && (aw_word == REG_CQ_SIZE);

  // Collect interrupt causes
  assign int_set[INT_COMPLETION] = cpl_event;
  assign int_set[INT_ERROR] = fetch_err_event || cpl_err_event;
  assign int_set[INT_LOAD] = load_event;

  // Update firmware-written registers
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctrl_enable <= 1'b0;
      int_enable <= '0;
      sq_base <= '0;
      sq_size <= '0;
      sq_tail <= '0;
      cq_base <= '0;
      cq_size <= '0;
      cq_head <= '0;
    end else if (write_go && write_ok) begin
      unique case (aw_word)
        REG_CTRL: ctrl_enable <= w_data[0];
        REG_INT_ENABLE: int_enable <= w_data[INT_W-1:0];
        REG_SQ_BASE: sq_base <= ADDR_W'(w_data) & ~ADDR_W'((1 << SQ_ALIGN) - 1);
        REG_SQ_SIZE: begin
          sq_size <= w_data[RING_W-1:0];
          sq_tail <= '0;
        end
        REG_SQ_TAIL: sq_tail <= w_data[RING_W-1:0];
        REG_CQ_BASE: cq_base <= ADDR_W'(w_data) & ~ADDR_W'((1 << CQ_ALIGN) - 1);
        REG_CQ_SIZE: begin
          cq_size <= w_data[RING_W-1:0];
          cq_head <= '0;
        end
        REG_CQ_HEAD: cq_head <= w_data[RING_W-1:0];
        default: ;
      endcase
    end
  end

  // Set and clear status bits, a set wins over a clear
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      int_status <= '0;
      err_status <= '0;
      err_sq_index <= '0;
      err_cq_index <= '0;
      irq <= 1'b0;
    end else begin
      for (int unsigned i = 0; i < INT_W; i++) begin
        if (int_set[i]) int_status[i] <= 1'b1;
        else if (write_go && write_ok && aw_word == REG_INT_STATUS && w_data[i])
          int_status[i] <= 1'b0;
      end

      if (fetch_err_event) begin
        err_status[ERR_FETCH] <= 1'b1;
        err_sq_index <= fetch_err_index;
      end else if (write_go && write_ok && aw_word == REG_ERR_STATUS && w_data[ERR_FETCH]) begin
        err_status[ERR_FETCH] <= 1'b0;
      end

      if (cpl_err_event) begin
        err_status[ERR_COMPLETION] <= 1'b1;
        err_cq_index <= cpl_err_index;
      end else if (write_go && write_ok && aw_word == REG_ERR_STATUS && w_data[ERR_COMPLETION]) begin
        err_status[ERR_COMPLETION] <= 1'b0;
      end

      irq <= |(int_status & int_enable);
    end
  end

  assign err_fetch = err_status[ERR_FETCH];
  assign err_cpl = err_status[ERR_COMPLETION];

  // Assemble read-only words
  assign config_word = {
    JOBS_FIELD_W'(JOBS),
    SLOTS_FIELD_W'(CFG.SLOTS),
    PMAX_FIELD_W'(CFG.GF_PMAX),
    NM_FIELD_W'(CFG.NM),
    LANES_FIELD_W'(CFG.LANES)
  };
  assign build_word = REG_W'({
    PIPES_FIELD_W'(CFG.PIPES),
    PMAX_FIELD_W'(CFG.GF_PMAX),
    NM_FIELD_W'(CFG.NM),
    LANES_FIELD_W'(CFG.LANES)
  });

  always_comb begin
    status_word = '0;
    status_word[STATUS_IDLE_BIT] = block_idle;
    status_word[STATUS_HALTED_BIT] = |err_status;
    status_word[STATUS_JOBS_LSB+:JOB_COUNT_W] = job_count;
  end
  assign slot_word_hit = (ar_word >= REG_SLOT_GEOM) && (ar_word < REG_SLOT_GEOM + WORD_W'(SLOTS));

  // Select read data
  always_comb begin
    read_ok = 1'b1;
    read_value = '0;
    unique case (ar_word)
      REG_ID: read_value = ID_VALUE;
      REG_CONFIG: read_value = config_word;
      REG_CTRL: read_value = REG_W'(ctrl_enable);
      REG_STATUS: read_value = status_word;
      REG_INT_STATUS: read_value = REG_W'(int_status);
      REG_INT_ENABLE: read_value = REG_W'(int_enable);
      REG_ERR_STATUS: read_value = REG_W'(err_status);
      REG_ERR_POSITION: read_value = {err_cq_index, err_sq_index};
      REG_SQ_BASE: read_value = sq_base;
      REG_SQ_SIZE: read_value = REG_W'(sq_size);
      REG_SQ_TAIL: read_value = REG_W'(sq_tail);
      REG_SQ_HEAD: read_value = REG_W'(sq_head);
      REG_CQ_BASE: read_value = cq_base;
      REG_CQ_SIZE: read_value = REG_W'(cq_size);
      REG_CQ_TAIL: read_value = REG_W'({cq_phase, cq_tail});
      REG_CQ_HEAD: read_value = REG_W'(cq_head);
      REG_CODE_GEOM: read_value = code_geom_word;
      REG_CODE_ENTRIES: read_value = code_entries_word;
      REG_CODE_INDEX: read_value = code_index_word;
      REG_CODE_DATA: read_value = code_data_word;
      REG_CODE_COMMIT: read_value = '0;
      REG_LOAD_STATUS: read_value = load_status_word;
      REG_SLOT_ENTRIES: read_value = REG_W'(ENTRIES);
      REG_PIPES: read_value = REG_W'(CFG.PIPES);
      REG_BUILD: read_value = build_word;
      default: begin
        if (slot_word_hit) read_value = slot_geom_word[SLOT_W'(ar_word-REG_SLOT_GEOM)];
        else read_ok = 1'b0;
      end
    endcase
  end

`ifndef SYNTHESIS
  // Hold responses until taken
  assert property (@(posedge clk) disable iff (!rst_n) b_valid && !lite_req.b_ready |=> b_valid && $stable(
      b_resp
  ))
  else $error("nbl_host_regs: B response changed while stalled");
  assert property (@(posedge clk) disable iff (!rst_n) r_valid && !lite_req.r_ready |=> r_valid && $stable(
      r_data
  ) && $stable(
      r_resp
  ))
  else $error("nbl_host_regs: R response changed while stalled");

  // Check the master side of AXI4-Lite
  assert property (@(posedge clk) disable iff (!rst_n) lite_req.aw_valid && !lite_rsp.aw_ready |=> lite_req.aw_valid && $stable(
      lite_req.aw.addr
  ))
  else $error("nbl_host_regs: AW dropped or changed while stalled");
  assert property (@(posedge clk) disable iff (!rst_n) lite_req.w_valid && !lite_rsp.w_ready |=> lite_req.w_valid && $stable(
      lite_req.w
  ))
  else $error("nbl_host_regs: W dropped or changed while stalled");
  assert property (@(posedge clk) disable iff (!rst_n) lite_req.ar_valid && !lite_rsp.ar_ready |=> lite_req.ar_valid && $stable(
      lite_req.ar.addr
  ))
  else $error("nbl_host_regs: AR dropped or changed while stalled");

  // Take AW and W in one cycle
  assert property (@(posedge clk) disable iff (!rst_n) (lite_req.aw_valid && lite_rsp.aw_ready)
      == (lite_req.w_valid && lite_rsp.w_ready))
  else $error("nbl_host_regs: AW and W taken in different cycles");

  // Serve one transaction of each direction at a time
  assert property (@(posedge clk) disable iff (!rst_n) b_valid |-> !write_held);
  assert property (@(posedge clk) disable iff (!rst_n) r_valid |-> !ar_held);
  assert property (@(posedge clk) disable iff (!rst_n) !lite_active |-> !b_valid && !r_valid);
`endif

endmodule

// Host register file

module nbl_host_regs #(
    parameter nbl_pkg::cfg_t CFG = nbl_pkg::CFG_DEFAULT,
    parameter type lite_req_t = nbl_pkg::lite_req_t,
    parameter type lite_rsp_t = nbl_pkg::lite_rsp_t,
    parameter int unsigned JOBS = 4,
    localparam int unsigned JOB_COUNT_W = $clog2(JOBS + 1)
) (
    input  logic                                 clk,
    input  logic                                 rst_n,
    input  lite_req_t                            lite_req,
    output lite_rsp_t                            lite_rsp,
    output logic                                 irq,
    output logic                                 ctrl_enable,
    output logic      [              31:0]       sq_base,
    output logic      [              15:0]       sq_size,
    output logic      [              15:0]       sq_tail,
    output logic                                 sq_reset,
    output logic      [              31:0]       cq_base,
    output logic      [              15:0]       cq_size,
    output logic      [              15:0]       cq_head,
    output logic                                 cq_reset,
    output logic                                 err_fetch,
    output logic                                 err_cpl,
    input  logic      [              15:0]       sq_head,
    input  logic      [              15:0]       cq_tail,
    input  logic                                 cq_phase,
    input  logic                                 block_idle,
    input  logic      [   JOB_COUNT_W-1:0]       job_count,
    input  logic                                 cpl_event,
    input  logic                                 fetch_err_event,
    input  logic      [              15:0]       fetch_err_index,
    input  logic                                 cpl_err_event,
    input  logic      [              15:0]       cpl_err_index,
    input  logic                                 load_event,
    input  logic                                 load_busy,
    input  logic      [              31:0]       load_status_word,
    input  logic      [              31:0]       code_geom_word,
    input  logic      [              31:0]       code_entries_word,
    input  logic      [              31:0]       code_index_word,
    input  logic      [              31:0]       code_data_word,
    input  logic      [nbl_pkg::SLOTS-1:0][31:0] slot_geom_word,
    output logic                                 code_geom_we,
    output logic                                 code_entries_we,
    output logic                                 code_index_we,
    output logic                                 code_data_we,
    output logic                                 code_commit_we,
    output logic      [              31:0]       code_wdata
);

  import nbl_pkg::SLOTS;
  import nbl_pkg::SLOT_W;
  import nbl_pkg::CIRC_W;
  import nbl_pkg::CIRC_MAX;
  import nbl_pkg::AXI_RESP_OKAY;
  import nbl_pkg::AXI_RESP_SLVERR;

  localparam int unsigned WORD_W = 10;
  localparam int unsigned INT_W = 3;
  localparam int unsigned ERR_W = 2;

  // Register word offsets
  localparam logic [WORD_W-1:0] REG_ID = 10'h000;
  localparam logic [WORD_W-1:0] REG_CONFIG = 10'h001;
  localparam logic [WORD_W-1:0] REG_CTRL = 10'h002;
  localparam logic [WORD_W-1:0] REG_STATUS = 10'h003;
  localparam logic [WORD_W-1:0] REG_INT_STATUS = 10'h004;
  localparam logic [WORD_W-1:0] REG_INT_ENABLE = 10'h005;
  localparam logic [WORD_W-1:0] REG_ERR_STATUS = 10'h006;
  localparam logic [WORD_W-1:0] REG_ERR_POSITION = 10'h007;
  localparam logic [WORD_W-1:0] REG_SQ_BASE = 10'h008;
  localparam logic [WORD_W-1:0] REG_SQ_SIZE = 10'h009;
  localparam logic [WORD_W-1:0] REG_SQ_TAIL = 10'h00A;
  localparam logic [WORD_W-1:0] REG_SQ_HEAD = 10'h00B;
  localparam logic [WORD_W-1:0] REG_CQ_BASE = 10'h00C;
  localparam logic [WORD_W-1:0] REG_CQ_SIZE = 10'h00D;
  localparam logic [WORD_W-1:0] REG_CQ_TAIL = 10'h00E;
  localparam logic [WORD_W-1:0] REG_CQ_HEAD = 10'h00F;
  localparam logic [WORD_W-1:0] REG_CODE_GEOM = 10'h010;
  localparam logic [WORD_W-1:0] REG_CODE_ENTRIES = 10'h011;
  localparam logic [WORD_W-1:0] REG_CODE_INDEX = 10'h012;
  localparam logic [WORD_W-1:0] REG_CODE_DATA = 10'h013;
  localparam logic [WORD_W-1:0] REG_CODE_COMMIT = 10'h014;
  localparam logic [WORD_W-1:0] REG_LOAD_STATUS = 10'h015;
  localparam logic [WORD_W-1:0] REG_SLOT_GEOM = 10'h018;

  localparam logic [31:0] ID_VALUE = 32'h4E42_4C01;
  localparam logic [15:0] RING_SIZE_MIN = 16'd2;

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
  logic [      31:0] w_data;
  logic [       3:0] w_strb;
  logic              b_valid;
  logic [       1:0] b_resp;
  logic              r_valid;
  logic [      31:0] r_data;
  logic [       1:0] r_resp;

  logic              write_go;
  logic              read_go;
  logic              write_ok;
  logic              read_ok;
  logic [      31:0] read_value;
  logic              ring_config_ok;

  logic [ INT_W-1:0] int_status;
  logic [ INT_W-1:0] int_enable;
  logic [ INT_W-1:0] int_set;
  logic [ ERR_W-1:0] err_status;
  logic [      15:0] err_sq_index;
  logic [      15:0] err_cq_index;

  logic [      31:0] config_word;
  logic [      31:0] status_word;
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
        aw_word <= lite_req.aw.addr[WORD_W+1:2];
        w_data <= lite_req.w.data;
        w_strb <= lite_req.w.strb;
      end
      if (lite_req.ar_valid && lite_rsp.ar_ready) begin
        ar_held <= 1'b1;
        ar_word <= lite_req.ar.addr[WORD_W+1:2];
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
    if (w_strb == 4'hF) begin
      unique case (aw_word)
        REG_CTRL, REG_INT_STATUS, REG_INT_ENABLE, REG_ERR_STATUS: write_ok = 1'b1;
        REG_SQ_BASE, REG_CQ_BASE: write_ok = ring_config_ok;
        REG_SQ_SIZE, REG_CQ_SIZE: write_ok = ring_config_ok && (w_data[15:0] >= RING_SIZE_MIN);
        REG_SQ_TAIL: write_ok = w_data[15:0] < sq_size;
        REG_CQ_HEAD: write_ok = w_data[15:0] < cq_size;
        REG_CODE_GEOM, REG_CODE_ENTRIES, REG_CODE_COMMIT: write_ok = !load_busy;
        REG_CODE_INDEX: write_ok = !load_busy && (w_data[CIRC_W-1:0] < CIRC_W'(CIRC_MAX));
        REG_CODE_DATA: write_ok = !load_busy && (code_index_word < CIRC_MAX);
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
        REG_SQ_BASE: sq_base <= {w_data[31:5], 5'b0};
        REG_SQ_SIZE: begin
          sq_size <= w_data[15:0];
          sq_tail <= '0;
        end
        REG_SQ_TAIL: sq_tail <= w_data[15:0];
        REG_CQ_BASE: cq_base <= {w_data[31:4], 4'b0};
        REG_CQ_SIZE: begin
          cq_size <= w_data[15:0];
          cq_head <= '0;
        end
        REG_CQ_HEAD: cq_head <= w_data[15:0];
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
  assign config_word = {8'(JOBS), 4'(SLOTS), 4'(CFG.GF_PMAX), 8'(CFG.NM), 8'(CFG.LANES)};
  assign status_word = {21'b0, 3'(job_count), 6'b0, |err_status, block_idle};
  assign slot_word_hit = (ar_word >= REG_SLOT_GEOM) && (ar_word < REG_SLOT_GEOM + WORD_W'(SLOTS));

  // Select read data
  always_comb begin
    read_ok = 1'b1;
    read_value = '0;
    unique case (ar_word)
      REG_ID: read_value = ID_VALUE;
      REG_CONFIG: read_value = config_word;
      REG_CTRL: read_value = {31'b0, ctrl_enable};
      REG_STATUS: read_value = status_word;
      REG_INT_STATUS: read_value = 32'(int_status);
      REG_INT_ENABLE: read_value = 32'(int_enable);
      REG_ERR_STATUS: read_value = 32'(err_status);
      REG_ERR_POSITION: read_value = {err_cq_index, err_sq_index};
      REG_SQ_BASE: read_value = sq_base;
      REG_SQ_SIZE: read_value = {16'b0, sq_size};
      REG_SQ_TAIL: read_value = {16'b0, sq_tail};
      REG_SQ_HEAD: read_value = {16'b0, sq_head};
      REG_CQ_BASE: read_value = cq_base;
      REG_CQ_SIZE: read_value = {16'b0, cq_size};
      REG_CQ_TAIL: read_value = {15'b0, cq_phase, cq_tail};
      REG_CQ_HEAD: read_value = {16'b0, cq_head};
      REG_CODE_GEOM: read_value = code_geom_word;
      REG_CODE_ENTRIES: read_value = code_entries_word;
      REG_CODE_INDEX: read_value = code_index_word;
      REG_CODE_DATA: read_value = code_data_word;
      REG_CODE_COMMIT: read_value = '0;
      REG_LOAD_STATUS: read_value = load_status_word;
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

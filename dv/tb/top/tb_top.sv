// Top-level testbench

`timescale 1ns / 1ps

module tb_top;

  import tb_top_pkg::*;

  parameter int unsigned LANES = 8;
  parameter int unsigned NM = 16;
  parameter int unsigned PMAX = 6;
  parameter int unsigned PIPES = 1;

  localparam nbl_pkg::cfg_t CFG = '{
      LANES: LANES,
      NM: NM,
      GF_PMAX: PMAX,
      AXI_ADDR_W: 32,
      AXI_DATA_W: 128,
      AXI_ID_W: 4,
      LITE_ADDR_W: 12,
      LITE_DATA_W: 32,
      SLOTS: 4,
      SLOT_ENTRIES: 96,
      PIPES: PIPES
  };

  // Targets and limits
  localparam int unsigned CYCLES_TARGET = 32000;
  localparam longint unsigned STALL_LIMIT = 100000;

  // Clock and reset
  logic clk = 1'b0;
  logic rst_n = 1'b1;
  longint unsigned cycle = 0;

  always #1.25 clk = !clk;

  // Assert reset with an edge, and hold assertions off until reset has been sampled on two clock edges.
  // Flops start from random values, and a synchronized reset that starts low sees no edge before the first clock.
  initial begin
    $assertoff;
    #0.5 rst_n = 1'b0;
    repeat (2) @(posedge clk);
    $asserton;
  end

  always @(posedge clk) cycle <= cycle + 1;

  // Buses
  nbl_pkg::lite_req_t lite_req;
  nbl_pkg::lite_rsp_t lite_rsp;
  nbl_pkg::axi_req_t axi_req;
  nbl_pkg::axi_rsp_t axi_rsp;
  logic irq;

`ifdef NBL_GATE_NETLIST
  // Leave the parameters to make synth, because the synthesized netlist has none
  nbl_top dut (
      .clk     (clk),
      .rst_n   (rst_n),
      .lite_req(lite_req),
      .lite_rsp(lite_rsp),
      .axi_req (axi_req),
      .axi_rsp (axi_rsp),
      .irq     (irq)
  );
`else
  nbl_top #(
      .CFG(CFG)
  ) dut (
      .clk     (clk),
      .rst_n   (rst_n),
      .lite_req(lite_req),
      .lite_rsp(lite_rsp),
      .axi_req (axi_req),
      .axi_rsp (axi_rsp),
      .irq     (irq)
  );
`endif

  nbl_axil_master_bfm lite (
      .clk     (clk),
      .rst_n   (rst_n),
      .lite_req(lite_req),
      .lite_rsp(lite_rsp)
  );

  nbl_axi_mem_bfm #(
      .BASE(MEM_BASE),
      .SIZE(MEM_SIZE)
  ) mem (
      .clk    (clk),
      .rst_n  (rst_n),
      .axi_req(axi_req),
      .axi_rsp(axi_rsp)
  );

  nbl_axi_checker protocol (
      .clk    (clk),
      .rst_n  (rst_n),
      .axi_req(axi_req),
      .axi_rsp(axi_rsp)
  );

  // Results and the scoreboard
  tb_report report = new;

  // Made once the memory model holds its store
  tb_scoreboard sb;
  string test_name = "awgn_decode";
  longint unsigned last_progress = 0;
  bit finishing = 1'b0;

  always @(posedge clk) report.cycle = cycle;

  function automatic void check(bit condition, string text);
    report.check(condition, text);
  endfunction

  function automatic void note(string text);
    report.note(text);
  endfunction

  // Interrupt monitor
  longint unsigned irq_high_cycles = 0;
  always @(posedge clk) if (irq) irq_high_cycles++;

  `include "tb_top_fw.svh"
  `include "tb_top_gf256.svh"
  `include "tb_top_tests.svh"
  `include "tb_top_pipes.svh"
  `include "tb_top_pipes_err.svh"
`ifdef NBL_GATE
  `include "tb_gate_tests.svh"
`endif

  // Irq stays low while the block is in reset
  logic [1:0] reset_age;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) reset_age <= '0;
    else reset_age <= {reset_age[0], 1'b1};
  end

  irq_quiet_in_reset :
  assert property (@(posedge clk) !reset_age[1] |-> !irq)
  else check(1'b0, "irq high while the block is in reset");

  // Count error responses by direction, response and ring
  function automatic int unsigned errors_sent(int unsigned kind, logic [1:0] resp, logic [31:0] low,
                                              logic [31:0] high);
    int unsigned count = 0;
    foreach (mem.store.events[i]) begin
      if (mem.store.events[i].kind == kind && mem.store.events[i].resp == resp &&
          mem.store.events[i].low >= low && mem.store.events[i].low <= high)
        count++;
    end
    return count;
  endfunction

`ifndef NBL_GATE
  // Collect the cover properties of the design, which count only in a build with --coverage-user.
  // A netlist has none of them. Each core counts its own, and the test plan sums them.
  localparam int unsigned CORE_COVERS = 11;
  localparam int unsigned COVER_RANK_BELOW_P = 0;
  localparam int unsigned COVER_WRAP_Z63 = 1;
  localparam int unsigned COVER_CONSECUTIVE_LAYERS = 2;
  localparam int unsigned COVER_WRITE_AT_READ = 3;
  localparam int unsigned COVER_WRITE_BETWEEN_READS = 4;
  localparam int unsigned COVER_READ_HELD_BY_INIT = 5;
  localparam int unsigned COVER_INIT_AFTER_DRAIN = 6;
  localparam int unsigned COVER_READ_AFTER_INIT = 7;
  localparam int unsigned COVER_HELD_BY_CHECK_NODES = 8;
  localparam int unsigned COVER_RANK_BELOW_8 = 9;
  localparam int unsigned COVER_STORED_BELOW_NM = 10;
  longint unsigned core_cover[PIPES][CORE_COVERS];

  for (genvar core = 0; core < PIPES; core++) begin : gen_core_cover
    int unsigned rank_below_p_lanes[LANES];
    int unsigned rank_below_8_lanes[LANES];
    int unsigned stored_below_nm_lanes[LANES];
    for (genvar lane = 0; lane < LANES; lane++) begin : gen_lane_cover
      always_comb begin
        rank_below_p_lanes[lane] =
            dut.gen_core[core].u_core.gen_lane[lane].u_cnu.u_basis.rank_below_p_hits;
        rank_below_8_lanes[lane] =
            dut.gen_core[core].u_core.gen_lane[lane].u_cnu.u_basis.rank_below_8_hits;
        stored_below_nm_lanes[lane] =
            dut.gen_core[core].u_core.gen_lane[lane].u_vnu.u_pack.stored_below_nm_hits;
      end
    end

    always_comb begin
      core_cover[core][COVER_RANK_BELOW_P] = 0;
      core_cover[core][COVER_RANK_BELOW_8] = 0;
      core_cover[core][COVER_STORED_BELOW_NM] = 0;
      for (int unsigned lane = 0; lane < LANES; lane++) begin
        core_cover[core][COVER_RANK_BELOW_P] += rank_below_p_lanes[lane];
        core_cover[core][COVER_RANK_BELOW_8] += rank_below_8_lanes[lane];
        core_cover[core][COVER_STORED_BELOW_NM] += stored_below_nm_lanes[lane];
      end
      core_cover[core][COVER_WRAP_Z63] =
          dut.gen_core[core].u_core.u_code.u_walk1.wrap_z63_hits +
          dut.gen_core[core].u_core.u_code.u_walk2.wrap_z63_hits;
      core_cover[core][COVER_CONSECUTIVE_LAYERS] =
          dut.gen_core[core].u_core.u_code.column_in_consecutive_layers_hits;
      core_cover[core][COVER_WRITE_AT_READ] =
          dut.gen_core[core].u_core.u_ctrl.u_issue.app_write_at_phase2_read_hits;
      core_cover[core][COVER_WRITE_BETWEEN_READS] =
          dut.gen_core[core].u_core.u_ctrl.u_issue.one_port_write_between_reads_hits;
      core_cover[core][COVER_READ_HELD_BY_INIT] =
          dut.gen_core[core].u_core.output_read_held_by_init_hits;
      core_cover[core][COVER_INIT_AFTER_DRAIN] =
          dut.gen_core[core].u_core.u_ctrl.init_after_max_iter_drain_hits;
      core_cover[core][COVER_READ_AFTER_INIT] =
          dut.gen_core[core].u_core.decode_read_after_init_hits;
      core_cover[core][COVER_HELD_BY_CHECK_NODES] =
          dut.gen_core[core].u_core.u_ctrl.u_issue.phase1_held_by_check_nodes_hits;
    end
  end

  // Decode jobs of each field that the build has, from the channel vector stage
  longint unsigned field_decode_jobs[nbl_pkg::P_GF16:nbl_pkg::P_GF256];
  for (genvar field = nbl_pkg::P_GF16; field <= nbl_pkg::P_GF256; field++) begin : gen_field_cover
    if (field <= PMAX) begin : gen_present
      always_comb field_decode_jobs[field] = dut.u_symllr.gen_field_cover[field].field_decode_hits;
    end else begin : gen_absent
      always_comb field_decode_jobs[field] = 0;
    end
  end

  function automatic longint unsigned core_cover_total(int unsigned kind);
    longint unsigned total = 0;
    for (int unsigned core = 0; core < PIPES; core++) total += core_cover[core][kind];
    return total;
  endfunction
`endif

  function automatic void cover_point(string name, longint unsigned count);
    $display("cover: %s %0d", name, count);
  endfunction

  // Print the cover points of the test plan
  task automatic print_cover();
    localparam logic [31:0] DATA_LOW = HEAP_BASE;
    localparam logic [31:0] DATA_HIGH = MEM_BASE + MEM_SIZE - 1;
    cover_point("reads_open_peak", protocol.reads_open_peak);
    cover_point("multiple_reads_open", protocol.multiple_reads_open);
    cover_point("interleaved_read_beats", protocol.interleaved_reads);
    cover_point("early_write_beats", protocol.early_write_beats);
    cover_point("zero_strobe_beats", protocol.zero_strobe_beats);
    cover_point("read_slverr", errors_sent(
                nbl_bfm_pkg::EVENT_R_ERROR, RESP_SLVERR, DATA_LOW, DATA_HIGH));
    cover_point("read_decerr", errors_sent(
                nbl_bfm_pkg::EVENT_R_ERROR, RESP_DECERR, DATA_LOW, DATA_HIGH));
    cover_point("write_slverr", errors_sent(
                nbl_bfm_pkg::EVENT_B_ERROR, RESP_SLVERR, DATA_LOW, DATA_HIGH));
    cover_point("write_decerr", errors_sent(
                nbl_bfm_pkg::EVENT_B_ERROR, RESP_DECERR, DATA_LOW, DATA_HIGH));
    cover_point("fetch_slverr", errors_sent(
                nbl_bfm_pkg::EVENT_R_ERROR, RESP_SLVERR, SQ_ADDR, CQ_ADDR - 1));
    cover_point("fetch_decerr", errors_sent(
                nbl_bfm_pkg::EVENT_R_ERROR, RESP_DECERR, SQ_ADDR, CQ_ADDR - 1));
    cover_point("completion_slverr", errors_sent(
                nbl_bfm_pkg::EVENT_B_ERROR, RESP_SLVERR, CQ_ADDR, HEAP_BASE - 1));
    cover_point("completion_decerr", errors_sent(
                nbl_bfm_pkg::EVENT_B_ERROR, RESP_DECERR, CQ_ADDR, HEAP_BASE - 1));
    cover_point("error_with_writes_open", mem.errors_with_writes_open);
    cover_point("load_busy_reads", load_busy_total);
    cover_point("completion_ring_full", cq_full_seen);
    cover_point("completion_ring_wraps", cq_wraps);
    cover_point("job_table_full", table_full_reads);
    cover_point("four_slots_in_flight", four_slots_in_flight);
    cover_point("punctured_decodes", sb.punctured_decodes);
    cover_point("shortened_decodes", sb.shortened_decodes);
    cover_point("tied_decodes", sb.tied_decodes);
    cover_point("lanes_wide_decodes", sb.lanes_wide_decodes);
    cover_point("eight_layer_decodes", sb.eight_layer_decodes);
`ifndef NBL_GATE
    cover_point("rank_below_p", core_cover_total(COVER_RANK_BELOW_P));
    cover_point("wrap_z63", core_cover_total(COVER_WRAP_Z63));
    cover_point("column_in_consecutive_layers", core_cover_total(COVER_CONSECUTIVE_LAYERS));
    cover_point("reload_with_jobs_queued", dut.u_host.u_slots.reload_with_jobs_queued_hits);
    cover_point("llr_error_mid_fetch", dut.llr_error_mid_fetch_hits);
    cover_point("app_write_at_phase2_read", core_cover_total(COVER_WRITE_AT_READ));
    cover_point("one_port_write_between_reads", core_cover_total(COVER_WRITE_BETWEEN_READS));
    cover_point("output_read_held_by_init", core_cover_total(COVER_READ_HELD_BY_INIT));
    cover_point("init_after_max_iter_drain", core_cover_total(COVER_INIT_AFTER_DRAIN));
    cover_point("decode_read_after_init", core_cover_total(COVER_READ_AFTER_INIT));
    cover_point("phase1_held_by_check_nodes", core_cover_total(COVER_HELD_BY_CHECK_NODES));
    cover_point("bubble_during_output", dut.u_host.u_jobs.bubble_during_output_hits);
    cover_point("field_change_during_output", dut.field_change_during_output_hits);
    if (PIPES > 1)
      cover_point("dispatch_beside_output", dut.u_host.u_jobs.dispatch_beside_output_hits);
    cover_point("stored_below_nm", core_cover_total(COVER_STORED_BELOW_NM));
    cover_point("rank_below_8", core_cover_total(COVER_RANK_BELOW_8));
    cover_point("tied_all_256", dut.u_symllr.tied_all_256_hits);
    for (int unsigned field = nbl_pkg::P_GF16; field <= PMAX; field++)
    cover_point($sformatf("gf%0d_decode_jobs", 1 << field), field_decode_jobs[field]);
`endif
    if (PMAX == 8) begin
      cover_point("nm_eff_below_nm", sb.nm_eff_below_nm_decodes);
      cover_point("ties_all_256", sb.ties_all_256_decodes);
      for (int unsigned p = 4; p <= 8; p++) begin
        cover_point($sformatf("gf%0d_decodes", 1 << p), sb.field_decodes[p]);
        cover_point($sformatf("gf%0d_encodes", 1 << p), sb.field_encodes[p]);
      end
    end
  endtask

  // Finish with the tally
  task automatic finish_test();
    finishing = 1'b1;
    check(lite.errors == 0, $sformatf("AXI4-Lite protocol faults: %0d", lite.errors));
    check(protocol.errors == 0, $sformatf(
          "AXI4 protocol faults: %0d (first: %s)", protocol.errors, protocol.first_error));
    print_cover();
    $display("%s: %0d cycles", test_name, cycle);
    $display("%0d passed, %0d failed", report.passed, report.failed);
    if (report.failed != 0) $fatal(1, "%s failed", test_name);
    $finish;
  endtask

  // Cycle watchdog: progress is a completion record, a load result or a test step
  initial begin
    longint unsigned limit;
    limit = 20_000_000;
    void'($value$plusargs("WATCHDOG=%d", limit));
    forever begin
      @(posedge clk);
      if (!finishing && (cycle > limit || cycle - last_progress > STALL_LIMIT)) begin
        check(1'b0, $sformatf(
              "watchdog: no progress since cycle %0d (%0d jobs awaiting completion)",
              last_progress,
              sb.expected.size()
              ));
        $display("watchdog: %s", protocol.open_summary());
        print_cover();
        $display("%0d passed, %0d failed", report.passed, report.failed);
        $fatal(1, "watchdog");
      end
    end
  end

  initial begin
    int unsigned seed;
    seed = 1;
    void'($value$plusargs("TEST=%s", test_name));
    report.test_name = test_name;
    sb = new(report, mem.store);
    sb.lanes = LANES;
    sb.nm = NM;
    if ($value$plusargs("SEED=%d", seed)) void'($urandom(seed));
    $display("tb_top: TEST=%s SEED=%0d LANES=%0d NM=%0d GF_PMAX=%0d", test_name, seed, LANES, NM,
             PMAX);
    read_options();
    fw.apply_reset(8);
`ifdef NBL_GATE
    if (test_name == "gate") test_gate();
    else run_test(test_name);
`else
    run_test(test_name);
`endif
    finish_test();
  end

endmodule

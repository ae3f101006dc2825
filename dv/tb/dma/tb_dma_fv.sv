// Random run of the DMA proof harness

module tb_dma_fv #(
    parameter int unsigned N_RD = 3,
    parameter int unsigned N_WR = 2,
    parameter int unsigned REQ_BYTES_W = 6,
    parameter int unsigned MAX_READS = 8,
    parameter longint unsigned CYCLES = 400_000
);

  localparam int unsigned ADDR_IN_W = 32;
  localparam int unsigned RESP_W = $bits(nbl_pkg::AXI_RESP_OKAY);
  localparam int unsigned PAGE_W = 12;
  localparam int unsigned PAGE_TAIL = 'hfc0;
  localparam int unsigned TAIL_BYTES = 63;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = !clk;

  // Free inputs of the harness
  logic [N_RD-1:0] rd_start = '0;
  logic [N_RD-1:0][ADDR_IN_W-1:0] rd_addr_in = '0;
  logic [N_RD-1:0][REQ_BYTES_W-1:0] rd_bytes_in = '0;
  logic [N_RD-1:0] rd_data_ready = '0;
  logic [N_RD-1:0] rd_cancel = '0;
  logic [N_WR-1:0] wr_start = '0;
  logic [N_WR-1:0][ADDR_IN_W-1:0] wr_addr_in = '0;
  logic [N_WR-1:0][REQ_BYTES_W-1:0] wr_bytes_in = '0;
  logic [N_WR-1:0] wr_data_valid = '0;
  logic [N_WR-1:0] wr_cancel = '0;
  logic ar_ready = 1'b0;
  logic aw_ready = 1'b0;
  logic w_ready_in = 1'b0;
  logic r_offer = 1'b0;
  logic [RESP_W-1:0] r_resp_in = '0;
  logic b_offer = 1'b0;
  logic [RESP_W-1:0] b_resp_in = '0;

  nbl_dma_fv #(
      .N_RD(N_RD),
      .N_WR(N_WR),
      .MAX_RD_OUT(MAX_READS),
      .BUF_BEATS(4),
      .REQ_BYTES_W(REQ_BYTES_W),
      .ADDR_BITS(32)
  ) u_fv (
      .clk(clk),
      .rst_n(rst_n),
      .rd_start(rd_start),
      .rd_addr_in(rd_addr_in),
      .rd_bytes_in(rd_bytes_in),
      .rd_data_ready(rd_data_ready),
      .rd_cancel(rd_cancel),
      .wr_start(wr_start),
      .wr_addr_in(wr_addr_in),
      .wr_bytes_in(wr_bytes_in),
      .wr_data_valid(wr_data_valid),
      .wr_cancel(wr_cancel),
      .ar_ready(ar_ready),
      .aw_ready(aw_ready),
      .w_ready_in(w_ready_in),
      .r_offer(r_offer),
      .r_resp_in(r_resp_in),
      .b_offer(b_offer),
      .b_resp_in(b_resp_in)
  );

  function automatic bit chance(int unsigned pct);
    return ($urandom_range(99) < pct);
  endfunction

  // Addresses near the ends of 4 KB pages, or anywhere
  function automatic logic [ADDR_IN_W-1:0] pick_addr();
    if (chance(50))
      return {(ADDR_IN_W - PAGE_W)'($urandom), PAGE_W'(PAGE_TAIL + $urandom_range(TAIL_BYTES))};
    return $urandom;
  endfunction

  // Count what the properties looked at
  longint unsigned read_requests = 0;
  longint unsigned read_errors = 0;
  longint unsigned write_requests = 0;
  longint unsigned write_bursts = 0;
  longint unsigned peak_reads = 0;

  always @(posedge clk) begin
    if (rst_n) begin
      for (int unsigned c = 0; c < N_RD; c++) begin
        if (u_fv.rd_done_valid[c]) read_requests++;
        if (u_fv.rd_done_valid[c] && u_fv.rd_done_err[c]) read_errors++;
      end
      for (int unsigned c = 0; c < N_WR; c++) if (u_fv.wr_done_valid[c]) write_requests++;
      if (u_fv.w_done) write_bursts++;
      if (longint'(u_fv.ar_count) > peak_reads) peak_reads = longint'(u_fv.ar_count);
    end
  end

  initial begin
    int unsigned error_pct;
    $display("tb_dma_fv: %0d cycles of random stimulus on the proof harness", CYCLES);
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    for (longint unsigned cycle = 0; cycle < CYCLES; cycle++) begin
      @(negedge clk);

      // Vary the error rate and the bus speed in long stretches
      if (cycle % 20000 == 0) error_pct = $urandom_range(10);
      for (int unsigned c = 0; c < N_RD; c++) begin
        rd_start[c] = chance(30);
        rd_addr_in[c] = pick_addr();
        rd_bytes_in[c] = REQ_BYTES_W'($urandom);
        rd_data_ready[c] = chance(70);
        rd_cancel[c] = chance(1);
      end
      for (int unsigned c = 0; c < N_WR; c++) begin
        wr_start[c] = chance(30);
        wr_addr_in[c] = pick_addr();
        wr_bytes_in[c] = REQ_BYTES_W'($urandom);
        wr_data_valid[c] = chance(70);
        wr_cancel[c] = chance(1);
      end
      ar_ready = chance(60);
      aw_ready = chance(60);
      w_ready_in = chance(60);
      r_offer = chance(cycle % 40000 < 20000 ? 20 : 90);
      r_resp_in = chance(error_pct) ? nbl_pkg::AXI_RESP_SLVERR : nbl_pkg::AXI_RESP_OKAY;
      b_offer = chance(50);
      b_resp_in = chance(error_pct) ? nbl_pkg::AXI_RESP_DECERR : nbl_pkg::AXI_RESP_OKAY;

      // Reset the harness and its memory in mid-traffic now and then
      if (cycle % 50000 == 49999) begin
        rst_n = 1'b0;
        @(negedge clk);
        rst_n = 1'b1;
      end
    end
    $display(
        "tb_dma_fv: %0d read requests (%0d with errors), %0d write requests, %0d write bursts, peak reads open %0d",
        read_requests, read_errors, write_requests, write_bursts, peak_reads);
    if (read_requests == 0 || write_bursts == 0 || peak_reads != longint'(MAX_READS)) begin
      $display("tb_dma_fv: stimulus did not reach the properties");
      $display("0 passed, 1 failed");
      $fatal(1, "tb_dma_fv: vacuous run");
    end
    $display("cover: harness_reads_at_limit %0d", u_fv.harness_reads_at_limit_hits);
    $display("cover: harness_write_burst_end %0d", u_fv.harness_write_burst_end_hits);
    $display("cover: reads_at_limit %0d", u_fv.u_dma.u_rd.reads_at_limit_hits);
    $display("cover: read_beside_held_client %0d", u_fv.u_dma.u_rd.read_beside_held_client_hits);
    $display("cover: read_error_beside_held_client %0d",
             u_fv.u_dma.u_rd.read_error_beside_held_client_hits);
    $display("cover: writes_at_limit %0d", u_fv.u_dma.u_wr.writes_at_limit_hits);
    $display("cover: write_beside_waiting_client %0d",
             u_fv.u_dma.u_wr.write_beside_waiting_client_hits);
    $display("cover: write_error_beside_waiting_client %0d",
             u_fv.u_dma.u_wr.write_error_beside_waiting_client_hits);
    $display("%0d passed, 0 failed", read_requests + write_requests);
    $finish;
  end

endmodule

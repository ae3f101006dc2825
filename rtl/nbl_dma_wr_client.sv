// DMA write client

module nbl_dma_wr_client #(
    parameter int unsigned DATA_W = 128,
    parameter int unsigned ADDR_W = 32,
    parameter int unsigned BYTES_W = 16,
    parameter int unsigned MAX_BURST = 8,
    parameter int unsigned PAGE_BEATS = MAX_BURST,
    parameter int unsigned BUF_BEATS = 16,
    parameter int unsigned MAX_OPEN = 8,
    localparam int unsigned BYTE_W = 8,
    localparam int unsigned BEAT_BYTES = DATA_W / BYTE_W,
    localparam int unsigned OFFSET_W = $clog2(BEAT_BYTES),
    localparam int unsigned BURST_W = $clog2(MAX_BURST + 1)
) (
    input  logic                  clk,
    input  logic                  rst_n,
    input  logic                  req_valid,
    output logic                  req_ready,
    input  logic [    ADDR_W-1:0] req_addr,
    input  logic [   BYTES_W-1:0] req_bytes,
    input  logic                  data_valid,
    output logic                  data_ready,
    input  logic [    DATA_W-1:0] data,
    output logic                  done_valid,
    output logic                  done_err,
    input  logic                  cancel,
    output logic                  issue_valid,
    output logic [    ADDR_W-1:0] issue_addr,
    output logic [   BURST_W-1:0] issue_beats,
    input  logic                  issue_grant,
    output logic                  send_valid,
    input  logic                  send_pop,
    output logic [    DATA_W-1:0] send_data,
    output logic [BEAT_BYTES-1:0] send_strb,
    input  logic                  resp_valid,
    input  logic                  resp_err
);

  localparam int unsigned BEATS_W = BYTES_W - OFFSET_W + 1;
  localparam int unsigned CREDIT_W = $clog2(BUF_BEATS + 1);
  localparam int unsigned OPEN_W = $clog2(MAX_OPEN + 1);
  localparam int unsigned SPAN_W = BYTES_W + 1;

  // Request state
  logic running;
  logic active;
  logic stop;
  logic [OFFSET_W-1:0] offset;
  logic [BEATS_W-1:0] client_beats;
  logic [BEATS_W-1:0] consumed;
  logic flush_pending;
  logic [BEATS_W-1:0] mem_last;
  logic [BEAT_BYTES-1:0] strb_first;
  logic [BEAT_BYTES-1:0] strb_last;
  logic [DATA_W-1:0] hold;

  // Issue and send state
  logic [BEATS_W-1:0] issue_left;
  logic [CREDIT_W-1:0] claimed;
  logic [BEATS_W-1:0] send_index;
  logic [OPEN_W-1:0] resp_pending;

  // Derived request figures
  logic accept;
  // Keep only the beat part of byte sums
  /* verilator lint_off UNUSEDSIGNAL */
  logic [SPAN_W-1:0] client_span;
  logic [SPAN_W-1:0] mem_span;
  logic [SPAN_W-1:0] mem_end;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [OFFSET_W-1:0] end_offset;
  logic [BEAT_BYTES-1:0] strb_first_new;
  logic [BEAT_BYTES-1:0] strb_last_new;

  // Realign path
  logic consume;
  logic flush;
  logic push;
  logic [DATA_W-1:0] aligned;

  // Beat buffer
  logic buf_in_ready;
  logic buf_out_valid;
  logic [DATA_W-1:0] buf_out_data;
  logic buf_pop;
  logic [CREDIT_W-1:0] buf_count;
  logic drain;
  logic finished;

  // Issue path
  logic [CREDIT_W-1:0] unclaimed;

  // Accept a request when idle
  assign req_ready = running && !active && !cancel;
  assign accept = req_valid && req_ready;

  // Size the request in client beats and memory beats
  assign client_span = SPAN_W'(req_bytes) + SPAN_W'(BEAT_BYTES - 1);
  assign mem_span = SPAN_W'(req_bytes) + SPAN_W'(req_addr[OFFSET_W-1:0]) + SPAN_W'(BEAT_BYTES - 1);
  assign mem_end = SPAN_W'(req_bytes) + SPAN_W'(req_addr[OFFSET_W-1:0]) - 1'b1;
  assign end_offset = req_bytes[OFFSET_W-1:0] + req_addr[OFFSET_W-1:0];

  // Mark the bytes of the first and last memory beats
  always_comb begin
    for (int unsigned b = 0; b < BEAT_BYTES; b++) begin
      strb_first_new[b] = (OFFSET_W'(b) >= req_addr[OFFSET_W-1:0]);
      strb_last_new[b]  = (end_offset == '0) || (OFFSET_W'(b) < end_offset);
    end
  end

  // Request state
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      running <= 1'b0;
      active <= 1'b0;
      stop <= 1'b0;
      offset <= '0;
      client_beats <= '0;
      flush_pending <= 1'b0;
      mem_last <= '0;
      strb_first <= '0;
      strb_last <= '0;
      done_valid <= 1'b0;
    end else begin
      running <= 1'b1;
      done_valid <= 1'b0;
      if (accept) begin
        active <= 1'b1;
        stop <= 1'b0;
        offset <= req_addr[OFFSET_W-1:0];
        client_beats <= client_span[SPAN_W-1:OFFSET_W];
        flush_pending <= (mem_span[SPAN_W-1:OFFSET_W] != client_span[SPAN_W-1:OFFSET_W]);
        mem_last <= mem_end[SPAN_W-1:OFFSET_W];
        strb_first <= strb_first_new;
        strb_last <= strb_last_new;
      end else begin
        if (active && (cancel || (resp_valid && resp_err))) begin
          stop <= 1'b1;
        end
        if (flush) flush_pending <= 1'b0;
        if (finished) begin
          active <= 1'b0;
          done_valid <= 1'b1;
        end
      end
    end
  end

  // Take client beats, consuming without storing after a stop
  assign data_ready = active && (consumed != client_beats) && (stop || buf_in_ready);
  assign consume = data_valid && data_ready;
  assign flush = active && (consumed == client_beats) && flush_pending && (stop || buf_in_ready);
  assign push = (consume || flush) && !stop;

  // Shift the stream up by the start offset
  nbl_dma_align #(
      .DATA_W(DATA_W)
  ) u_align (
      .upper  (flush ? '0 : data),
      .lower  ((offset == '0) ? data : hold),
      .shift  (OFFSET_W'(0) - offset),
      .aligned(aligned)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      consumed <= '0;
      hold <= '0;
    end else if (accept) begin
      consumed <= '0;
      hold <= '0;
    end else if (consume) begin
      consumed <= consumed + 1'b1;
      hold <= data;
    end
  end

  // Buffer memory beats until a whole burst is present
  nbl_fifo #(
      .DEPTH(BUF_BEATS),
      .WIDTH(DATA_W)
  ) u_buffer (
      .clk(clk),
      .rst_n(rst_n),
      .flush(1'b0),
      .in_valid(push),
      .in_ready(buf_in_ready),
      .in_data(aligned),
      .out_valid(buf_out_valid),
      .out_ready(buf_pop),
      .out_data(buf_out_data),
      .count(buf_count)
  );

  // Walk the request in bursts
  nbl_dma_burst #(
      .ADDR_W(ADDR_W),
      .OFFSET_W(OFFSET_W),
      .BEATS_W(BEATS_W),
      .MAX_BURST(MAX_BURST),
      .PAGE_BEATS(PAGE_BEATS)
  ) u_burst (
      .clk(clk),
      .rst_n(rst_n),
      .start(accept),
      .start_addr(req_addr[ADDR_W-1:OFFSET_W]),
      .start_beats(mem_span[SPAN_W-1:OFFSET_W]),
      .grant(issue_grant),
      .addr(issue_addr),
      .beats(issue_beats),
      .left(issue_left)
  );

  // Show the error to the producer at once and hold it until the next request
  assign done_err = stop;

  // Claim a burst only once all of its beats are buffered. The W channel then never waits for a
  // client, and a burst whose address was issued always completes, also after an error. No burst is
  // claimed after an error or a cancel.
  assign issue_valid = active && !stop && !cancel && (issue_left != '0) &&
      (CREDIT_W'(issue_beats) <= unclaimed);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      claimed <= '0;
      unclaimed <= '0;
      send_index <= '0;
      resp_pending <= '0;
    end else begin
      if (accept) send_index <= '0;
      else if (send_pop) send_index <= send_index + 1'b1;
      claimed <= claimed + (issue_grant ? CREDIT_W'(issue_beats) : '0) - CREDIT_W'(send_pop);
      unclaimed <= unclaimed + CREDIT_W'(push) - (issue_grant ? CREDIT_W'(issue_beats) : '0) - CREDIT_W'(drain);
      resp_pending <= resp_pending + OPEN_W'(issue_grant) - OPEN_W'(resp_valid);
    end
  end

  // Send claimed beats, with no byte enabled from the cycle of a cancel or after an error
  assign send_valid = (claimed != '0);
  assign send_data  = buf_out_data;

  always_comb begin
    send_strb = '1;
    if (send_index == '0) send_strb = send_strb & strb_first;
    if (send_index == mem_last) send_strb = send_strb & strb_last;
    if (stop || cancel) send_strb = '0;
  end

  // Drop unclaimed beats after a stop
  assign drain = stop && (claimed == '0) && buf_out_valid;
  assign buf_pop = send_pop || drain;

  // Finish after the last client beat and the last response
  assign finished = active && (consumed == client_beats) && !flush_pending && (claimed == '0) &&
      (buf_count == '0) && (resp_pending == '0) && ((issue_left == '0) || stop);

`ifndef SYNTHESIS
  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // Client handshakes
  assert property (accept |-> req_bytes != '0)
  else $error("nbl_dma_wr_client: request of zero bytes");
  assert property (!running |-> !req_ready && !data_ready)
  else $error("nbl_dma_wr_client: port open in reset");

  // Beat accounting
  assert property (consumed <= client_beats)
  else $error("nbl_dma_wr_client: consumed past the request");
  assert property (claimed <= buf_count)
  else $error("nbl_dma_wr_client: burst claimed without its beats");
  assert property (claimed + unclaimed == buf_count)
  else $error("nbl_dma_wr_client: buffered beats lost");
  assert property (send_pop |-> send_valid && buf_out_valid && !drain)
  else $error("nbl_dma_wr_client: send without a claimed beat");
  assert property (push |-> buf_in_ready)
  else $error("nbl_dma_wr_client: buffer overflow");
  assert property (send_pop |-> send_index <= mem_last)
  else $error("nbl_dma_wr_client: sent past the request");
  assert property (finished && !stop |-> send_index == mem_last + 1'b1)
  else $error("nbl_dma_wr_client: done before every beat was sent");

  // Response bounds
  assert property (resp_valid |-> resp_pending != '0)
  else $error("nbl_dma_wr_client: response without an open burst");
  assert property (resp_pending <= OPEN_W'(MAX_OPEN))
  else $error("nbl_dma_wr_client: too many open bursts");

  // No full buffer holds back another client: a burst is claimed only with all its beats buffered
  assert property (issue_grant |-> issue_valid && CREDIT_W'(issue_beats) <= unclaimed)
  else $error("nbl_dma_wr_client: burst claimed before its beats");

  // Abort: the error shows in the next cycle and holds, no burst is claimed after it, and every
  // beat sent after it has no byte enabled
  assert property (active && resp_valid && resp_err |=> done_err)
  else $error("nbl_dma_wr_client: error response not shown to the producer");
  assert property (done_err && !accept |=> done_err)
  else $error("nbl_dma_wr_client: error dropped before the next request");
  assert property (issue_grant |-> !done_err && !cancel)
  else $error("nbl_dma_wr_client: burst claimed after an error or cancel");
  assert property (send_pop && (done_err || cancel) |-> send_strb == '0)
  else $error("nbl_dma_wr_client: byte enabled after an error or cancel");
`endif

endmodule

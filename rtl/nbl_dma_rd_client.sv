// DMA read client

module nbl_dma_rd_client #(
    parameter int unsigned DATA_W = 128,
    parameter int unsigned ADDR_W = 32,
    parameter int unsigned BYTES_W = 16,
    parameter int unsigned MAX_BURST = 8,
    parameter int unsigned PAGE_BEATS = MAX_BURST,
    parameter int unsigned BUF_BEATS = 16,
    localparam int unsigned BYTE_W = 8,
    localparam int unsigned BEAT_BYTES = DATA_W / BYTE_W,
    localparam int unsigned OFFSET_W = $clog2(BEAT_BYTES),
    localparam int unsigned BEATS_W = BYTES_W - OFFSET_W + 1,
    localparam int unsigned BURST_W = $clog2(MAX_BURST + 1),
    localparam int unsigned CREDIT_W = $clog2(BUF_BEATS + 1)
) (
    input  logic               clk,
    input  logic               rst_n,
    input  logic               req_valid,
    output logic               req_ready,
    input  logic [ ADDR_W-1:0] req_addr,
    input  logic [BYTES_W-1:0] req_bytes,
    output logic               data_valid,
    input  logic               data_ready,
    output logic [ DATA_W-1:0] data,
    output logic               data_last,
    output logic               done_valid,
    output logic               done_err,
    input  logic               cancel,
    output logic               issue_valid,
    output logic [ ADDR_W-1:0] issue_addr,
    output logic [BURST_W-1:0] issue_beats,
    input  logic               issue_grant,
    input  logic               beat_valid,
    input  logic [ DATA_W-1:0] beat_data,
    input  logic               beat_err
);

  localparam int unsigned SPAN_W = BYTES_W + 1;
  localparam int unsigned OUT_W = DATA_W + 1;
  localparam int unsigned OUT_DEPTH = 2;
  localparam int unsigned OUT_COUNT_W = $clog2(OUT_DEPTH + 1);

  // Request state
  logic running;
  logic active;
  logic stop;
  logic [OFFSET_W-1:0] offset;
  logic [BEAT_BYTES-1:0] tail_keep;
  logic [BEATS_W-1:0] in_beats;
  logic [BEATS_W-1:0] out_last;
  logic out_open;

  // Issue state
  logic [BEATS_W-1:0] issue_left;
  logic [BEATS_W-1:0] issued;
  logic [CREDIT_W-1:0] credit;

  // Realign state
  logic [BEATS_W-1:0] in_index;
  logic [BEATS_W-1:0] out_index;
  logic [DATA_W-1:0] hold;

  // Derived request figures
  logic accept;
  // Keep only the beat part of byte sums
  /* verilator lint_off UNUSEDSIGNAL */
  logic [SPAN_W-1:0] in_span;
  logic [BYTES_W-1:0] bytes_minus_one;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [BEAT_BYTES-1:0] tail_keep_new;

  // Beat buffer and output queue
  logic buf_in_ready;
  logic buf_out_valid;
  logic [DATA_W-1:0] buf_out_data;
  logic buf_pop;
  logic [CREDIT_W-1:0] buf_count;
  logic out_in_ready;
  logic out_valid;
  logic [OUT_W-1:0] out_data;
  // Queue level unused
  /* verilator lint_off UNUSEDSIGNAL */
  logic [OUT_COUNT_W-1:0] out_count;
  /* verilator lint_on UNUSEDSIGNAL */

  // Realign path
  logic from_buffer;
  logic source_ready;
  logic consume;
  logic flush;
  logic emit;
  logic emit_last;
  logic [DATA_W-1:0] beat;
  logic [DATA_W-1:0] aligned;
  logic [DATA_W-1:0] keep_mask;
  logic [DATA_W-1:0] emit_data;
  logic pop_last;

  // Accept a request when idle
  assign req_ready = running && !active && !cancel;
  assign accept = req_valid && req_ready;

  // Size the request in memory beats and client beats
  assign in_span = SPAN_W'(req_bytes) + SPAN_W'(req_addr[OFFSET_W-1:0]) + SPAN_W'(BEAT_BYTES - 1);
  assign bytes_minus_one = req_bytes - 1'b1;

  always_comb begin
    for (int unsigned b = 0; b < BEAT_BYTES; b++) begin
      tail_keep_new[b] = (req_bytes[OFFSET_W-1:0] == '0) || (OFFSET_W'(b) < req_bytes[OFFSET_W-1:0]);
    end
  end

  // Request state
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      running <= 1'b0;
      active <= 1'b0;
      stop <= 1'b0;
      offset <= '0;
      tail_keep <= '0;
      in_beats <= '0;
      out_last <= '0;
      out_open <= 1'b0;
      done_valid <= 1'b0;
    end else begin
      running <= 1'b1;
      done_valid <= 1'b0;
      if (accept) begin
        active <= 1'b1;
        stop <= 1'b0;
        offset <= req_addr[OFFSET_W-1:0];
        tail_keep <= tail_keep_new;
        in_beats <= in_span[SPAN_W-1:OFFSET_W];
        out_last <= BEATS_W'(bytes_minus_one[BYTES_W-1:OFFSET_W]);
        out_open <= 1'b1;
      end else begin
        if (active && (cancel || (beat_valid && beat_err))) begin
          stop <= 1'b1;
        end
        if (emit && emit_last) out_open <= 1'b0;
        if (pop_last) begin
          active <= 1'b0;
          done_valid <= 1'b1;
        end
      end
    end
  end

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
      .start_beats(in_span[SPAN_W-1:OFFSET_W]),
      .grant(issue_grant),
      .addr(issue_addr),
      .beats(issue_beats),
      .left(issue_left)
  );

  // Show the error to the consumer at once and hold it until the next request, so that a consumer
  // of several streams can stop them all long before this request ends
  assign done_err = stop;

  // Issue no burst after an error or a cancel
  assign issue_valid = active && !stop && !cancel && (issue_left != '0) &&
      (CREDIT_W'(issue_beats) <= credit);

  // Reserve buffer space for every beat of a burst before it is issued. Read data is then never
  // refused, so a client that stalls cannot hold up the R channel for the others.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      issued <= '0;
      credit <= CREDIT_W'(BUF_BEATS);
    end else begin
      if (accept) issued <= '0;
      else if (issue_grant) issued <= issued + BEATS_W'(issue_beats);
      credit <= credit - (issue_grant ? CREDIT_W'(issue_beats) : '0) + CREDIT_W'(buf_pop);
    end
  end

  // Buffer read beats against the reserved space
  nbl_fifo #(
      .DEPTH(BUF_BEATS),
      .WIDTH(DATA_W)
  ) u_buffer (
      .clk(clk),
      .rst_n(rst_n),
      .flush(1'b0),
      .in_valid(beat_valid),
      .in_ready(buf_in_ready),
      .in_data(beat_data),
      .out_valid(buf_out_valid),
      .out_ready(buf_pop),
      .out_data(buf_out_data),
      .count(buf_count)
  );

  // Take buffered beats, or zeros for the beats that were never issued after a stop
  assign from_buffer = (in_index < issued);
  assign source_ready = from_buffer ? buf_out_valid : stop;
  assign consume = active && (in_index != in_beats) && source_ready && out_in_ready;
  assign flush = active && out_open && (in_index == in_beats) && out_in_ready;
  assign buf_pop = consume && from_buffer;
  assign beat = from_buffer ? buf_out_data : '0;

  // Shift the stream down by the start offset
  nbl_dma_align #(
      .DATA_W(DATA_W)
  ) u_align (
      .upper  (flush ? '0 : beat),
      .lower  ((offset == '0) ? beat : hold),
      .shift  (offset),
      .aligned(aligned)
  );

  // Emit every beat except the first of an offset request
  assign emit = flush || (consume && !((offset != '0) && (in_index == '0)));
  assign emit_last = out_open && (out_index == out_last);

  always_comb begin
    for (int unsigned b = 0; b < BEAT_BYTES; b++) begin
      keep_mask[BYTE_W*b+:BYTE_W] = (emit_last && !tail_keep[b]) ? '0 : '1;
    end
  end

  assign emit_data = stop ? '0 : (aligned & keep_mask);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_index <= '0;
      hold <= '0;
    end else if (accept) begin
      in_index <= '0;
      hold <= '0;
    end else if (consume) begin
      in_index <= in_index + 1'b1;
      hold <= beat;
    end
  end

  // Count output beats
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) out_index <= '0;
    else if (accept) out_index <= '0;
    else if (emit) out_index <= out_index + 1'b1;
  end

  // Hold two beats for the client
  nbl_fifo #(
      .DEPTH(OUT_DEPTH),
      .WIDTH(OUT_W)
  ) u_out (
      .clk(clk),
      .rst_n(rst_n),
      .flush(1'b0),
      .in_valid(emit),
      .in_ready(out_in_ready),
      .in_data({emit_last, emit_data}),
      .out_valid(out_valid),
      .out_ready(data_ready),
      .out_data(out_data),
      .count(out_count)
  );

  assign data_valid = out_valid;
  assign data = out_data[DATA_W-1:0];
  assign data_last = out_data[DATA_W];
  assign pop_last = data_valid && data_ready && data_last;

`ifndef SYNTHESIS
  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  logic [BEATS_W-1:0] delivered;
  logic taken;
  logic stalled;

  // Count beats handed to the client
  assign taken   = data_valid && data_ready;
  assign stalled = data_valid && !data_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) delivered <= '0;
    else if (accept) delivered <= '0;
    else if (taken) delivered <= delivered + 1'b1;
  end

  // Client handshakes
  assert property (stalled |=> data_valid && $stable(data) && $stable(data_last))
  else $error("nbl_dma_rd_client: data changed while stalled");
  assert property (accept |-> req_bytes != '0)
  else $error("nbl_dma_rd_client: request of zero bytes");
  assert property (!running |-> !req_ready && !data_valid)
  else $error("nbl_dma_rd_client: port open in reset");

  // Beat accounting: the byte count rounded up to beats, last flag on the last
  assert property (taken |-> active && delivered <= out_last && data_last == (delivered == out_last))
  else $error("nbl_dma_rd_client: beat count or last flag wrong");
  assert property (done_valid |-> delivered == out_last + 1'b1)
  else $error("nbl_dma_rd_client: done before every beat");
  assert property (active |-> issued + issue_left == in_beats)
  else $error("nbl_dma_rd_client: issue count lost");
  assert property (in_index <= in_beats)
  else $error("nbl_dma_rd_client: consumed past the request");

  // Buffer bounds
  assert property (beat_valid |-> buf_in_ready && active)
  else $error("nbl_dma_rd_client: read beat without reserved space");
  assert property (int'(buf_count) + int'(credit) <= BUF_BEATS)
  else $error("nbl_dma_rd_client: reservation out of range");
  assert property (pop_last |-> credit == CREDIT_W'(BUF_BEATS))
  else $error("nbl_dma_rd_client: read data left at done");

  // No full buffer holds back another client: a burst is granted only against reserved space
  assert property (issue_grant |-> issue_valid && CREDIT_W'(issue_beats) <= credit)
  else $error("nbl_dma_rd_client: burst granted without its buffer space");

  // Abort: the error shows in the next cycle and holds, and no burst is granted after it
  assert property (active && beat_valid && beat_err |=> done_err)
  else $error("nbl_dma_rd_client: error response not shown to the consumer");
  assert property (done_err && !accept |=> done_err)
  else $error("nbl_dma_rd_client: error dropped before the next request");
  assert property (issue_grant |-> !done_err && !cancel)
  else $error("nbl_dma_rd_client: burst granted after an error or cancel");
`endif

endmodule

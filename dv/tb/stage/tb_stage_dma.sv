// DMA client stand-in with byte memory

module tb_stage_dma #(
    parameter int unsigned N_RD = 2,
    parameter int unsigned N_WR = 3
) (
    input  logic                   clk,
    input  logic                   rst_n,
    input  logic [N_RD-1:0]        rd_req_valid,
    output logic [N_RD-1:0]        rd_req_ready,
    input  logic [N_RD-1:0][ 31:0] rd_req_addr,
    input  logic [N_RD-1:0][ 15:0] rd_req_bytes,
    output logic [N_RD-1:0]        rd_data_valid,
    input  logic [N_RD-1:0]        rd_data_ready,
    output logic [N_RD-1:0][127:0] rd_data,
    output logic [N_RD-1:0]        rd_data_last,
    output logic [N_RD-1:0]        rd_done_valid,
    output logic [N_RD-1:0]        rd_done_err,
    input  logic [N_RD-1:0]        rd_cancel,
    input  logic [N_WR-1:0]        wr_req_valid,
    output logic [N_WR-1:0]        wr_req_ready,
    input  logic [N_WR-1:0][ 31:0] wr_req_addr,
    input  logic [N_WR-1:0][ 15:0] wr_req_bytes,
    input  logic [N_WR-1:0]        wr_data_valid,
    output logic [N_WR-1:0]        wr_data_ready,
    input  logic [N_WR-1:0][127:0] wr_data,
    output logic [N_WR-1:0]        wr_done_valid,
    output logic [N_WR-1:0]        wr_done_err,
    input  logic [N_WR-1:0]        wr_cancel
);

  // Byte memory, unwritten bytes read as 0xEE
  logic [7:0] mem[logic [31:0]];

  // Stall percentages and error injection, set by the testbench
  int unsigned stall_percent = 30;
  int rd_err_beat[N_RD];
  int wr_err_req[N_WR];
  int unsigned rd_requests[N_RD];
  int unsigned wr_requests[N_WR];
  logic [31:0] last_rd_addr[N_RD];
  int unsigned last_rd_bytes[N_RD];
  logic [31:0] last_wr_addr[N_WR];
  int unsigned last_wr_bytes[N_WR];
  int unsigned protocol_errors = 0;

  // Time of the last done of each client, its error flag, and whether its request saw a cancel
  time rd_done_time[N_RD];
  bit rd_done_error[N_RD];
  bit rd_cancel_seen[N_RD];
  time wr_done_time[N_WR];
  bit wr_cancel_seen[N_WR];

  // Error level of each request as the DMA shows it, from the cycle after its error or cancel
  // until the next request, with the times of the first error and the first cancel
  bit rd_err_level[N_RD];
  bit wr_err_level[N_WR];
  time rd_err_time[N_RD];
  time wr_err_time[N_WR];
  time rd_cancel_time[N_RD];
  time wr_cancel_time[N_WR];
  time rd_accept_time[N_RD];
  time wr_accept_time[N_WR];

  initial begin
    for (int c = 0; c < N_RD; c++) rd_err_beat[c] = -1;
    for (int c = 0; c < N_WR; c++) wr_err_req[c] = -1;
  end

  function automatic logic [7:0] read_byte(logic [31:0] addr);
    if (mem.exists(addr)) return mem[addr];
    return 8'hEE;
  endfunction

  function automatic logic stall();
    return ($urandom_range(99) < stall_percent);
  endfunction

  // Clear bookkeeping between runs
  task automatic clear();
    mem.delete();
    for (int c = 0; c < N_RD; c++) begin
      rd_err_beat[c] = -1;
      rd_requests[c] = 0;
    end
    for (int c = 0; c < N_WR; c++) begin
      wr_err_req[c]  = -1;
      wr_requests[c] = 0;
    end
  endtask

  // Read clients: outputs change after a rising edge, inputs are sampled at the falling edge
  for (genvar c = 0; c < N_RD; c++) begin : gen_rd
    logic req_ready = 1'b0;
    logic data_valid = 1'b0;
    logic [127:0] data_out = '0;
    logic data_last = 1'b0;
    logic done_valid = 1'b0;
    logic done_err = 1'b0;

    // Drive each client from its own variables so that processes never share one
    assign rd_req_ready[c] = req_ready;
    assign rd_data_valid[c] = data_valid;
    assign rd_data[c] = data_out;
    assign rd_data_last[c] = data_last;
    assign rd_done_valid[c] = done_valid;
    assign rd_done_err[c] = done_err;

    // Show the error level one cycle after it is raised, at a falling edge
    always @(posedge clk) done_err <= rst_n && rd_err_level[c];

    // Raise the error level of the request, on an error beat or a cancel
    function automatic void raise_error(bit by_cancel);
      if (!rd_err_level[c]) rd_err_time[c] = $time;
      if (by_cancel && !rd_cancel_seen[c]) rd_cancel_time[c] = $time;
      if (by_cancel) rd_cancel_seen[c] = 1'b1;
      rd_err_level[c] = 1'b1;
    endfunction

    initial begin
      forever begin
        logic [31:0] addr;
        int unsigned bytes;
        int unsigned beats;
        logic err;
        int err_beat;

        // Accept a request
        @(posedge clk);
        done_valid <= 1'b0;
        data_valid <= 1'b0;
        if (!rst_n) begin
          req_ready <= 1'b0;
          rd_err_level[c] = 1'b0;
          continue;
        end
        req_ready <= !stall();
        @(negedge clk);
        if (!(rst_n && rd_req_valid[c] && rd_req_ready[c])) continue;
        addr = rd_req_addr[c];
        bytes = 32'(rd_req_bytes[c]);
        rd_err_level[c] = 1'b0;
        rd_cancel_seen[c] = 1'b0;
        rd_accept_time[c] = $time;
        @(posedge clk);
        req_ready <= 1'b0;
        if (bytes == 0) begin
          $error("tb_stage_dma: read request of zero bytes on client %0d", c);
          protocol_errors++;
        end
        last_rd_addr[c]  = addr;
        last_rd_bytes[c] = bytes;
        rd_requests[c]++;
        beats = (bytes + 15) / 16;
        err = 1'b0;
        err_beat = rd_err_beat[c];
        rd_err_beat[c] = -1;

        // Deliver the beats, zeros after an error. Each variable gets one assignment per
        // edge: Verilator 5.052 can commit two nonblocking assignments of one time step
        // from a suspended process in the wrong order.
        for (int unsigned beat = 0; beat < beats && rst_n; beat++) begin
          logic [127:0] data;
          if (stall()) begin
            data_valid <= 1'b0;
            do begin
              @(negedge clk);
              if (rd_cancel[c]) begin
                err = 1'b1;
                raise_error(1'b1);
              end
              @(posedge clk);
            end while (stall() && rst_n);
          end
          if (err_beat >= 0 && beat >= unsigned'(err_beat)) err = 1'b1;
          for (int unsigned b = 0; b < 16; b++) begin
            data[8*b+:8] = (16 * beat + b < bytes) ? read_byte(addr + 16 * beat + b) : 8'hA5;
          end
          if (err) data = '0;
          data_valid <= 1'b1;
          data_out   <= data;
          data_last  <= (beat == beats - 1);
          do begin
            @(negedge clk);
            if (rd_cancel[c]) begin
              err = 1'b1;
              raise_error(1'b1);
            end else if (err) begin
              raise_error(1'b0);
            end
          end while (rst_n && !rd_data_ready[c]);
          @(posedge clk);
        end
        data_valid <= 1'b0;
        data_last  <= 1'b0;
        if (!rst_n) continue;

        // Report the end of the request
        repeat ($urandom_range(
            3
        )) begin
          @(negedge clk);
          if (rd_cancel[c]) begin
            err = 1'b1;
            raise_error(1'b1);
          end
          @(posedge clk);
        end
        rd_done_time[c]  = $time;
        rd_done_error[c] = err;
        done_valid <= 1'b1;
      end
    end
  end

  // Write clients
  for (genvar c = 0; c < N_WR; c++) begin : gen_wr
    logic req_ready = 1'b0;
    logic data_ready = 1'b0;
    logic done_valid = 1'b0;
    logic done_err = 1'b0;

    assign wr_req_ready[c]  = req_ready;
    assign wr_data_ready[c] = data_ready;
    assign wr_done_valid[c] = done_valid;
    assign wr_done_err[c]   = done_err;

    always @(posedge clk) done_err <= rst_n && wr_err_level[c];

    function automatic void raise_error(bit by_cancel);
      if (!wr_err_level[c]) wr_err_time[c] = $time;
      if (by_cancel && !wr_cancel_seen[c]) wr_cancel_time[c] = $time;
      if (by_cancel) wr_cancel_seen[c] = 1'b1;
      wr_err_level[c] = 1'b1;
    endfunction

    initial begin
      forever begin
        logic [31:0] addr;
        int unsigned bytes;
        int unsigned beats;
        int unsigned beat;
        int err_at;
        logic err;

        // Accept a request
        @(posedge clk);
        done_valid <= 1'b0;
        data_ready <= 1'b0;
        if (!rst_n) begin
          req_ready <= 1'b0;
          wr_err_level[c] = 1'b0;
          continue;
        end
        req_ready <= !stall();
        @(negedge clk);
        if (!(rst_n && wr_req_valid[c] && wr_req_ready[c])) continue;
        addr = wr_req_addr[c];
        bytes = 32'(wr_req_bytes[c]);
        wr_err_level[c] = 1'b0;
        wr_cancel_seen[c] = 1'b0;
        wr_accept_time[c] = $time;
        @(posedge clk);
        req_ready <= 1'b0;
        if (bytes == 0) begin
          $error("tb_stage_dma: write request of zero bytes on client %0d", c);
          protocol_errors++;
        end
        last_wr_addr[c] = addr;
        last_wr_bytes[c] = bytes;
        beats = (bytes + 15) / 16;
        err = 1'b0;

        // Answer the armed request with an error once one of its beats is taken
        err_at = (wr_err_req[c] == int'(wr_requests[c])) ? int'($urandom_range(beats - 1)) : -1;
        wr_requests[c]++;

        // Take every beat, storing only before an error
        beat = 0;
        while (beat < beats && rst_n) begin
          data_ready <= !stall();
          @(negedge clk);
          if (wr_cancel[c]) begin
            err = 1'b1;
            raise_error(1'b1);
          end
          if (wr_data_valid[c] && wr_data_ready[c]) begin
            if (err_at >= 0 && beat >= unsigned'(err_at)) begin
              err = 1'b1;
              raise_error(1'b0);
            end
            if (!err) begin
              for (int unsigned b = 0; b < 16; b++) begin
                if (16 * beat + b < bytes) mem[addr+16*beat+b] = wr_data[c][8*b+:8];
              end
            end
            beat++;
          end
          @(posedge clk);
        end
        data_ready <= 1'b0;
        if (!rst_n) continue;

        // Report after the responses
        repeat ($urandom_range(
            6
        )) begin
          @(negedge clk);
          if (wr_cancel[c]) begin
            err = 1'b1;
            raise_error(1'b1);
          end
          @(posedge clk);
        end
        wr_done_time[c] = $time;
        done_valid <= 1'b1;
      end
    end
  end

endmodule

// Encoder walk of the code table

module nbl_enc_walk #(
    parameter nbl_pkg::cfg_t CFG = nbl_pkg::CFG_DEFAULT
) (
    input  logic                                       clk,
    input  logic                                       rst_n,
    input  logic                                       clear,
    input  logic                                       scan_start,
    input  logic            [     nbl_pkg::SLOT_W-1:0] job_slot,
    input  logic            [     nbl_pkg::CIRC_W-1:0] job_entries,
    input  logic            [        nbl_pkg::Z_W-1:0] job_z,
    input  logic            [nbl_pkg::ROW_COUNT_W-1:0] job_rows,
    input  logic            [nbl_pkg::COL_COUNT_W-1:0] info_cols,
    input  logic            [         CFG.GF_PMAX-1:0] order,
    output logic                                       scan_done,
    input  logic                                       row_next,
    output logic                                       row_last,
    output logic            [         CFG.GF_PMAX-1:0] diag_inverse,
    output logic                                       ent_valid,
    input  logic                                       ent_take,
    output logic            [      nbl_pkg::COL_W-1:0] ent_column,
    output logic            [        nbl_pkg::Z_W-1:0] ent_shift,
    output logic            [         CFG.GF_PMAX-1:0] ent_exponent,
    output logic                                       ent_first,
    output logic                                       ent_last,
    output logic                                       ent_diag,
    output logic                                       ent_row_last,
    output logic            [        nbl_pkg::Z_W-1:0] ent_check_row,
    output logic                                       table_req_valid,
    output logic            [     nbl_pkg::SLOT_W-1:0] table_req_slot,
    output logic            [     nbl_pkg::CIRC_W-1:0] table_req_index,
    input  logic                                       table_rsp_valid,
    input  nbl_pkg::entry_t                            table_rsp_entry
);

  import nbl_pkg::CIRC_W;
  import nbl_pkg::COL_W;
  import nbl_pkg::COL_COUNT_W;
  import nbl_pkg::Z_W;
  import nbl_pkg::ROW_W;
  import nbl_pkg::ROW_COUNT_W;
  import nbl_pkg::ROWS_MAX;

  localparam int unsigned P = CFG.GF_PMAX;

  // Entries requested or buffered. Three cover the two cycles of the port and the cycle of the
  // buffer, and the fourth keeps the depth of nbl_fifo off 2^n - 1, where its range check is constant.
  localparam int unsigned CREDITS = 4;
  localparam int unsigned CREDIT_W = nbl_pkg::clog2(CREDITS + 1);

  // Entry as buffered for the multiply-accumulate
  typedef struct packed {
    logic [COL_W-1:0] column;
    logic [Z_W-1:0]   shift;
    logic [P-1:0]     exponent;
  } term_t;

  localparam int unsigned TERM_W = $bits(term_t);

  // Row table from the scan
  logic  [ROWS_MAX-1:0][CIRC_W-1:0] row_first;
  logic  [ROWS_MAX-1:0][     P-1:0] row_diag;

  // Scan of the table
  logic                             scan_active;
  logic  [  CIRC_W-1:0]             scan_index;
  logic                             scan_req;
  logic  [   ROW_W-1:0]             scan_row;
  logic                             scan_last;
  logic                             scan_end;

  // Fetch of the multiply-accumulate sequence
  logic                             fetch_active;
  logic  [   ROW_W-1:0]             fetch_row;
  logic  [  CIRC_W-1:0]             fetch_index;
  logic  [  CIRC_W-1:0]             fetch_start;
  logic  [  CIRC_W-1:0]             fetch_end;
  logic  [     Z_W-1:0]             fetch_check_row;
  logic                             fetch_req;
  logic                             fetch_row_end;
  logic  [  CIRC_W-1:0]             fetch_next_end;

  // Responses in flight, their kind and index
  logic                             d1_valid;
  logic                             d1_scan;
  logic                             d1_last;
  logic  [  CIRC_W-1:0]             d1_index;
  logic                             d2_valid;
  logic                             d2_scan;
  logic                             d2_last;
  logic  [  CIRC_W-1:0]             d2_index;

  // Buffer and the consumer's position
  logic  [CREDIT_W-1:0]             buffer_count;
  logic                             buffer_ready;
  logic                             buffer_valid;
  term_t                            buffer_out;
  logic  [CREDIT_W+1:0]             credits_used;
  logic                             front_active;
  logic  [   ROW_W-1:0]             row;
  logic  [  CIRC_W-1:0]             table_index;
  logic  [  CIRC_W-1:0]             row_start;
  logic  [  CIRC_W-1:0]             row_end;
  logic  [     Z_W-1:0]             check_row;
  logic  [  CIRC_W-1:0]             next_end;

  // End of a block row: the first entry of the next row, or the table end
  function automatic logic [CIRC_W-1:0] end_of(logic [ROW_W-1:0] r, logic [ROW_COUNT_W-1:0] rows,
                                               logic [CIRC_W-1:0] entries,
                                               logic [ROWS_MAX-1:0][CIRC_W-1:0] first);
    if (ROW_COUNT_W'(r) == rows - 1'b1) return entries;
    return first[r+1'b1];
  endfunction

  // Scan every entry once: where each row starts and its diagonal exponent
  assign scan_req  = scan_active;
  assign scan_last = (scan_index == job_entries - 1'b1);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scan_active <= 1'b0;
      scan_index <= '0;
      scan_done <= 1'b0;
      scan_row <= '0;
      scan_end <= 1'b0;
      row_first <= '0;
      row_diag <= '0;
    end else if (clear) begin
      scan_active <= 1'b0;
      scan_done <= 1'b0;
      scan_end <= 1'b0;
    end else begin
      if (scan_start) begin
        scan_active <= 1'b1;
        scan_index  <= '0;
      end else if (scan_req) begin
        scan_index <= scan_index + 1'b1;
        if (scan_last) scan_active <= 1'b0;
      end

      if (d2_valid && d2_scan) begin
        scan_row <= table_rsp_entry.row;
        if (d2_index == '0 || table_rsp_entry.row != scan_row)
          row_first[table_rsp_entry.row] <= d2_index;
        if (COL_COUNT_W'(table_rsp_entry.column) == info_cols + COL_COUNT_W'(table_rsp_entry.row))
          row_diag[table_rsp_entry.row] <= table_rsp_entry.exponent[P-1:0];
      end

      // Finish the scan a cycle after its last entry, once the row table is complete
      scan_end <= d2_valid && d2_scan && d2_last;
      if (scan_end) scan_done <= 1'b1;
    end
  end

  // Fetch every check row of every block row in table order, ahead of the consumer
  assign credits_used = (CREDIT_W + 2)'(d1_valid && !d1_scan) + (CREDIT_W + 2)'(d2_valid && !d2_scan)
      + (CREDIT_W + 2)'(buffer_count);
  assign fetch_req = fetch_active
      && (credits_used < (CREDIT_W + 2)'(CREDITS) + (CREDIT_W + 2)'(ent_valid && ent_take));
  assign fetch_row_end = (fetch_index == fetch_end - 1'b1);
  assign fetch_next_end = end_of(fetch_row + 1'b1, job_rows, job_entries, row_first);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fetch_active <= 1'b0;
      fetch_row <= '0;
      fetch_index <= '0;
      fetch_start <= '0;
      fetch_end <= '0;
      fetch_check_row <= '0;
    end else if (clear) begin
      fetch_active <= 1'b0;
    end else if (scan_end) begin
      fetch_active <= 1'b1;
      fetch_row <= '0;
      fetch_index <= '0;
      fetch_start <= '0;
      fetch_end <= end_of('0, job_rows, job_entries, row_first);
      fetch_check_row <= '0;
    end else if (fetch_req) begin
      if (!fetch_row_end) begin
        fetch_index <= fetch_index + 1'b1;
      end else if (fetch_check_row != job_z - 1'b1) begin
        fetch_index <= fetch_start;
        fetch_check_row <= fetch_check_row + 1'b1;
      end else begin
        fetch_index <= fetch_end;
        fetch_start <= fetch_end;
        fetch_end <= fetch_next_end;
        fetch_check_row <= '0;
        fetch_row <= fetch_row + 1'b1;
        if (ROW_COUNT_W'(fetch_row) == job_rows - 1'b1) fetch_active <= 1'b0;
      end
    end
  end

  // Read the slot through the encoder port
  assign table_req_valid = scan_req || fetch_req;
  assign table_req_slot  = job_slot;
  assign table_req_index = scan_req ? scan_index : fetch_index;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      d1_valid <= 1'b0;
      d2_valid <= 1'b0;
    end else if (clear) begin
      d1_valid <= 1'b0;
      d2_valid <= 1'b0;
    end else begin
      d1_valid <= table_req_valid;
      d2_valid <= d1_valid;
    end
  end

  always_ff @(posedge clk) begin
    d1_scan  <= scan_req;
    d1_last  <= scan_last;
    d1_index <= table_req_index;
    d2_scan  <= d1_scan;
    d2_last  <= d1_last;
    d2_index <= d1_index;
  end

  // Buffer the fetched entries
  nbl_fifo #(
      .DEPTH(CREDITS),
      .WIDTH(TERM_W)
  ) u_buffer (
      .clk(clk),
      .rst_n(rst_n),
      .flush(clear),
      .in_valid(d2_valid && !d2_scan),
      .in_ready(buffer_ready),
      .in_data(term_t'({
        table_rsp_entry.column, table_rsp_entry.shift, table_rsp_entry.exponent[P-1:0]
      })),
      .out_valid(buffer_valid),
      .out_ready(ent_valid && ent_take),
      .out_data(buffer_out),
      .count(buffer_count)
  );

  // Hand the entries of the current block row to the multiply-accumulate
  assign ent_valid = buffer_valid && front_active;
  assign ent_column = buffer_out.column;
  assign ent_shift = buffer_out.shift;
  assign ent_exponent = buffer_out.exponent;
  assign ent_first = (table_index == row_start);
  assign ent_last = (table_index == row_end - 1'b1);
  assign ent_row_last = ent_last && (check_row == job_z - 1'b1);
  assign ent_diag = (COL_COUNT_W'(buffer_out.column) == info_cols + COL_COUNT_W'(row));
  assign ent_check_row = check_row;
  assign row_last = (ROW_COUNT_W'(row) == job_rows - 1'b1);
  assign next_end = end_of(row + 1'b1, job_rows, job_entries, row_first);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      front_active <= 1'b0;
      row <= '0;
      table_index <= '0;
      row_start <= '0;
      row_end <= '0;
      check_row <= '0;
      diag_inverse <= '0;
    end else if (clear) begin
      front_active <= 1'b0;
    end else begin
      if (scan_end) begin
        front_active <= 1'b1;
        row <= '0;
        table_index <= '0;
        row_start <= '0;
        row_end <= end_of('0, job_rows, job_entries, row_first);
        check_row <= '0;
      end else if (row_next) begin
        front_active <= !row_last;
        row <= row + 1'b1;
        table_index <= row_end;
        row_start <= row_end;
        row_end <= next_end;
        check_row <= '0;
      end else if (ent_valid && ent_take) begin
        if (table_index == row_end - 1'b1) begin
          table_index <= row_start;
          check_row   <= check_row + 1'b1;
          if (ent_row_last) front_active <= 1'b0;
        end else begin
          table_index <= table_index + 1'b1;
        end
      end

      // Divide by the diagonal coefficient of the current row
      diag_inverse <= (row_diag[row] == '0) ? '0 : order - row_diag[row];
    end
  end

`ifndef SYNTHESIS
  logic [ROW_W-1:0] d1_row;
  logic [ROW_W-1:0] d2_row;

  always_ff @(posedge clk) begin
    d1_row <= fetch_row;
    d2_row <= d1_row;
  end

  // Read only inside the table, one request a cycle from one source
  assert property (@(posedge clk) disable iff (!rst_n) table_req_valid |-> table_req_index < job_entries)
  else $error("nbl_enc_walk: read of entry %0d past the table", table_req_index);
  assert property (@(posedge clk) disable iff (!rst_n) !(scan_req && fetch_active))
  else $error("nbl_enc_walk: scan and fetch at once");

  // Take every response, the scan's in the scan and the fetch's into the buffer
  assert property (@(posedge clk) disable iff (!rst_n) d2_valid |-> table_rsp_valid)
  else $error("nbl_enc_walk: response missing");
  assert property (@(posedge clk) disable iff (!rst_n) d2_valid && !d2_scan |-> buffer_ready)
  else $error("nbl_enc_walk: entry buffer overflow");
  assert property (@(posedge clk) disable iff (!rst_n) d2_valid && !d2_scan |-> table_rsp_entry.row == d2_row)
  else
    $error(
        "nbl_enc_walk: entry of row %0d given to a fetch of row %0d", table_rsp_entry.row, d2_row
    );
  assert property (@(posedge clk) disable iff (!rst_n) credits_used <= (CREDIT_W + 2)'(CREDITS))
  else $error("nbl_enc_walk: more entries in flight than credits");

  // Keep the scan in table order and every row non-empty
  assert property (@(posedge clk) disable iff (!rst_n)
      d2_valid && d2_scan && d2_index != '0 |-> table_rsp_entry.row >= scan_row)
  else $error("nbl_enc_walk: table not sorted by row");
  assert property (@(posedge clk) disable iff (!rst_n) front_active |-> row_start < row_end
      && table_index >= row_start && table_index < row_end && check_row < job_z)
  else $error("nbl_enc_walk: walk out of its block row");

  // Hand the consumer the entry that it expects
  assert property (@(posedge clk) disable iff (!rst_n) ent_valid && !ent_take && !clear |=> ent_valid
      && $stable(
      ent_column
  ) && $stable(
      ent_shift
  ))
  else $error("nbl_enc_walk: entry changed before it was taken");
`endif

endmodule

// One-port RAM wrapper on ASAP7 macros

module nbl_ram_1p #(
    parameter  int unsigned WORDS  = 256,
    parameter  int unsigned WIDTH  = 32,
    localparam int unsigned ADDR_W = (WORDS > 1) ? $clog2(WORDS) : 1
) (
    input  logic              clk,
    input  logic              en,
    input  logic              we,
    input  logic [ADDR_W-1:0] addr,
    input  logic [ WIDTH-1:0] wdata,
    output logic [ WIDTH-1:0] rdata
);

  // Pick the macro of least total area, the deeper one on a tie
  localparam int unsigned SMALL_AREA = 88;  // fakeram7_64x28, um2
  localparam int unsigned LARGE_AREA = 351;  // fakeram7_256x32, um2
  localparam int unsigned SMALL_COUNT = ((WORDS + 63) / 64) * ((WIDTH + 27) / 28);
  localparam int unsigned LARGE_COUNT = ((WORDS + 255) / 256) * ((WIDTH + 31) / 32);
  localparam bit LARGE = LARGE_COUNT * LARGE_AREA <= SMALL_COUNT * SMALL_AREA;

  localparam int unsigned MACRO_WORDS = LARGE ? 256 : 64;
  localparam int unsigned MACRO_WIDTH = LARGE ? 32 : 28;
  localparam int unsigned MACRO_ADDR_W = $clog2(MACRO_WORDS);
  localparam int unsigned ROWS = (WORDS + MACRO_WORDS - 1) / MACRO_WORDS;
  localparam int unsigned COLUMNS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
  localparam int unsigned ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;
  localparam int unsigned FULL_W = COLUMNS * MACRO_WIDTH;

  logic [MACRO_ADDR_W-1:0] macro_addr;
  logic [ROW_W-1:0] row;
  logic [ROW_W-1:0] read_row;
  logic [FULL_W-1:0] write_data;
  logic [FULL_W-1:0] read_data[ROWS];

  // Split the address into macro row and word
  assign macro_addr = MACRO_ADDR_W'(addr);
  if (ROWS > 1) begin : gen_row
    assign row = ROW_W'(addr >> MACRO_ADDR_W);
  end else begin : gen_one_row
    assign row = '0;
  end
  assign write_data = FULL_W'(wdata);

  // Tile the macros
  for (genvar r = 0; r < ROWS; r++) begin : gen_rows
    for (genvar c = 0; c < COLUMNS; c++) begin : gen_columns
      if (LARGE) begin : gen_large
        fakeram7_256x32 u_macro (
            .clk    (clk),
            .ce_in  (en && (row == ROW_W'(r))),
            .we_in  (we),
            .addr_in(macro_addr),
            .wd_in  (write_data[c*MACRO_WIDTH+:MACRO_WIDTH]),
            .rd_out (read_data[r][c*MACRO_WIDTH+:MACRO_WIDTH])
        );
      end else begin : gen_small
        fakeram7_64x28 u_macro (
            .clk    (clk),
            .ce_in  (en && (row == ROW_W'(r))),
            .we_in  (we),
            .addr_in(macro_addr),
            .wd_in  (write_data[c*MACRO_WIDTH+:MACRO_WIDTH]),
            .rd_out (read_data[r][c*MACRO_WIDTH+:MACRO_WIDTH])
        );
      end
    end
  end

  // Keep the row of the last read, as the macros hold their output between reads
  always_ff @(posedge clk) begin
    if (en && !we) read_row <= row;
  end

  assign rdata = WIDTH'(read_data[read_row]);

endmodule

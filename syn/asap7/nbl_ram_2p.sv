// Two-port RAM wrapper on ASAP7 register-file macros

module nbl_ram_2p #(
    parameter  int unsigned WORDS  = 256,
    parameter  int unsigned WIDTH  = 32,
    localparam int unsigned ADDR_W = (WORDS > 1) ? $clog2(WORDS) : 1
) (
    input  logic              clk,
    input  logic              rd_en,
    input  logic [ADDR_W-1:0] rd_addr,
    output logic [ WIDTH-1:0] rd_data,
    input  logic              wr_en,
    input  logic [ADDR_W-1:0] wr_addr,
    input  logic [ WIDTH-1:0] wr_data
);

  // Pick the macro of least total area, the deeper one on a tie
  localparam int unsigned SMALL_AREA = 234;  // fakeregfile_64x64, um2
  localparam int unsigned LARGE_AREA = 281;  // fakeregfile_128x64, um2
  localparam int unsigned SMALL_COUNT = ((WORDS + 63) / 64) * ((WIDTH + 63) / 64);
  localparam int unsigned LARGE_COUNT = ((WORDS + 127) / 128) * ((WIDTH + 63) / 64);
  localparam bit LARGE = LARGE_COUNT * LARGE_AREA <= SMALL_COUNT * SMALL_AREA;

  localparam int unsigned MACRO_WORDS = LARGE ? 128 : 64;
  localparam int unsigned MACRO_WIDTH = 64;
  localparam int unsigned MACRO_ADDR_W = $clog2(MACRO_WORDS);
  localparam int unsigned ROWS = (WORDS + MACRO_WORDS - 1) / MACRO_WORDS;
  localparam int unsigned COLUMNS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
  localparam int unsigned ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;
  localparam int unsigned FULL_W = COLUMNS * MACRO_WIDTH;

  logic [ ROW_W-1:0] rd_row;
  logic [ ROW_W-1:0] wr_row;
  logic [ ROW_W-1:0] read_row;
  logic [FULL_W-1:0] write_data;
  logic [FULL_W-1:0] read_data  [ROWS];

  // Split the addresses into macro row and word
  if (ROWS > 1) begin : gen_row
    assign rd_row = ROW_W'(rd_addr >> MACRO_ADDR_W);
    assign wr_row = ROW_W'(wr_addr >> MACRO_ADDR_W);
  end else begin : gen_one_row
    assign rd_row = '0;
    assign wr_row = '0;
  end
  assign write_data = FULL_W'(wr_data);

  // Tile the macros, every bit written
  for (genvar r = 0; r < ROWS; r++) begin : gen_rows
    for (genvar c = 0; c < COLUMNS; c++) begin : gen_columns
      if (LARGE) begin : gen_large
        fakeregfile_128x64 u_macro (
            .rclk     (clk),
            .ren_in   (rd_en && (rd_row == ROW_W'(r))),
            .raddr_in (MACRO_ADDR_W'(rd_addr)),
            .rdata_out(read_data[r][c*MACRO_WIDTH+:MACRO_WIDTH]),
            .wclk     (clk),
            .wen_in   (wr_en && (wr_row == ROW_W'(r))),
            .waddr_in (MACRO_ADDR_W'(wr_addr)),
            .wdata_in (write_data[c*MACRO_WIDTH+:MACRO_WIDTH]),
            .wmask_in ({MACRO_WIDTH{1'b1}})
        );
      end else begin : gen_small
        fakeregfile_64x64 u_macro (
            .rclk     (clk),
            .ren_in   (rd_en && (rd_row == ROW_W'(r))),
            .raddr_in (MACRO_ADDR_W'(rd_addr)),
            .rdata_out(read_data[r][c*MACRO_WIDTH+:MACRO_WIDTH]),
            .wclk     (clk),
            .wen_in   (wr_en && (wr_row == ROW_W'(r))),
            .waddr_in (MACRO_ADDR_W'(wr_addr)),
            .wdata_in (write_data[c*MACRO_WIDTH+:MACRO_WIDTH]),
            .wmask_in ({MACRO_WIDTH{1'b1}})
        );
      end
    end
  end

  // Keep the row of the last read, as the macros hold their output between reads
  always_ff @(posedge clk) begin
    if (rd_en) read_row <= rd_row;
  end

  assign rd_data = WIDTH'(read_data[read_row]);

endmodule

// Macro-mapped two-port RAM against a plain array

module tb_ram_2p_check #(
    parameter int unsigned WORDS  = 189,
    parameter int unsigned WIDTH  = 158,
    parameter int unsigned CYCLES = 4000
) (
    input  logic clk,
    output logic done,
    output int   errors
);

  localparam int unsigned ADDR_W = (WORDS > 1) ? $clog2(WORDS) : 1;

  logic rd_en = 1'b0;
  logic [ADDR_W-1:0] rd_addr = '0;
  logic [WIDTH-1:0] rd_data;
  logic wr_en = 1'b0;
  logic [ADDR_W-1:0] wr_addr = '0;
  logic [WIDTH-1:0] wr_data = '0;
  logic [WIDTH-1:0] reference[WORDS];
  logic [WIDTH-1:0] expected;
  bit checking = 1'b0;

  nbl_ram_2p #(
      .WORDS(WORDS),
      .WIDTH(WIDTH)
  ) u_ram (
      .clk    (clk),
      .rd_en  (rd_en),
      .rd_addr(rd_addr),
      .rd_data(rd_data),
      .wr_en  (wr_en),
      .wr_addr(wr_addr),
      .wr_data(wr_data)
  );

  function automatic logic [WIDTH-1:0] random_word();
    logic [WIDTH-1:0] word;
    for (int unsigned b = 0; b < WIDTH; b += 32) word = {word, $urandom()};
    return word;
  endfunction

  // Compare the output with the last word read, on every cycle
  always @(negedge clk) begin
    if (checking && rd_data !== expected) begin
      if (errors < 5)
        $display(
            "tb_ram_macros: FAIL 2p %0dx%0d reads %h, expected %h", WORDS, WIDTH, rd_data, expected
        );
      errors++;
    end
  end

  initial begin
    errors = 0;
    done   = 1'b0;

    // Fill every word
    for (int unsigned a = 0; a < WORDS; a++) begin
      @(negedge clk);
      wr_en = 1'b1;
      wr_addr = ADDR_W'(a);
      wr_data = random_word();
      reference[a] = wr_data;
    end

    // Random reads and writes, the same word at times, where the read returns the old word
    for (int unsigned c = 0; c < CYCLES; c++) begin
      @(negedge clk);
      rd_en   = ($urandom_range(3) != 0);
      wr_en   = $urandom_range(1);
      rd_addr = ADDR_W'($urandom_range(WORDS - 1));
      wr_addr = ($urandom_range(7) == 0) ? rd_addr : ADDR_W'($urandom_range(WORDS - 1));
      wr_data = random_word();
      @(posedge clk);
      if (rd_en) begin
        expected = reference[rd_addr];
        checking = 1'b1;
      end
      if (wr_en) reference[wr_addr] = wr_data;
    end
    @(negedge clk);
    rd_en = 1'b0;
    wr_en = 1'b0;
    done  = 1'b1;
  end

endmodule

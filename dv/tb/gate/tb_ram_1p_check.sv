// Macro-mapped one-port RAM against a plain array

module tb_ram_1p_check #(
    parameter int unsigned WORDS  = 64,
    parameter int unsigned WIDTH  = 28,
    parameter int unsigned CYCLES = 4000
) (
    input  logic clk,
    output logic done,
    output int   errors
);

  localparam int unsigned ADDR_W = (WORDS > 1) ? $clog2(WORDS) : 1;

  logic en = 1'b0;
  logic we = 1'b0;
  logic [ADDR_W-1:0] addr = '0;
  logic [WIDTH-1:0] wdata = '0;
  logic [WIDTH-1:0] rdata;
  logic [WIDTH-1:0] reference[WORDS];
  logic [WIDTH-1:0] expected;
  bit checking = 1'b0;

  nbl_ram_1p #(
      .WORDS(WORDS),
      .WIDTH(WIDTH)
  ) u_ram (
      .clk  (clk),
      .en   (en),
      .we   (we),
      .addr (addr),
      .wdata(wdata),
      .rdata(rdata)
  );

  function automatic logic [WIDTH-1:0] random_word();
    logic [WIDTH-1:0] word;
    for (int unsigned b = 0; b < WIDTH; b += 32) word = {word, $urandom()};
    return word;
  endfunction

  // Compare the output with the last word read, on every cycle
  always @(negedge clk) begin
    if (checking && rdata !== expected) begin
      if (errors < 5)
        $display(
            "tb_ram_macros: FAIL 1p %0dx%0d reads %h, expected %h", WORDS, WIDTH, rdata, expected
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
      en = 1'b1;
      we = 1'b1;
      addr = ADDR_W'(a);
      wdata = random_word();
      reference[a] = wdata;
    end

    // Random reads, writes and idle cycles
    for (int unsigned c = 0; c < CYCLES; c++) begin
      @(negedge clk);
      en = ($urandom_range(3) != 0);
      we = $urandom_range(1);
      addr = ADDR_W'($urandom_range(WORDS - 1));
      wdata = random_word();
      @(posedge clk);
      if (en && we) reference[addr] = wdata;
      else if (en) begin
        expected = reference[addr];
        checking = 1'b1;
      end
    end
    @(negedge clk);
    en   = 1'b0;
    done = 1'b1;
  end

endmodule

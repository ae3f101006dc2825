// Macro-mapped RAM wrappers at the sizes of the design

`timescale 1ns / 1ps

module tb_ram_macros;

  logic clk = 1'b0;
  logic [5:0] done;
  int errors[6];

  always #1.25 clk = !clk;

  // Check-state, edge, channel-decision and staging memories, then one APP bank
  tb_ram_1p_check #(
      .WORDS(32),
      .WIDTH(1176)
  ) u_state (
      .clk   (clk),
      .done  (done[0]),
      .errors(errors[0])
  );

  tb_ram_1p_check #(
      .WORDS(720),
      .WIDTH(48)
  ) u_edge (
      .clk   (clk),
      .done  (done[1]),
      .errors(errors[1])
  );

  tb_ram_1p_check #(
      .WORDS(189),
      .WIDTH(48)
  ) u_chdec (
      .clk   (clk),
      .done  (done[2]),
      .errors(errors[2])
  );

  tb_ram_1p_check #(
      .WORDS(756),
      .WIDTH(72)
  ) u_stage (
      .clk   (clk),
      .done  (done[3]),
      .errors(errors[3])
  );

  tb_ram_2p_check #(
      .WORDS(189),
      .WIDTH(158)
  ) u_app (
      .clk   (clk),
      .done  (done[4]),
      .errors(errors[4])
  );

  tb_ram_2p_check #(
      .WORDS(40),
      .WIDTH(70)
  ) u_small (
      .clk   (clk),
      .done  (done[5]),
      .errors(errors[5])
  );

  initial begin
    int total;
    $display("tb_ram_macros: six wrappers on their macro models, random traffic");
    wait (&done);
    total = 0;
    foreach (errors[i]) total += errors[i];
    $display("tb_ram_macros: %0d mismatches", total);
    $display("%0d passed, %0d failed", total == 0 ? 1 : 0, total == 0 ? 0 : 1);
    $finish;
  end

endmodule

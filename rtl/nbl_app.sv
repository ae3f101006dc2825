// APP memory

module nbl_app #(
    parameter nbl_pkg::cfg_t CFG = nbl_pkg::CFG_DEFAULT
) (
    clk,
    rst_n,
    rd_valid,
    rd_start,
    rd_count,
    rd_bank_valid,
    rd_bank_data,
    wr_valid,
    wr_start,
    wr_count,
    wr_bank_data
);

  localparam int unsigned P = CFG.GF_PMAX;
  localparam int unsigned Q = 1 << P;
  localparam int unsigned NM = CFG.NM;
  localparam int unsigned LANES = CFG.LANES;
  /* verilator lint_off UNUSEDPARAM */
  `include "nbl_types.svh"
  /* verilator lint_on UNUSEDPARAM */

  localparam int unsigned SYM_W = nbl_pkg::SYM_W;
  localparam int unsigned APP_WORDS = (nbl_pkg::N_MAX + LANES - 1) / LANES;
  localparam int unsigned ADDR_W = $clog2(APP_WORDS);
  localparam int unsigned VEC_W = $bits(vec_t);

  input logic clk;
  input logic rst_n;

  input logic rd_valid;
  input logic [SYM_W-1:0] rd_start;
  input logic [LANE_W:0] rd_count;
  output logic [LANES-1:0] rd_bank_valid;
  output vec_t [LANES-1:0] rd_bank_data;

  input logic wr_valid;
  input logic [SYM_W-1:0] wr_start;
  input logic [LANE_W:0] wr_count;
  input vec_t [LANES-1:0] wr_bank_data;

  logic [LANES-1:0] rd_enable;
  logic [LANES-1:0][ADDR_W-1:0] rd_address;
  logic [LANES-1:0] wr_enable;
  logic [LANES-1:0][ADDR_W-1:0] wr_address;

  // Decode the read run into bank enables and addresses
  always_comb begin
    for (int unsigned bank = 0; bank < LANES; bank++) begin
      rd_enable[bank] = rd_valid && ({1'b0, LANE_W'(bank) - rd_start[LANE_W-1:0]} < rd_count);
      rd_address[bank] = ADDR_W'(rd_start[SYM_W-1:LANE_W])
          + ADDR_W'(LANE_W'(bank) < rd_start[LANE_W-1:0]);
    end
  end

  // Decode the write run the same way
  always_comb begin
    for (int unsigned bank = 0; bank < LANES; bank++) begin
      wr_enable[bank] = wr_valid && ({1'b0, LANE_W'(bank) - wr_start[LANE_W-1:0]} < wr_count);
      wr_address[bank] = ADDR_W'(wr_start[SYM_W-1:LANE_W])
          + ADDR_W'(LANE_W'(bank) < wr_start[LANE_W-1:0]);
    end
  end

  // Banks
  for (genvar bank = 0; bank < LANES; bank++) begin : gen_bank
    nbl_ram_2p #(
        .WORDS(APP_WORDS),
        .WIDTH(VEC_W)
    ) u_ram (
        .clk    (clk),
        .rd_en  (rd_enable[bank]),
        .rd_addr(rd_address[bank]),
        .rd_data(rd_bank_data[bank]),
        .wr_en  (wr_enable[bank]),
        .wr_addr(wr_address[bank]),
        .wr_data(wr_bank_data[bank])
    );
  end

  // Flag the banks read one cycle ago
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) rd_bank_valid <= '0;
    else rd_bank_valid <= rd_enable;
  end

`ifndef SYNTHESIS
  localparam int unsigned SYMBOLS = APP_WORDS * LANES;

  // Check that a vector holds exactly NM symbols, or every symbol of a field below NM
  function automatic logic well_formed(logic [Q-1:0] mask, logic [DEC_W-1:0] dec);
    int unsigned count;
    logic whole;
    count = $countones(mask);
    whole = count >= (1 << nbl_pkg::P_GF16) && count < NM && (count & (count - 1)) == 0;
    return (count == NM || (whole && (mask >> count) == '0)) && 32'(dec) < count;
  endfunction

  logic [LANES-1:0] rd_formed;
  logic [LANES-1:0] wr_formed;

  always_comb begin
    for (int unsigned bank = 0; bank < LANES; bank++) begin
      rd_formed[bank] = well_formed(rd_bank_data[bank].mask, rd_bank_data[bank].dec);
      wr_formed[bank] = well_formed(wr_bank_data[bank].mask, wr_bank_data[bank].dec);
    end
  end

  // Keep runs inside the memory, one access per bank
  assert property (@(posedge clk) disable iff (!rst_n)
      rd_valid |-> rd_count != '0 && 32'(rd_count) <= LANES
      && 32'(rd_start) + 32'(rd_count) <= SYMBOLS)
  else $error("nbl_app: read run %0d+%0d out of range", rd_start, rd_count);
  assert property (@(posedge clk) disable iff (!rst_n)
      wr_valid |-> wr_count != '0 && 32'(wr_count) <= LANES
      && 32'(wr_start) + 32'(wr_count) <= SYMBOLS)
  else $error("nbl_app: write run %0d+%0d out of range", wr_start, wr_count);
  assert property (@(posedge clk) disable iff (!rst_n) rd_valid |-> $countones(
      rd_enable
  ) == 32'(rd_count))
  else $error("nbl_app: read run touches %0d banks", $countones(rd_enable));
  assert property (@(posedge clk) disable iff (!rst_n) wr_valid |-> $countones(
      wr_enable
  ) == 32'(wr_count))
  else $error("nbl_app: write run touches %0d banks", $countones(wr_enable));
  assert property (@(posedge clk) disable iff (!rst_n) !rd_valid |-> rd_enable == '0);
  assert property (@(posedge clk) disable iff (!rst_n) !wr_valid |-> wr_enable == '0);

  // Store and return only well-formed vectors
  assert property (@(posedge clk) disable iff (!rst_n) (wr_enable & ~wr_formed) == '0)
  else $error("nbl_app: write of a malformed vector to banks %b", wr_enable & ~wr_formed);
  assert property (@(posedge clk) disable iff (!rst_n) (rd_bank_valid & ~rd_formed) == '0)
  else $error("nbl_app: read of a malformed vector from banks %b", rd_bank_valid & ~rd_formed);
`endif

endmodule

// Truncated vector to full values

module nbl_vec_unpack #(
    parameter nbl_pkg::cfg_t CFG   = nbl_pkg::CFG_DEFAULT,
    parameter int unsigned   WIDTH = 1 << CFG.GF_PMAX
) (
    in_vec,
    sym_base,
    in_base,
    out_value,
    out_unstored,
    out_decision,
    out_next_base
);

  localparam int unsigned P = CFG.GF_PMAX;
  localparam int unsigned Q = 1 << P;
  localparam int unsigned NM = CFG.NM;
  localparam int unsigned LANES = CFG.LANES;
  /* verilator lint_off UNUSEDPARAM */
  `include "nbl_types.svh"
  /* verilator lint_on UNUSEDPARAM */

  localparam int unsigned LLR_W = nbl_pkg::LLR_W;
  localparam int unsigned BLOCKS = Q / WIDTH;
  localparam int unsigned BLOCK_W = (BLOCKS > 1) ? $clog2(BLOCKS) : 1;
  localparam int unsigned WIDTH_W = $clog2(WIDTH);
  localparam int unsigned RANK_BITS = $clog2(NM + 1);

  input vec_t in_vec;
  input logic [5:0] sym_base;
  input logic [RANK_BITS-1:0] in_base;
  output logic [WIDTH-1:0][LLR_W-1:0] out_value;
  output logic [WIDTH-1:0] out_unstored;
  output logic [WIDTH-1:0] out_decision;
  output logic [RANK_BITS-1:0] out_next_base;

  logic [NM-2:0][LLR_W-1:0] inverted;
  logic [LLR_W-1:0] fill_inverted;
  logic [LLR_W-1:0] fill;
  logic [NM-1:0][LLR_W-1:0] expanded;
  logic [NM-1:0][LLR_W-1:0] shifted;
  logic [RANK_BITS-1:0] local_dec;
  logic [BLOCK_W-1:0] block;
  logic [WIDTH-1:0] local_mask;
  logic [RANK_BITS-1:0] local_count;
  logic [WIDTH-1:0][RANK_BITS-1:0] preceding;

  // Take the largest listed value as the fill
  always_comb begin
    for (int unsigned i = 0; i < NM - 1; i++) inverted[i] = ~in_vec.llr[i];
  end

  nbl_vnu_min #(
      .COUNT(NM - 1),
      .WIDTH(LLR_W),
      .GROUP(4)
  ) u_fill (
      .values (inverted),
      .enable ('1),
      .minimum(fill_inverted)
  );

  assign fill = ~fill_inverted;

  // Insert the decision into the list
  always_comb begin
    for (int unsigned i = 0; i < NM; i++) begin
      if (DEC_W'(i) == in_vec.dec) expanded[i] = '0;
      else if (DEC_W'(i) > in_vec.dec) expanded[i] = in_vec.llr[(i>0)?i-1 : 0];
      else expanded[i] = in_vec.llr[(i<NM-1)?i : NM-2];
    end
  end

  // Drop the entries that belong to earlier blocks
  always_comb begin
    for (int unsigned k = 0; k < NM; k++) begin
      shifted[k] = '0;
      for (int unsigned r = k; r < NM; r++) begin
        if (in_base == RANK_BITS'(r - k)) shifted[k] = expanded[r];
      end
    end
    local_dec = RANK_BITS'(in_vec.dec) - in_base;
  end

  // Select the block
  always_comb begin
    block = BLOCK_W'(sym_base >> WIDTH_W);
    local_mask = '0;
    for (int unsigned b = 0; b < BLOCKS; b++) begin
      if (block == BLOCK_W'(b)) local_mask = in_vec.mask[b*WIDTH+:WIDTH];
    end
  end

  // Count the stored symbols before each symbol of the block
  nbl_vnu_prefix #(
      .COUNT  (WIDTH),
      .VALUE_W(1),
      .SUM_W  (RANK_BITS)
  ) u_prefix (
      .values(local_mask),
      .below (preceding),
      .total (local_count)
  );

  assign out_next_base = in_base + local_count;

  // Read every symbol of the block
  for (genvar i = 0; i < WIDTH; i++) begin : gen_symbol
    logic [LLR_W-1:0] listed;

    always_comb begin
      listed = '0;
      for (int unsigned r = 0; r < NM; r++) begin
        if (preceding[i] == RANK_BITS'(r)) listed = shifted[r];
      end
    end

    assign out_value[i] = local_mask[i] ? listed : fill;
    assign out_unstored[i] = !local_mask[i];
    assign out_decision[i] = local_mask[i] && (preceding[i] == local_dec);
  end

`ifndef SYNTHESIS
  // Aligned block
  always_comb begin
    assert ((sym_base & 6'(WIDTH - 1)) == 6'd0)
    else $error("nbl_vec_unpack: sym_base not aligned to WIDTH");
  end
`endif

endmodule

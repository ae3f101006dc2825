// Encoder multiply-accumulate

module nbl_enc_mac #(
    parameter nbl_pkg::cfg_t CFG = nbl_pkg::CFG_DEFAULT,
    localparam int unsigned STAGE_WORDS = nbl_pkg::N_MAX / 2,
    localparam int unsigned STAGE_W = 2 * CFG.GF_PMAX * nbl_pkg::CH_LLR_W,
    localparam int unsigned STAGE_ADDR_W = $clog2(STAGE_WORDS)
) (
    input  logic                        clk,
    input  logic                        rst_n,
    input  logic [nbl_pkg::FIELD_W-1:0] field_p,
    input  logic [    nbl_pkg::Z_W-1:0] job_z,
    input  logic                        hold,
    input  logic                        take,
    input  logic [  nbl_pkg::COL_W-1:0] column,
    input  logic [    nbl_pkg::Z_W-1:0] shift,
    input  logic [     CFG.GF_PMAX-1:0] exponent,
    input  logic                        first,
    input  logic                        last,
    input  logic                        diag,
    input  logic [    nbl_pkg::Z_W-1:0] check_row,
    input  logic [         STAGE_W-1:0] stage_rdata,
    output logic                        read_valid,
    output logic [    STAGE_ADDR_W-1:0] read_addr,
    output logic                        parity_valid,
    output logic [     CFG.GF_PMAX-1:0] parity_index,
    output logic                        busy
);

  localparam int unsigned P = CFG.GF_PMAX;
  localparam int unsigned SYM_W = nbl_pkg::SYM_W;
  localparam int unsigned Z_W = nbl_pkg::Z_W;
  localparam int unsigned COL_W = nbl_pkg::COL_W;
  localparam int unsigned EXP_W = nbl_pkg::EXP_W;
  localparam int unsigned HALVES = 2;
  localparam int unsigned HALF_W = STAGE_W / HALVES;

  // Entry stage
  logic ent_valid;
  logic [COL_W-1:0] ent_col;
  logic [Z_W-1:0] ent_shift;
  logic [P-1:0] ent_exp;
  logic ent_diag;
  logic ent_first;
  logic ent_last;
  logic [Z_W-1:0] ent_k;
  logic [Z_W:0] wrapped_sum;
  logic [Z_W:0] wrapped;
  logic [SYM_W-1:0] source_sym;

  // Address stage
  logic adr_valid;
  logic [STAGE_ADDR_W-1:0] adr_addr;
  logic adr_half;
  logic [P-1:0] adr_exp;
  logic adr_diag;
  logic adr_first;
  logic adr_last;

  // Read stage
  logic rdv_valid;
  logic rdv_half;
  logic [P-1:0] rdv_exp;
  logic rdv_diag;
  logic rdv_first;
  logic rdv_last;
  logic [P-1:0] rdv_symbol;

  // Term and sum stages
  logic term_valid;
  logic [P-1:0] term_index;
  logic term_first;
  logic term_last;
  logic [P-1:0] term_poly;
  logic [P-1:0] accumulator;
  logic [P-1:0] accumulator_next;
  logic sum_valid;
  logic [P-1:0] sum_poly;
  logic par_valid;
  logic [P-1:0] par_index;

  // Register the entry
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ent_valid <= 1'b0;
    end else if (!hold) begin
      ent_valid <= take;
    end
  end

  always_ff @(posedge clk) begin
    if (take) begin
      ent_col <= column;
      ent_shift <= shift;
      ent_exp <= exponent;
      ent_diag <= diag;
      ent_first <= first;
      ent_last <= last;
      ent_k <= check_row;
    end
  end

  // Find the symbol that the entry connects to the check row
  assign wrapped_sum = (Z_W + 1)'(ent_k) + (Z_W + 1)'(ent_shift);
  assign wrapped = (wrapped_sum >= (Z_W + 1)'(job_z)) ? wrapped_sum - (Z_W + 1)'(job_z)
      : wrapped_sum;
  assign source_sym = SYM_W'(ent_col) * SYM_W'(job_z) + SYM_W'(wrapped);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      adr_valid <= 1'b0;
    end else if (!hold) begin
      adr_valid <= ent_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (!hold) begin
      adr_addr  <= STAGE_ADDR_W'(source_sym >> 1);
      adr_half  <= source_sym[0];
      adr_exp   <= ent_exp;
      adr_diag  <= ent_diag;
      adr_first <= ent_first;
      adr_last  <= ent_last;
    end
  end

  // Read the symbol, skipping the diagonal. A parity write takes the port first, and the
  // entry and address stages hold for that cycle.
  assign read_valid = adr_valid && !adr_diag;
  assign read_addr  = adr_addr;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rdv_valid <= 1'b0;
    end else begin
      rdv_valid <= adr_valid && !hold;
    end
  end

  always_ff @(posedge clk) begin
    rdv_half  <= adr_half;
    rdv_exp   <= adr_exp;
    rdv_diag  <= adr_diag;
    rdv_first <= adr_first;
    rdv_last  <= adr_last;
  end

  // Multiply by the coefficient in power form
  assign rdv_symbol = stage_rdata[rdv_half*HALF_W+:P];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      term_valid <= 1'b0;
    end else begin
      term_valid <= rdv_valid;
    end
  end

  always_ff @(posedge clk) begin
    term_index <= rdv_diag ? '0 : P'(nbl_pkg::gf_scale(
        field_p, EXP_W'(rdv_symbol), EXP_W'(rdv_exp)
    ));
    term_first <= rdv_first;
    term_last <= rdv_last;
  end

  // Accumulate the row sum in polynomial form
  assign term_poly = P'(nbl_pkg::to_poly(field_p, EXP_W'(term_index)));
  assign accumulator_next = (term_first ? '0 : accumulator) ^ term_poly;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      accumulator <= '0;
      sum_valid   <= 1'b0;
    end else begin
      if (term_valid) accumulator <= accumulator_next;
      sum_valid <= term_valid && term_last;
    end
  end

  always_ff @(posedge clk) begin
    if (term_valid && term_last) sum_poly <= accumulator_next;
  end

  // Take the logarithm of the row sum
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      par_valid <= 1'b0;
    end else begin
      par_valid <= sum_valid;
    end
  end

  always_ff @(posedge clk) begin
    par_index <= P'(nbl_pkg::to_index(field_p, EXP_W'(sum_poly)));
  end

  assign parity_valid = par_valid;
  assign parity_index = par_index;
  assign busy = ent_valid || adr_valid || rdv_valid || term_valid || sum_valid || par_valid;

`ifndef SYNTHESIS
  // Read only inside the staging RAM
  assert property (@(posedge clk) disable iff (!rst_n) adr_valid |-> 32'(adr_addr) < STAGE_WORDS)
  else $error("nbl_enc_mac: source address out of range");

  // Take no entry while a parity write holds the pipeline
  assert property (@(posedge clk) disable iff (!rst_n) take |-> !hold)
  else $error("nbl_enc_mac: entry taken during a parity write");
`endif

endmodule

// Half of a truncated vector to full values

module nbl_vec_unpack #(
    parameter nbl_pkg::cfg_t CFG   = nbl_pkg::CFG_DEFAULT,
    parameter int unsigned   WIDTH = (1 << CFG.GF_PMAX) / 2
) (
    in_mask,
    in_base,
    in_list,
    in_fill,
    in_dec,
    out_value,
    out_unstored,
    out_decision
);

  localparam int unsigned P = CFG.GF_PMAX;
  localparam int unsigned Q = 1 << P;
  localparam int unsigned NM = CFG.NM;
  localparam int unsigned LANES = CFG.LANES;
  /* verilator lint_off UNUSEDPARAM */
  `include "nbl_types.svh"
  /* verilator lint_on UNUSEDPARAM */

  localparam int unsigned LLR_W = nbl_pkg::LLR_W;
  localparam int unsigned GROUP = 8;
  localparam int unsigned GROUPS = WIDTH / GROUP;
  localparam int unsigned LOCAL_W = $clog2(GROUP);
  localparam int unsigned RANK_BITS = $clog2(NM + 1);

  input logic [WIDTH-1:0] in_mask;
  input logic [GROUPS-1:0][RANK_BITS-1:0] in_base;
  input logic [NM-1:0][LLR_W-1:0] in_list;
  input logic [LLR_W-1:0] in_fill;
  input logic [DEC_W-1:0] in_dec;
  output logic [WIDTH-1:0][LLR_W-1:0] out_value;
  output logic [WIDTH-1:0] out_unstored;
  output logic [WIDTH-1:0] out_decision;

  // The stored symbols of a group of eight take consecutive list entries from the group's base, so
  // each group shifts the list down by its base once and its symbols pick by their count within the
  // group
  for (genvar g = 0; g < GROUPS; g++) begin : gen_group
    logic [GROUP-1:0][LOCAL_W-1:0] preceding;
    /* verilator lint_off UNUSEDSIGNAL */
    logic [LOCAL_W-1:0] count;
    logic [RANK_BITS-1:0] local_dec;
    /* verilator lint_on UNUSEDSIGNAL */

    nbl_vnu_prefix #(
        .COUNT  (GROUP),
        .VALUE_W(1),
        .SUM_W  (LOCAL_W)
    ) u_preceding (
        .values(in_mask[g*GROUP+:GROUP]),
        .below (preceding),
        .total (count)
    );

    // Shift the list down by the base, one bit of the base per step
    for (genvar b = 0; b <= RANK_BITS; b++) begin : gen_step
      logic [NM-1:0][LLR_W-1:0] window;
      if (b == 0) begin : gen_from_list
        assign window = in_list;
      end else begin : gen_shift
        for (genvar k = 0; k < NM; k++) begin : gen_entry
          if (k + (1 << (b - 1)) < NM) begin : gen_move
            assign window[k] = in_base[g][b-1] ? gen_step[b-1].window[k+(1<<(b-1))] :
                gen_step[b-1].window[k];
          end else begin : gen_clear
            assign window[k] = in_base[g][b-1] ? '0 : gen_step[b-1].window[k];
          end
        end
      end
    end

    assign local_dec = RANK_BITS'(in_dec) - in_base[g];

    // Read every symbol of the group
    for (genvar i = 0; i < GROUP; i++) begin : gen_symbol
      logic [LLR_W-1:0] listed;
      assign listed = gen_step[RANK_BITS].window[preceding[i]];
      assign out_value[g*GROUP+i] = in_mask[g*GROUP+i] ? listed : in_fill;
      assign out_unstored[g*GROUP+i] = !in_mask[g*GROUP+i];
      assign out_decision[g*GROUP+i] = in_mask[g*GROUP+i] &&
          (local_dec == RANK_BITS'(preceding[i]));
    end
  end

`ifndef SYNTHESIS
  // Whole groups of eight
  initial begin
    assert (WIDTH % GROUP == 0)
    else $error("nbl_vec_unpack: WIDTH %0d is not a multiple of %0d", WIDTH, GROUP);
  end
`endif

endmodule

// Basis recovery

module nbl_recover #(
    parameter nbl_pkg::cfg_t CFG   = nbl_pkg::CFG_DEFAULT,
    parameter int unsigned   WIDTH = 1 << CFG.GF_PMAX
) (
    field_p,
    state,
    y_index,
    edge_pos,
    sym_base,
    c2v
);

  localparam int unsigned P = CFG.GF_PMAX;
  localparam int unsigned Q = 1 << P;
  localparam int unsigned NM = CFG.NM;
  localparam int unsigned LANES = CFG.LANES;
  /* verilator lint_off UNUSEDPARAM */
  `include "nbl_types.svh"
  /* verilator lint_on UNUSEDPARAM */

  localparam int unsigned LLR_W = nbl_pkg::LLR_W;
  localparam int unsigned EDGE_W = nbl_pkg::EDGE_W;
  localparam logic [LLR_W-1:0] SAT = LLR_W'(nbl_pkg::SAT);
  localparam int unsigned BLOCKS = Q / WIDTH;
  localparam int unsigned FIRST_FIELD = (P < nbl_pkg::P_GF16) ? P : nbl_pkg::P_GF16;

  input logic [nbl_pkg::FIELD_W-1:0] field_p;
  input state_t state;
  input logic [P-1:0] y_index;
  input logic [EDGE_W-1:0] edge_pos;
  input logic [P-1:0] sym_base;
  output logic [WIDTH-1:0][LLR_W-1:0] c2v;

  logic [P-1:0] offset;
  logic [P-1:0] offset_coord;
  logic [(1<<P)-1:0][P-1:0] coord_table;
  logic [P-1:0][LLR_W-1:0] value;
  logic [P-1:0][P-1:0] beaten_by;

  // Offset S + y and its coordinates
  always_comb begin
    offset = state.syndrome ^ P'(nbl_pkg::to_poly(field_p, nbl_pkg::P_MAX'(y_index)));
    offset_coord = '0;
    for (int unsigned i = 0; i < P; i++) begin
      if (offset[i]) offset_coord = offset_coord ^ state.coord[i];
    end
  end

  // Tabulate coordinates of every delta
  for (genvar b = 0; b < P; b++) begin : gen_level
    logic [(2<<b)-1:0][P-1:0] partial;
    if (b == 0) begin : gen_first
      assign partial = {state.coord[0], P'(0)};
    end else begin : gen_next
      assign partial = {
        gen_level[b-1].partial ^ {(1 << b) {state.coord[b]}}, gen_level[b-1].partial
      };
    end
  end
  assign coord_table = gen_level[P-1].partial;

  // Pick each element value, saturated outside the span
  always_comb begin
    for (int unsigned k = 0; k < P; k++) begin
      if (RANK_W'(k) >= state.rank) value[k] = SAT;
      else if (state.edge_pos[k] == edge_pos) value[k] = state.min2[k];
      else value[k] = state.min1[k];
    end
  end

  // Order the element values once for all symbols
  always_comb begin
    beaten_by = '0;
    for (int unsigned k = 0; k < P; k++) begin
      for (int unsigned j = 0; j < P; j++) begin
        if (j < k) beaten_by[k][j] = (value[j] > value[k]);
        else if (j > k) beaten_by[k][j] = (value[j] >= value[k]);
      end
    end
  end

  // Recover each symbol
  for (genvar i = 0; i < WIDTH; i++) begin : gen_symbol
    logic [P-1:0] symbol_coord;
    logic in_field;
    logic [P-1:0] delta_coord;
    logic [P-1:0] select;
    logic [LLR_W-1:0] largest;

    // Look up the coordinates of the symbol for the run-time field. The slice base comes from
    // the high bits of sym_base only, so a caller steps it by WIDTH.
    always_comb begin
      symbol_coord = '0;
      in_field = 1'b0;
      for (int unsigned field = FIRST_FIELD; field <= P; field++) begin
        for (int unsigned block = 0; block < BLOCKS; block++) begin
          if (field_p == nbl_pkg::FIELD_W'(field) && (sym_base & ~P'(WIDTH - 1)) == P'(block * WIDTH)
              && block * WIDTH + i < (1 << field)) begin
            symbol_coord = coord_table[
                nbl_pkg::to_poly(nbl_pkg::FIELD_W'(field), nbl_pkg::P_MAX'(block*WIDTH+i))];
            in_field = 1'b1;
          end
        end
      end
      delta_coord = symbol_coord ^ offset_coord;
    end

    // Take the largest selected value
    always_comb begin
      largest = '0;
      for (int unsigned k = 0; k < P; k++) begin
        select[k] = delta_coord[k] && ((delta_coord & beaten_by[k]) == '0);
        if (select[k]) largest = largest | value[k];
      end
    end

    // Clear symbols outside the field
    assign c2v[i] = in_field ? largest : '0;
  end

`ifndef SYNTHESIS
  // At most one element wins each symbol, for any input
  for (genvar i = 0; i < WIDTH; i++) begin : gen_check
    always_comb begin
      assert ($onehot0(gen_symbol[i].select))
      else $error("nbl_recover: symbol %0d selects several elements", i);
    end
  end
`endif

endmodule

// Build-dependent types
//
// Include inside a module after the localparams P (GF_PMAX), Q (1 << P), NM
// and LANES are declared.

localparam int unsigned DEC_W = nbl_pkg::clog2(NM);
localparam int unsigned RANK_W = nbl_pkg::clog2(P + 1);
localparam int unsigned LANE_W = (LANES > 1) ? nbl_pkg::clog2(LANES) : 1;

// Truncated reliability vector
typedef struct packed {
  logic [Q-1:0] mask;
  logic [DEC_W-1:0] dec;
  logic [NM-2:0][nbl_pkg::LLR_W-1:0] llr;
} vec_t;

// Compressed check state of one row
typedef struct packed {
  logic [P-1:0] syndrome;
  logic [RANK_W-1:0] rank;
  logic [P-1:0][P-1:0] coord;
  logic [P-1:0][nbl_pkg::LLR_W-1:0] min1;
  logic [P-1:0][nbl_pkg::LLR_W-1:0] min2;
  logic [P-1:0][nbl_pkg::EDGE_W-1:0] edge_pos;
} state_t;

// Full vector of q values
typedef logic [Q-1:0][nbl_pkg::LLR_W-1:0] full_t;

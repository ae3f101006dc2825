// Kamsack-LDPC shared definitions

package nbl_pkg;

  // Constants here serve every unit, so any one build leaves some unused
  /* verilator lint_off UNUSEDPARAM */

  // Build configuration
  typedef struct packed {
    int unsigned LANES;
    int unsigned NM;
    int unsigned GF_PMAX;
    int unsigned AXI_ADDR_W;
    int unsigned AXI_DATA_W;
    int unsigned AXI_ID_W;
    int unsigned LITE_ADDR_W;
    int unsigned LITE_DATA_W;
    int unsigned SLOTS;
    int unsigned SLOT_ENTRIES;
  } cfg_t;

  localparam cfg_t CFG_DEFAULT = '{
      LANES: 8,
      NM: 16,
      GF_PMAX: 6,
      AXI_ADDR_W: 32,
      AXI_DATA_W: 128,
      AXI_ID_W: 4,
      LITE_ADDR_W: 12,
      LITE_DATA_W: 32,
      SLOTS: 4,
      SLOT_ENTRIES: 96
  };

  // Fixed-point constants
  localparam int unsigned LLR_W = 6;
  localparam int unsigned SAT = 63;
  localparam int unsigned CH_LLR_W = 6;

  // Code envelope
  localparam int unsigned SLOTS = 4;
  localparam int unsigned SLOT_W = 2;
  localparam int unsigned Z_MAX = 63;
  localparam int unsigned Z_W = 6;
  localparam int unsigned ROWS_MAX = 8;
  localparam int unsigned ROW_W = 3;
  localparam int unsigned COLS_MAX = 32;
  localparam int unsigned COL_W = 5;
  localparam int unsigned DC_MAX = 32;
  localparam int unsigned EDGE_W = 5;
  localparam int unsigned CIRC_MAX = 96;
  localparam int unsigned CIRC_W = 7;
  localparam int unsigned EXP_W = 6;
  localparam int unsigned FIELD_W = 3;
  localparam int unsigned GF_PMIN = 4;
  localparam int unsigned ROWS_W = 4;
  localparam int unsigned COLS_W = 6;
  localparam int unsigned REG_W = 32;
  localparam int unsigned RING_W = 16;
  localparam int unsigned BYTES_W = 16;
  localparam int unsigned ADDR_W = 32;
  localparam int unsigned BEAT_W = 128;
  localparam int unsigned N_MAX = 1512;
  localparam int unsigned SYM_W = 11;
  localparam int unsigned CHECK_ROWS_MAX = 256;
  localparam int unsigned EDGES_MAX = 5760;
  localparam int unsigned ITER_W = 8;
  localparam int unsigned TAG_W = 16;
  localparam int unsigned COUNT_W = 11;

  // Field helpers
  function automatic int unsigned q_of(int unsigned p);
    return 1 << p;
  endfunction

  function automatic int unsigned clog2(int unsigned value);
    int unsigned result = 0;
    while ((1 << result) < value) result++;
    return result;
  endfunction

  // Primitive polynomial of GF(2^p) without its x^p term
  function automatic logic [5:0] prim_poly(int unsigned p);
    case (p)
      3: return 6'b000011;
      4: return 6'b000011;
      5: return 6'b000101;
      default: return 6'b000011;
    endcase
  endfunction

  // Antilog table: power index to polynomial form, index 0 is the zero element
  function automatic logic [63:0][5:0] make_alog(int unsigned p);
    logic [63:0][5:0] table_out;
    logic [5:0] element;
    int unsigned q;
    q = 1 << p;
    table_out = '0;
    element = 6'd1;
    for (int unsigned i = 1; i < q; i++) begin
      table_out[i] = element;
      if (element[p-1]) element = ((element << 1) & 6'((q - 1))) ^ prim_poly(p);
      else element = (element << 1) & 6'((q - 1));
    end
    return table_out;
  endfunction

  // Log table: polynomial form to power index, zero maps to index 0
  function automatic logic [63:0][5:0] make_log(int unsigned p);
    logic [63:0][5:0] alog;
    logic [63:0][5:0] table_out;
    int unsigned q;
    q = 1 << p;
    alog = make_alog(p);
    table_out = '0;
    for (int unsigned i = 1; i < q; i++) table_out[alog[i]] = 6'(i);
    return table_out;
  endfunction

  localparam logic [63:0][5:0] ALOG_GF8 = make_alog(3);
  localparam logic [63:0][5:0] ALOG_GF16 = make_alog(4);
  localparam logic [63:0][5:0] ALOG_GF32 = make_alog(5);
  localparam logic [63:0][5:0] ALOG_GF64 = make_alog(6);
  localparam logic [63:0][5:0] LOG_GF8 = make_log(3);
  localparam logic [63:0][5:0] LOG_GF16 = make_log(4);
  localparam logic [63:0][5:0] LOG_GF32 = make_log(5);
  localparam logic [63:0][5:0] LOG_GF64 = make_log(6);

  // Power index to polynomial form for a run-time field
  function automatic logic [5:0] to_poly(logic [2:0] p, logic [5:0] index);
    case (p)
      3'd4: return ALOG_GF16[index[3:0]];
      3'd5: return ALOG_GF32[index[4:0]];
      3'd6: return ALOG_GF64[index];
      default: return ALOG_GF8[index[2:0]];
    endcase
  endfunction

  // Polynomial form to power index for a run-time field
  function automatic logic [5:0] to_index(logic [2:0] p, logic [5:0] poly);
    case (p)
      3'd4: return LOG_GF16[poly[3:0]];
      3'd5: return LOG_GF32[poly[4:0]];
      3'd6: return LOG_GF64[poly];
      default: return LOG_GF8[poly[2:0]];
    endcase
  endfunction

  // Multiply a power index by alpha^exponent
  function automatic logic [5:0] gf_scale(logic [2:0] p, logic [5:0] index, logic [5:0] exponent);
    logic [6:0] sum;
    logic [6:0] order;
    if (index == '0) return '0;
    order = 7'((1 << p) - 1);
    sum = 7'(index) - 7'd1 + 7'(exponent);
    if (sum >= order) sum = sum - order;
    return 6'(sum + 7'd1);
  endfunction

  // Operations and statuses
  typedef enum logic [1:0] {
    OP_DECODE = 2'd0,
    OP_ENCODE = 2'd1
  } op_e;

  typedef enum logic [1:0] {
    STATUS_OK = 2'd0,
    STATUS_MAX_ITER = 2'd1,
    STATUS_AXI_ERR = 2'd2,
    STATUS_BAD_CODE = 2'd3
  } status_e;

  // Base-matrix entry as loaded and stored in a code slot
  typedef struct packed {
    logic [ROW_W-1:0] row;
    logic [COL_W-1:0] column;
    logic [EXP_W-1:0] exponent;
    logic [Z_W-1:0] shift;
  } entry_t;

  // Geometry of a code slot
  typedef struct packed {
    logic valid;
    logic [FIELD_W-1:0] p;
    logic [Z_W-1:0] z;
    logic [ROWS_W-1:0] rows;
    logic [COLS_W-1:0] cols;
    logic [CIRC_W-1:0] entries;
  } geom_t;

  typedef entry_t [CIRC_MAX-1:0] table_t;

  // Descriptor as it sits in the submission ring (32 bytes)
  typedef struct packed {
    logic [95:0] reserved;
    logic [31:0] out_addr;
    logic [31:0] harq_addr;
    logic [31:0] in_addr;
    logic [15:0] short_syms;
    logic [TAG_W-1:0] tag;
    logic [7:0] punct_cols;
    logic [7:0] max_iter;
    logic [3:0] flags_reserved;
    logic et;
    logic combine;
    logic [1:0] slot;
    logic [7:0] op;
  } desc_t;

  // Completion record as written to the completion ring (16 bytes)
  typedef struct packed {
    logic [31:0] reserved_hi;
    logic [30:0] reserved_phase;
    logic phase;
    logic [15:0] reserved_count;
    logic [15:0] changed;
    logic [7:0] iterations;
    logic [5:0] reserved_status;
    logic [1:0] status;
    logic [TAG_W-1:0] tag;
  } cpl_t;

  // Validated job as held in the job table
  typedef struct packed {
    logic [TAG_W-1:0] tag;
    op_e op;
    logic [SLOT_W-1:0] slot;
    logic bad;
    logic combine;
    logic et;
    logic [ITER_W-1:0] max_iter;
    logic [5:0] punct_cols;
    logic [SYM_W-1:0] short_syms;
    logic [31:0] in_addr;
    logic [31:0] harq_addr;
    logic [31:0] out_addr;
    logic [2:0] p;
    logic [Z_W-1:0] z;
    logic [3:0] rows;
    logic [5:0] cols;
  } job_t;

  // AXI4 master channels at the default widths
  typedef struct packed {
    logic [3:0] id;
    logic [31:0] addr;
    logic [7:0] len;
    logic [2:0] size;
    logic [1:0] burst;
  } axi_ax_t;

  typedef struct packed {
    logic [127:0] data;
    logic [15:0] strb;
    logic last;
  } axi_w_t;

  typedef struct packed {
    logic [3:0] id;
    logic [1:0] resp;
  } axi_b_t;

  typedef struct packed {
    logic [3:0] id;
    logic [127:0] data;
    logic [1:0] resp;
    logic last;
  } axi_r_t;

  typedef struct packed {
    axi_ax_t aw;
    logic aw_valid;
    axi_w_t w;
    logic w_valid;
    logic b_ready;
    axi_ax_t ar;
    logic ar_valid;
    logic r_ready;
  } axi_req_t;

  typedef struct packed {
    logic aw_ready;
    logic w_ready;
    axi_b_t b;
    logic b_valid;
    logic ar_ready;
    axi_r_t r;
    logic r_valid;
  } axi_rsp_t;

  // AXI4-Lite slave channels at the default widths
  typedef struct packed {
    logic [11:0] addr;
    logic [2:0] prot;
  } lite_ax_t;

  typedef struct packed {
    logic [31:0] data;
    logic [3:0] strb;
  } lite_w_t;

  typedef struct packed {
    logic [31:0] data;
    logic [1:0] resp;
  } lite_r_t;

  typedef struct packed {
    lite_ax_t aw;
    logic aw_valid;
    lite_w_t w;
    logic w_valid;
    logic b_ready;
    lite_ax_t ar;
    logic ar_valid;
    logic r_ready;
  } lite_req_t;

  typedef struct packed {
    logic aw_ready;
    logic w_ready;
    logic [1:0] b_resp;
    logic b_valid;
    logic ar_ready;
    lite_r_t r;
    logic r_valid;
  } lite_rsp_t;

  localparam logic [1:0] AXI_RESP_OKAY = 2'b00;
  localparam logic [1:0] AXI_RESP_SLVERR = 2'b10;
  localparam logic [1:0] AXI_RESP_DECERR = 2'b11;
  localparam logic [1:0] AXI_BURST_INCR = 2'b01;

  /* verilator lint_on UNUSEDPARAM */

endpackage

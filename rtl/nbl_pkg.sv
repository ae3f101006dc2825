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
    int unsigned PIPES;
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
      SLOT_ENTRIES: 96,
      PIPES: 1
  };

  // The GF(256) build, compiled with NBL_GF_PMAX at 8
  localparam cfg_t CFG_GF256 = '{
      LANES: 8,
      NM: 24,
      GF_PMAX: 8,
      AXI_ADDR_W: 32,
      AXI_DATA_W: 128,
      AXI_ID_W: 4,
      LITE_ADDR_W: 12,
      LITE_DATA_W: 32,
      SLOTS: 4,
      SLOT_ENTRIES: 96,
      PIPES: 1
  };

  // Fixed-point constants
  localparam int unsigned LLR_W = 6;
  localparam int unsigned SAT = 63;
  localparam int unsigned CH_LLR_W = 6;

  // Field envelope of the compile. A package takes no parameter, so the widest field of the build is given once
  // by NBL_GF_PMAX, and nbl_top checks it against CFG.GF_PMAX at elaboration.
`ifndef NBL_GF_PMAX
  `define NBL_GF_PMAX 6
`endif
  localparam int unsigned P_GF8 = 3;
  localparam int unsigned P_GF16 = 4;
  localparam int unsigned P_GF32 = 5;
  localparam int unsigned P_GF64 = 6;
  localparam int unsigned P_GF128 = 7;
  localparam int unsigned P_GF256 = 8;
  localparam int unsigned P_MAX = `NBL_GF_PMAX;
  localparam int unsigned Q_MAX = 1 << P_MAX;
  localparam int unsigned FIELD_W = (P_MAX >= 8) ? 4 : 3;
  localparam int unsigned EXP_W = P_MAX;
  // Wide enough for q itself and for the sum of two exponents
  localparam int unsigned ORDER_W = P_MAX + 1;

  // Code envelope
  localparam int unsigned SLOTS = 4;
  localparam int unsigned SLOT_W = 2;
  localparam int unsigned Z_MAX = 63;
  localparam int unsigned Z_W = 6;
  localparam int unsigned ROWS_MAX = 8;
  localparam int unsigned ROW_W = 3;
  localparam int unsigned ROW_COUNT_W = ROW_W + 1;
  localparam int unsigned COLS_MAX = 32;
  localparam int unsigned COL_W = 5;
  localparam int unsigned COL_COUNT_W = COL_W + 1;
  localparam int unsigned DC_MAX = 32;
  localparam int unsigned EDGE_W = 5;
  localparam int unsigned CIRC_MAX = 96;
  localparam int unsigned CIRC_W = 7;
  localparam int unsigned GF_PMIN = 4;
  localparam int unsigned REG_W = 32;
  localparam int unsigned BYTES_W = 16;
  localparam int unsigned BEAT_W = 128;
  localparam int unsigned N_MAX = 1512;
  localparam int unsigned SYM_W = 11;
  localparam int unsigned CHECK_ROWS_MAX = 256;
  localparam int unsigned EDGES_MAX = 5760;
  localparam int unsigned ITER_W = 8;
  localparam int unsigned TAG_W = 16;
  localparam int unsigned COUNT_W = 11;

  // Cycles of the decode slot, numbered as in the design chapter
  localparam int unsigned SLOT_CYCLES = 4;
  localparam int unsigned SLOT_CYCLE_W = 2;

  // Host memory records and rings
  localparam int unsigned ADDR_W = 32;
  localparam int unsigned WORD_W = 32;
  localparam int unsigned HALF_W = 16;
  localparam int unsigned BYTE_W = 8;
  localparam int unsigned RING_W = 16;
  localparam int unsigned CHANGED_W = HALF_W;
  localparam int unsigned OP_W = 2;
  localparam int unsigned STATUS_W = 2;

  // AXI4 and AXI4-Lite fields
  localparam int unsigned AXI_LEN_W = 8;
  localparam int unsigned AXI_SIZE_W = 3;
  localparam int unsigned AXI_BURST_W = 2;
  localparam int unsigned AXI_RESP_W = 2;
  localparam int unsigned AXI_PROT_W = 3;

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
  function automatic logic [P_MAX-1:0] prim_poly(int unsigned p);
    case (p)
      P_GF8:   return P_MAX'('b011);
      P_GF16:  return P_MAX'('b0011);
      P_GF32:  return P_MAX'('b00101);
      P_GF128: return P_MAX'('b0000011);
      P_GF256: return P_MAX'('b00011101);
      default: return P_MAX'('b000011);
    endcase
  endfunction

  // Antilog table: power index to polynomial form, index 0 is the zero element
  function automatic logic [Q_MAX-1:0][P_MAX-1:0] make_alog(int unsigned p);
    logic [Q_MAX-1:0][P_MAX-1:0] table_out;
    logic [P_MAX-1:0] element;
    int unsigned q;
    q = 1 << p;
    table_out = '0;
    if (p > P_MAX) return table_out;
    element = P_MAX'(1);
    for (int unsigned i = 1; i < q; i++) begin
      table_out[i] = element;
      if (element[p-1]) element = ((element << 1) & P_MAX'((q - 1))) ^ prim_poly(p);
      else element = (element << 1) & P_MAX'((q - 1));
    end
    return table_out;
  endfunction

  // Log table: polynomial form to power index, zero maps to index 0
  function automatic logic [Q_MAX-1:0][P_MAX-1:0] make_log(int unsigned p);
    logic [Q_MAX-1:0][P_MAX-1:0] alog;
    logic [Q_MAX-1:0][P_MAX-1:0] table_out;
    int unsigned q;
    q = 1 << p;
    table_out = '0;
    if (p > P_MAX) return table_out;
    alog = make_alog(p);
    for (int unsigned i = 1; i < q; i++) table_out[alog[i]] = P_MAX'(i);
    return table_out;
  endfunction

  localparam logic [Q_MAX-1:0][P_MAX-1:0] ALOG_GF8 = make_alog(P_GF8);
  localparam logic [Q_MAX-1:0][P_MAX-1:0] ALOG_GF16 = make_alog(P_GF16);
  localparam logic [Q_MAX-1:0][P_MAX-1:0] ALOG_GF32 = make_alog(P_GF32);
  localparam logic [Q_MAX-1:0][P_MAX-1:0] ALOG_GF64 = make_alog(P_GF64);
  localparam logic [Q_MAX-1:0][P_MAX-1:0] LOG_GF8 = make_log(P_GF8);
  localparam logic [Q_MAX-1:0][P_MAX-1:0] LOG_GF16 = make_log(P_GF16);
  localparam logic [Q_MAX-1:0][P_MAX-1:0] LOG_GF32 = make_log(P_GF32);
  localparam logic [Q_MAX-1:0][P_MAX-1:0] LOG_GF64 = make_log(P_GF64);
  localparam logic [Q_MAX-1:0][P_MAX-1:0] ALOG_GF128 = make_alog(P_GF128);
  localparam logic [Q_MAX-1:0][P_MAX-1:0] ALOG_GF256 = make_alog(P_GF256);
  localparam logic [Q_MAX-1:0][P_MAX-1:0] LOG_GF128 = make_log(P_GF128);
  localparam logic [Q_MAX-1:0][P_MAX-1:0] LOG_GF256 = make_log(P_GF256);

  // Field envelope that a build of largest field p needs from the compile
  function automatic int unsigned envelope_of(int unsigned p);
    return (p > P_GF64) ? p : P_GF64;
  endfunction

  // Index widths of the two largest fields, clipped to the envelope so that their dead branches still elaborate
  localparam int unsigned SEL_GF128 = (P_MAX < P_GF128) ? P_MAX : P_GF128;
  localparam int unsigned SEL_GF256 = (P_MAX < P_GF256) ? P_MAX : P_GF256;

  // Power index to polynomial form for a run-time field
  function automatic logic [P_MAX-1:0] to_poly(logic [FIELD_W-1:0] p, logic [P_MAX-1:0] index);
    logic [P_MAX-1:0] result;
    case (p)
      FIELD_W'(P_GF16): result = ALOG_GF16[index[P_GF16-1:0]];
      FIELD_W'(P_GF32): result = ALOG_GF32[index[P_GF32-1:0]];
      FIELD_W'(P_GF64): result = ALOG_GF64[index[P_GF64-1:0]];
      default: result = ALOG_GF8[index[P_GF8-1:0]];
    endcase
    if (P_MAX >= P_GF128 && p == FIELD_W'(P_GF128)) result = ALOG_GF128[index[SEL_GF128-1:0]];
    if (P_MAX >= P_GF256 && p == FIELD_W'(P_GF256)) result = ALOG_GF256[index[SEL_GF256-1:0]];
    return result;
  endfunction

  // Polynomial form to power index for a run-time field
  function automatic logic [P_MAX-1:0] to_index(logic [FIELD_W-1:0] p, logic [P_MAX-1:0] poly);
    logic [P_MAX-1:0] result;
    case (p)
      FIELD_W'(P_GF16): result = LOG_GF16[poly[P_GF16-1:0]];
      FIELD_W'(P_GF32): result = LOG_GF32[poly[P_GF32-1:0]];
      FIELD_W'(P_GF64): result = LOG_GF64[poly[P_GF64-1:0]];
      default: result = LOG_GF8[poly[P_GF8-1:0]];
    endcase
    if (P_MAX >= P_GF128 && p == FIELD_W'(P_GF128)) result = LOG_GF128[poly[SEL_GF128-1:0]];
    if (P_MAX >= P_GF256 && p == FIELD_W'(P_GF256)) result = LOG_GF256[poly[SEL_GF256-1:0]];
    return result;
  endfunction

  // Multiply a power index by alpha^exponent
  function automatic logic [P_MAX-1:0] gf_scale(logic [FIELD_W-1:0] p, logic [P_MAX-1:0] index,
                                                logic [EXP_W-1:0] exponent);
    logic [ORDER_W-1:0] sum;
    logic [ORDER_W-1:0] order;
    if (index == '0) return '0;
    order = ORDER_W'((1 << p) - 1);
    sum   = ORDER_W'(index) - ORDER_W'(1) + ORDER_W'(exponent);
    if (sum >= order) sum = sum - order;
    return P_MAX'(sum + ORDER_W'(1));
  endfunction

  // Membership of symbol x in GF(2^p). Callers pass loop indices below Q_MAX, so the
  // high bits of x go unused.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic in_field(int unsigned x, logic [FIELD_W-1:0] p);
    return ORDER_W'(x) < (ORDER_W'(1) << p);
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Operations and statuses
  typedef enum logic [OP_W-1:0] {
    OP_DECODE = 0,
    OP_ENCODE = 1
  } op_e;

  typedef enum logic [STATUS_W-1:0] {
    STATUS_OK = 0,
    STATUS_MAX_ITER = 1,
    STATUS_AXI_ERR = 2,
    STATUS_BAD_CODE = 3
  } status_e;

  // Base-matrix entry as loaded and stored in a code slot
  typedef struct packed {
    logic [ROW_W-1:0] row;
    logic [COL_W-1:0] column;
    logic [EXP_W-1:0] exponent;
    logic [Z_W-1:0]   shift;
  } entry_t;

  // Geometry of a code slot
  typedef struct packed {
    logic valid;
    logic [FIELD_W-1:0] p;
    logic [Z_W-1:0] z;
    logic [ROW_COUNT_W-1:0] rows;
    logic [COL_COUNT_W-1:0] cols;
    logic [CIRC_W-1:0] entries;
  } geom_t;

  typedef entry_t [CIRC_MAX-1:0] table_t;

  // Descriptor as it sits in the submission ring (32 bytes)
  typedef struct packed {
    logic [3*WORD_W-1:0] reserved;
    logic [ADDR_W-1:0] out_addr;
    logic [ADDR_W-1:0] harq_addr;
    logic [ADDR_W-1:0] in_addr;
    logic [HALF_W-1:0] short_syms;
    logic [TAG_W-1:0] tag;
    logic [BYTE_W-1:0] punct_cols;
    logic [BYTE_W-1:0] max_iter;
    logic [BYTE_W-SLOT_W-3:0] flags_reserved;
    logic et;
    logic combine;
    logic [SLOT_W-1:0] slot;
    logic [BYTE_W-1:0] op;
  } desc_t;

  // Completion record as written to the completion ring (16 bytes)
  typedef struct packed {
    logic [WORD_W-1:0] reserved_hi;
    logic [WORD_W-2:0] reserved_phase;
    logic phase;
    logic [HALF_W-1:0] reserved_count;
    logic [CHANGED_W-1:0] changed;
    logic [BYTE_W-1:0] iterations;
    logic [BYTE_W-STATUS_W-1:0] reserved_status;
    logic [STATUS_W-1:0] status;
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
    logic [COL_COUNT_W-1:0] punct_cols;
    logic [SYM_W-1:0] short_syms;
    logic [ADDR_W-1:0] in_addr;
    logic [ADDR_W-1:0] harq_addr;
    logic [ADDR_W-1:0] out_addr;
    logic [FIELD_W-1:0] p;
    logic [Z_W-1:0] z;
    logic [ROW_COUNT_W-1:0] rows;
    logic [COL_COUNT_W-1:0] cols;
  } job_t;

  // AXI4 master channels at the default widths
  typedef struct packed {
    logic [CFG_DEFAULT.AXI_ID_W-1:0] id;
    logic [CFG_DEFAULT.AXI_ADDR_W-1:0] addr;
    logic [AXI_LEN_W-1:0] len;
    logic [AXI_SIZE_W-1:0] size;
    logic [AXI_BURST_W-1:0] burst;
  } axi_ax_t;

  typedef struct packed {
    logic [CFG_DEFAULT.AXI_DATA_W-1:0] data;
    logic [CFG_DEFAULT.AXI_DATA_W/BYTE_W-1:0] strb;
    logic last;
  } axi_w_t;

  typedef struct packed {
    logic [CFG_DEFAULT.AXI_ID_W-1:0] id;
    logic [AXI_RESP_W-1:0] resp;
  } axi_b_t;

  typedef struct packed {
    logic [CFG_DEFAULT.AXI_ID_W-1:0] id;
    logic [CFG_DEFAULT.AXI_DATA_W-1:0] data;
    logic [AXI_RESP_W-1:0] resp;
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
    logic   aw_ready;
    logic   w_ready;
    axi_b_t b;
    logic   b_valid;
    logic   ar_ready;
    axi_r_t r;
    logic   r_valid;
  } axi_rsp_t;

  // AXI4-Lite slave channels at the default widths
  typedef struct packed {
    logic [CFG_DEFAULT.LITE_ADDR_W-1:0] addr;
    logic [AXI_PROT_W-1:0] prot;
  } lite_ax_t;

  typedef struct packed {
    logic [CFG_DEFAULT.LITE_DATA_W-1:0] data;
    logic [CFG_DEFAULT.LITE_DATA_W/BYTE_W-1:0] strb;
  } lite_w_t;

  typedef struct packed {
    logic [CFG_DEFAULT.LITE_DATA_W-1:0] data;
    logic [AXI_RESP_W-1:0] resp;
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
    logic [AXI_RESP_W-1:0] b_resp;
    logic b_valid;
    logic ar_ready;
    lite_r_t r;
    logic r_valid;
  } lite_rsp_t;

  localparam logic [AXI_RESP_W-1:0] AXI_RESP_OKAY = 'b00;
  localparam logic [AXI_RESP_W-1:0] AXI_RESP_SLVERR = 'b10;
  localparam logic [AXI_RESP_W-1:0] AXI_RESP_DECERR = 'b11;
  localparam logic [AXI_BURST_W-1:0] AXI_BURST_INCR = 'b01;

  // DMA of the block: descriptor fetch, input stream and HARQ stream on the read engine,
  // completions, HARQ write-back, output and codeword on the write engine, each buffer in beats
  localparam int unsigned DMA_RD_CLIENTS = 3;
  localparam int unsigned DMA_WR_CLIENTS = 4;
  localparam int unsigned DMA_BURST_BEATS = 2;
  localparam int unsigned DMA_RD_BEATS[DMA_RD_CLIENTS] = '{2, 8, 8};
  localparam int unsigned DMA_WR_BEATS[DMA_WR_CLIENTS] = '{2, 2, 2, 2};

  /* verilator lint_on UNUSEDPARAM */

endpackage

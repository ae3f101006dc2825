// Window walker of one stream

module nbl_code_walk #(
    parameter nbl_pkg::cfg_t CFG = nbl_pkg::CFG_DEFAULT
) (
    clk,
    rst_n,
    start,
    flush,
    max_iter,
    z,
    rows,
    groups,
    last_active,
    lay_start,
    lay_dc,
    late,
    req_valid,
    req_grant,
    req_index,
    rsp_valid,
    rsp_entry,
    out_valid,
    out_ready,
    out_iter,
    out_group_first,
    out_group_last,
    out_iter_last,
    out_state_addr,
    out_edge_addr,
    out_edge_pos,
    out_exponent,
    out_start1,
    out_count1,
    out_start2,
    out_count2
);

  localparam int unsigned LANES = CFG.LANES;
  localparam int unsigned LANE_W = (LANES > 1) ? nbl_pkg::clog2(LANES) : 1;
  localparam int unsigned ENTRIES = CFG.SLOT_ENTRIES;
  localparam int unsigned ITER_W = nbl_pkg::ITER_W;
  localparam int unsigned Z_W = nbl_pkg::Z_W;
  localparam int unsigned ROWS_MAX = nbl_pkg::ROWS_MAX;
  localparam int unsigned ROW_W = nbl_pkg::ROW_W;
  localparam int unsigned ROW_COUNT_W = nbl_pkg::ROW_COUNT_W;
  localparam int unsigned CIRC_W = nbl_pkg::CIRC_W;
  localparam int unsigned EDGE_W = nbl_pkg::EDGE_W;
  localparam int unsigned DC_MAX = nbl_pkg::DC_MAX;
  localparam int unsigned EXP_W = nbl_pkg::EXP_W;
  localparam int unsigned SYM_W = nbl_pkg::SYM_W;
  localparam int unsigned GROUPS_MAX = (nbl_pkg::Z_MAX + LANES - 1) / LANES;
  localparam int unsigned GROUP_W = nbl_pkg::clog2(GROUPS_MAX);
  localparam int unsigned GCOUNT_W = nbl_pkg::clog2(GROUPS_MAX + 1);
  localparam int unsigned CS_WORDS = nbl_pkg::CHECK_ROWS_MAX / LANES;
  localparam int unsigned CS_ADDR_W = nbl_pkg::clog2(CS_WORDS);
  localparam int unsigned EDGE_WORDS = nbl_pkg::EDGES_MAX / LANES;
  localparam int unsigned EDGE_ADDR_W = nbl_pkg::clog2(EDGE_WORDS);
  localparam int unsigned DC_W = EDGE_W + 1;
  localparam int unsigned OFFSET_W = Z_W + 1;
  localparam int unsigned ACTIVE_W = LANE_W + 1;

  // Order of a layer: the entries that go first, then those that go last
  localparam int unsigned ORDER_W = 2 * DC_MAX;
  localparam int unsigned PICK_W = EDGE_W + 1;

  // Windows requested and not yet taken
  localparam int unsigned CREDITS = 2;
  localparam int unsigned CREDIT_W = nbl_pkg::clog2(CREDITS + 1);

  input logic clk;
  input logic rst_n;
  input logic start;
  input logic flush;
  input logic [ITER_W-1:0] max_iter;
  input logic [Z_W-1:0] z;
  input logic [ROW_COUNT_W-1:0] rows;
  input logic [GCOUNT_W-1:0] groups;
  input logic [ACTIVE_W-1:0] last_active;
  input logic [ROWS_MAX-1:0][CIRC_W-1:0] lay_start;
  input logic [ROWS_MAX-1:0][DC_W-1:0] lay_dc;
  input logic [ENTRIES-1:0] late;
  output logic req_valid;
  input logic req_grant;
  output logic [CIRC_W-1:0] req_index;
  // The response valid and the row of an entry are checked by assertions only
  /* verilator lint_off UNUSEDSIGNAL */
  input logic rsp_valid;
  input nbl_pkg::entry_t rsp_entry;
  /* verilator lint_on UNUSEDSIGNAL */
  output logic out_valid;
  input logic out_ready;
  output logic [ITER_W-1:0] out_iter;
  output logic out_group_first;
  output logic out_group_last;
  output logic out_iter_last;
  output logic [CS_ADDR_W-1:0] out_state_addr;
  output logic [EDGE_ADDR_W-1:0] out_edge_addr;
  output logic [EDGE_W-1:0] out_edge_pos;
  output logic [EXP_W-1:0] out_exponent;
  output logic [SYM_W-1:0] out_start1;
  output logic [ACTIVE_W-1:0] out_count1;
  output logic [SYM_W-1:0] out_start2;
  output logic [ACTIVE_W-1:0] out_count2;

  // Window fields known before the table entry
  typedef struct packed {
    logic [ITER_W-1:0] iter;
    logic group_first;
    logic group_last;
    logic iter_last;
    logic last_group;
    logic [GROUP_W-1:0] group;
    logic [CS_ADDR_W-1:0] state_addr;
    logic [EDGE_ADDR_W-1:0] edge_addr;
    logic [EDGE_W-1:0] edge_pos;
  } side_t;

  // Window as handed to nbl_ctrl
  typedef struct packed {
    logic [ITER_W-1:0] iter;
    logic group_first;
    logic group_last;
    logic iter_last;
    logic [CS_ADDR_W-1:0] state_addr;
    logic [EDGE_ADDR_W-1:0] edge_addr;
    logic [EDGE_W-1:0] edge_pos;
    logic [EXP_W-1:0] exponent;
    logic [SYM_W-1:0] start1;
    logic [ACTIVE_W-1:0] count1;
    logic [SYM_W-1:0] start2;
    logic [ACTIVE_W-1:0] count2;
  } window_t;

  localparam int unsigned WINDOW_W = $bits(window_t);

  // Walker position
  logic walk_active;
  logic walk_fresh;
  logic [ITER_W-1:0] walk_iter;
  logic [ROW_W-1:0] walk_layer;
  logic [GROUP_W-1:0] walk_group;
  logic [EDGE_W-1:0] walk_index;
  logic [PICK_W-1:0] walk_from;
  logic [ORDER_W-1:0] walk_order;
  logic [CS_ADDR_W-1:0] walk_state_addr;
  logic [EDGE_ADDR_W-1:0] walk_edge_base;
  logic [DC_W-1:0] walk_dc;
  logic walk_last_edge;
  logic walk_last_group;
  logic walk_last_layer;
  logic walk_step;

  // Order of the layer that the walker enters next
  logic [ROW_W-1:0] enter_layer;
  logic [DC_MAX-1:0] enter_late;
  logic [DC_MAX-1:0] enter_edges;
  logic [ORDER_W-1:0] enter_order;
  logic [ORDER_W-1:0] pick_candidates;
  logic [PICK_W-1:0] pick;

  // Request stage and the two cycles of the port
  logic a_valid;
  side_t a_side;
  logic [CIRC_W-1:0] a_position;
  logic a_grant;
  logic g1_valid;
  side_t g1_side;
  logic g2_valid;
  side_t g2_side;

  // Window buffer
  window_t window_in;
  window_t window_out;
  logic [CREDIT_W-1:0] buffer_count;
  logic buffer_ready;
  logic [CREDIT_W:0] credits_used;
  logic window_taken;

  logic [OFFSET_W:0] offset_sum;
  logic [Z_W-1:0] offset;
  logic [Z_W:0] room;
  logic [ACTIVE_W-1:0] active;
  logic [ACTIVE_W-1:0] split;
  logic [SYM_W-1:0] column_base;

  // Locate the walker in the code
  assign walk_dc = lay_dc[walk_layer];
  assign walk_last_edge = (DC_W'(walk_index) == walk_dc - 1'b1);
  assign walk_last_group = (GCOUNT_W'(walk_group) == groups - 1'b1);
  assign walk_last_layer = (ROW_COUNT_W'(walk_layer) == rows - 1'b1);
  assign walk_step = walk_active && !walk_fresh && (!a_valid || a_grant);

  // Take the order of a layer from the slot's bits at its first entry
  assign enter_layer = walk_fresh ? walk_layer : (walk_last_layer ? '0 : walk_layer + 1'b1);
  assign enter_late = DC_MAX'(late >> lay_start[enter_layer]);

  always_comb begin
    for (int unsigned i = 0; i < DC_MAX; i++) enter_edges[i] = (i < 32'(lay_dc[enter_layer]));
  end

  assign enter_order = {enter_late & enter_edges, ~enter_late & enter_edges};

  // Find the next edge of the order at or above the search position
  always_comb begin
    for (int unsigned i = 0; i < ORDER_W; i++)
    pick_candidates[i] = walk_order[i] && (i >= 32'(walk_from));
    pick = '0;
    for (int i = ORDER_W - 1; i >= 0; i--) begin
      if (pick_candidates[i]) pick = PICK_W'(i);
    end
  end

  // Step layers, groups and edges
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walk_active <= 1'b0;
      walk_fresh <= 1'b0;
      walk_iter <= '0;
      walk_layer <= '0;
      walk_group <= '0;
      walk_index <= '0;
      walk_from <= '0;
      walk_order <= '0;
      walk_state_addr <= '0;
      walk_edge_base <= '0;
    end else if (flush) begin
      walk_active <= 1'b0;
      walk_fresh  <= 1'b0;
    end else if (start) begin
      walk_active <= (max_iter != '0);
      walk_fresh <= 1'b1;
      walk_iter <= ITER_W'(1);
      walk_layer <= '0;
      walk_group <= '0;
      walk_index <= '0;
      walk_from <= '0;
      walk_state_addr <= '0;
      walk_edge_base <= '0;
    end else if (walk_fresh) begin
      walk_fresh <= 1'b0;
      walk_order <= enter_order;
    end else if (walk_step) begin
      if (!walk_last_edge) begin
        walk_index <= walk_index + 1'b1;
        walk_from  <= pick + 1'b1;
      end else begin
        walk_index <= '0;
        walk_from <= '0;
        walk_state_addr <= walk_state_addr + 1'b1;
        walk_edge_base <= walk_edge_base + EDGE_ADDR_W'(walk_dc);
        if (!walk_last_group) begin
          walk_group <= walk_group + 1'b1;
        end else begin
          walk_group <= '0;
          walk_order <= enter_order;
          if (!walk_last_layer) begin
            walk_layer <= walk_layer + 1'b1;
          end else begin
            walk_layer <= '0;
            walk_state_addr <= '0;
            walk_edge_base <= '0;
            walk_iter <= walk_iter + 1'b1;
            if (walk_iter == max_iter) walk_active <= 1'b0;
          end
        end
      end
    end
  end

  // Hold the request of the edge until the port takes it
  assign credits_used = (CREDIT_W + 1)'(g1_valid) + (CREDIT_W + 1)'(g2_valid)
      + (CREDIT_W + 1)'(buffer_count);
  assign window_taken = out_valid && out_ready;
  assign req_valid = a_valid && (credits_used < (CREDIT_W + 1)'(CREDITS) + (CREDIT_W + 1)'(window_taken));
  assign req_index = a_position;
  assign a_grant = req_valid && req_grant;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) a_valid <= 1'b0;
    else if (flush || start) a_valid <= 1'b0;
    else if (walk_step) a_valid <= 1'b1;
    else if (a_grant) a_valid <= 1'b0;
  end

  always_ff @(posedge clk) begin
    if (walk_step) begin
      a_side <= '{
          iter: walk_iter,
          group_first: (walk_index == '0),
          group_last: walk_last_edge,
          iter_last: walk_last_edge && walk_last_group && walk_last_layer,
          last_group: walk_last_group,
          group: walk_group,
          state_addr: walk_state_addr,
          edge_addr: walk_edge_base + EDGE_ADDR_W'(pick[EDGE_W-1:0]),
          edge_pos: pick[EDGE_W-1:0]
      };
      a_position <= lay_start[walk_layer] + CIRC_W'(pick[EDGE_W-1:0]);
    end
  end

  // Follow the request through the port
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      g1_valid <= 1'b0;
      g2_valid <= 1'b0;
    end else if (flush || start) begin
      g1_valid <= 1'b0;
      g2_valid <= 1'b0;
    end else begin
      g1_valid <= a_grant;
      g2_valid <= g1_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (a_grant) g1_side <= a_side;
    if (g1_valid) g2_side <= g1_side;
  end

  // Offset (LANES*g + s) mod Z of lane 0 and the column base b*Z
  assign active = g2_side.last_group ? last_active : ACTIVE_W'(LANES);
  assign offset_sum = (OFFSET_W + 1)'({g2_side.group, {LANE_W{1'b0}}}) + (OFFSET_W + 1)'(rsp_entry.shift);
  assign offset = Z_W'((offset_sum >= (OFFSET_W + 1)'(z)) ? offset_sum - (OFFSET_W + 1)'(z)
      : offset_sum);
  assign column_base = SYM_W'(rsp_entry.column) * SYM_W'(z);

  // Split the window at the end of the circulant
  assign room = (Z_W + 1)'(z) - (Z_W + 1)'(offset);
  assign split = ((Z_W + 1)'(active) < room) ? active : ACTIVE_W'(room);

  assign window_in = '{
          iter: g2_side.iter,
          group_first: g2_side.group_first,
          group_last: g2_side.group_last,
          iter_last: g2_side.iter_last,
          state_addr: g2_side.state_addr,
          edge_addr: g2_side.edge_addr,
          edge_pos: g2_side.edge_pos,
          exponent: rsp_entry.exponent,
          start1: column_base + SYM_W'(offset),
          count1: split,
          start2: column_base,
          count2: active - split
      };

  // Buffer the windows for nbl_ctrl
  nbl_fifo #(
      .DEPTH(CREDITS),
      .WIDTH(WINDOW_W)
  ) u_buffer (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (flush || start),
      .in_valid (g2_valid),
      .in_ready (buffer_ready),
      .in_data  (window_in),
      .out_valid(out_valid),
      .out_ready(out_ready),
      .out_data (window_out),
      .count    (buffer_count)
  );

  assign out_iter = window_out.iter;
  assign out_group_first = window_out.group_first;
  assign out_group_last = window_out.group_last;
  assign out_iter_last = window_out.iter_last;
  assign out_state_addr = window_out.state_addr;
  assign out_edge_addr = window_out.edge_addr;
  assign out_edge_pos = window_out.edge_pos;
  assign out_exponent = window_out.exponent;
  assign out_start1 = window_out.start1;
  assign out_count1 = window_out.count1;
  assign out_start2 = window_out.start2;
  assign out_count2 = window_out.count2;

`ifndef SYNTHESIS
  logic [ROW_W-1:0] a_layer;
  logic [ROW_W-1:0] g1_layer;
  logic [ROW_W-1:0] g2_layer;

  always_ff @(posedge clk) begin
    if (walk_step) a_layer <= walk_layer;
    if (a_grant) g1_layer <= a_layer;
    if (g1_valid) g2_layer <= g1_layer;
  end

  // Hold a window until it is taken
  assert property (@(posedge clk) disable iff (!rst_n)
      out_valid && !out_ready && !flush && !start |=> out_valid && $stable(
      out_start1
  ) && $stable(
      out_count1
  ) && $stable(
      out_edge_addr
  ) && $stable(
      out_iter
  ))
  else $error("nbl_code_walk: window changed while stalled");

  // Keep a request until the port takes it
  assert property (@(posedge clk) disable iff (!rst_n)
      a_valid && !a_grant && !flush && !start |=> a_valid && $stable(
      a_position
  ))
  else $error("nbl_code_walk: request dropped or changed before its grant");

  // Take every response into the buffer, and only responses of this stream
  assert property (@(posedge clk) disable iff (!rst_n) g2_valid |-> rsp_valid && buffer_ready)
  else $error("nbl_code_walk: response lost");
  assert property (@(posedge clk) disable iff (!rst_n) g2_valid |-> rsp_entry.row == g2_layer)
  else $error("nbl_code_walk: entry of row %0d for layer %0d", rsp_entry.row, g2_layer);
  assert property (@(posedge clk) disable iff (!rst_n) credits_used <= (CREDIT_W + 1)'(CREDITS))
  else $error("nbl_code_walk: more windows in flight than credits");

  // Pick an edge at every step, inside the row
  assert property (@(posedge clk) disable iff (!rst_n) walk_step |-> pick_candidates != '0
      && DC_W'(pick[EDGE_W-1:0]) < walk_dc)
  else $error("nbl_code_walk: no edge left in layer %0d", walk_layer);
  assert property (@(posedge clk) disable iff (!rst_n) walk_step && !walk_last_edge |-> pick != '1)
  else $error("nbl_code_walk: search position past the order");

  // Keep every window inside its circulant and the lane count
  assert property (@(posedge clk) disable iff (!rst_n)
      out_valid |-> out_count1 != '0 && 32'(out_count1) + 32'(out_count2) <= LANES)
  else $error("nbl_code_walk: window of %0d+%0d lanes", out_count1, out_count2);
  assert property (@(posedge clk) disable iff (!rst_n)
      out_valid |-> 32'(out_start1) + 32'(out_count1) <= 32'(out_start2) + 32'(z))
  else $error("nbl_code_walk: run 1 leaves its circulant");
  assert property (@(posedge clk) disable iff (!rst_n)
      walk_active |-> 32'(walk_dc) >= 1 && 32'(walk_layer) < ROWS_MAX)
  else $error("nbl_code_walk: layer %0d has no edges", walk_layer);

  // Count windows that wrap at Z = 63 across eight banks
  int unsigned wrap_z63_hits = 0;
  wrap_z63 :
  cover property (@(posedge clk) disable iff (!rst_n)
      out_valid && out_ready && LANES == 8 && 32'(z) == 63 && out_count2 != '0)
    wrap_z63_hits++;
`endif

endmodule

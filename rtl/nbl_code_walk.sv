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
    order,
    table_entries,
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
  localparam int unsigned ITER_W = nbl_pkg::ITER_W;
  localparam int unsigned Z_W = nbl_pkg::Z_W;
  localparam int unsigned ROWS_MAX = nbl_pkg::ROWS_MAX;
  localparam int unsigned ROW_W = nbl_pkg::ROW_W;
  localparam int unsigned CIRC_MAX = nbl_pkg::CIRC_MAX;
  localparam int unsigned CIRC_W = nbl_pkg::CIRC_W;
  localparam int unsigned EDGE_W = nbl_pkg::EDGE_W;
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

  input logic clk;
  input logic rst_n;
  input logic start;
  input logic flush;
  input logic [ITER_W-1:0] max_iter;
  input logic [Z_W-1:0] z;
  input logic [3:0] rows;
  input logic [GCOUNT_W-1:0] groups;
  input logic [LANE_W:0] last_active;
  input logic [ROWS_MAX-1:0][CIRC_W-1:0] lay_start;
  input logic [ROWS_MAX-1:0][DC_W-1:0] lay_dc;
  input logic [CIRC_MAX-1:0][EDGE_W-1:0] order;
  input nbl_pkg::table_t table_entries;
  output logic out_valid;
  input logic out_ready;
  output logic [ITER_W-1:0] out_iter;
  output logic out_group_first;
  output logic out_group_last;
  output logic out_iter_last;
  output logic [CS_ADDR_W-1:0] out_state_addr;
  output logic [EDGE_ADDR_W-1:0] out_edge_addr;
  output logic [EDGE_W-1:0] out_edge_pos;
  output logic [5:0] out_exponent;
  output logic [SYM_W-1:0] out_start1;
  output logic [LANE_W:0] out_count1;
  output logic [SYM_W-1:0] out_start2;
  output logic [LANE_W:0] out_count2;

  // Walker position
  logic walk_active;
  logic [ITER_W-1:0] walk_iter;
  logic [ROW_W-1:0] walk_layer;
  logic [GROUP_W-1:0] walk_group;
  logic [EDGE_W-1:0] walk_index;
  logic [CS_ADDR_W-1:0] walk_state_addr;
  logic [EDGE_ADDR_W-1:0] walk_edge_base;
  logic [DC_W-1:0] walk_dc;
  logic walk_last_edge;
  logic walk_last_group;
  logic walk_last_layer;
  logic walk_step;

  // Stage A: edge position looked up
  logic a_valid;
  logic [ITER_W-1:0] a_iter;
  logic a_group_first;
  logic a_group_last;
  logic a_iter_last;
  logic a_last_group;
  logic [GROUP_W-1:0] a_group;
  logic [CIRC_W-1:0] a_layer_start;
  logic [CS_ADDR_W-1:0] a_state_addr;
  logic [EDGE_ADDR_W-1:0] a_edge_base;
  logic [EDGE_W-1:0] a_edge_pos;

  // Stage B: table entry looked up
  logic b_valid;
  logic [ITER_W-1:0] b_iter;
  logic b_group_first;
  logic b_group_last;
  logic b_iter_last;
  logic [GROUP_W-1:0] b_group;
  logic [CS_ADDR_W-1:0] b_state_addr;
  logic [EDGE_ADDR_W-1:0] b_edge_addr;
  logic [EDGE_W-1:0] b_edge_pos;
  logic [LANE_W:0] b_active;
  // The row of an entry is known from the walk
  /* verilator lint_off UNUSEDSIGNAL */
  nbl_pkg::entry_t b_entry;
  /* verilator lint_on UNUSEDSIGNAL */

  // Stage C: circulant offset and column base
  logic c_valid;
  logic [ITER_W-1:0] c_iter;
  logic c_group_first;
  logic c_group_last;
  logic c_iter_last;
  logic [CS_ADDR_W-1:0] c_state_addr;
  logic [EDGE_ADDR_W-1:0] c_edge_addr;
  logic [EDGE_W-1:0] c_edge_pos;
  logic [5:0] c_exponent;
  logic [LANE_W:0] c_active;
  logic [Z_W-1:0] c_offset;
  logic [SYM_W-1:0] c_base;

  logic advance;
  logic [CIRC_W-1:0] a_position;
  logic [CIRC_W-1:0] b_position;
  logic [OFFSET_W:0] b_offset_sum;
  logic [Z_W-1:0] b_offset;
  logic [Z_W:0] c_room;
  logic [LANE_W:0] c_split;

  assign advance = !out_valid || out_ready;

  // Locate the walker in the code
  assign walk_dc = lay_dc[walk_layer];
  assign walk_last_edge = (DC_W'(walk_index) == walk_dc - 1'b1);
  assign walk_last_group = (GCOUNT_W'(walk_group) == groups - 1'b1);
  assign walk_last_layer = (4'(walk_layer) == rows - 4'd1);
  assign walk_step = walk_active && advance;

  // Step layers, groups and edges
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walk_active <= 1'b0;
      walk_iter <= '0;
      walk_layer <= '0;
      walk_group <= '0;
      walk_index <= '0;
      walk_state_addr <= '0;
      walk_edge_base <= '0;
    end else if (flush) begin
      walk_active <= 1'b0;
    end else if (start) begin
      walk_active <= (max_iter != '0);
      walk_iter <= ITER_W'(1);
      walk_layer <= '0;
      walk_group <= '0;
      walk_index <= '0;
      walk_state_addr <= '0;
      walk_edge_base <= '0;
    end else if (walk_step) begin
      if (!walk_last_edge) begin
        walk_index <= walk_index + 1'b1;
      end else begin
        walk_index <= '0;
        walk_state_addr <= walk_state_addr + 1'b1;
        walk_edge_base <= walk_edge_base + EDGE_ADDR_W'(walk_dc);
        if (!walk_last_group) begin
          walk_group <= walk_group + 1'b1;
        end else begin
          walk_group <= '0;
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

  // Look up the edge position of this processing slot
  assign a_position = lay_start[walk_layer] + CIRC_W'(walk_index);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) a_valid <= 1'b0;
    else if (flush || start) a_valid <= 1'b0;
    else if (advance) a_valid <= walk_active;
  end

  always_ff @(posedge clk) begin
    if (advance) begin
      a_iter <= walk_iter;
      a_group_first <= (walk_index == '0);
      a_group_last <= walk_last_edge;
      a_iter_last <= walk_last_edge && walk_last_group && walk_last_layer;
      a_last_group <= walk_last_group;
      a_group <= walk_group;
      a_layer_start <= lay_start[walk_layer];
      a_state_addr <= walk_state_addr;
      a_edge_base <= walk_edge_base;
      a_edge_pos <= order[a_position];
    end
  end

  // Look up the table entry
  assign b_position = a_layer_start + CIRC_W'(a_edge_pos);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) b_valid <= 1'b0;
    else if (flush || start) b_valid <= 1'b0;
    else if (advance) b_valid <= a_valid;
  end

  always_ff @(posedge clk) begin
    if (advance) begin
      b_iter <= a_iter;
      b_group_first <= a_group_first;
      b_group_last <= a_group_last;
      b_iter_last <= a_iter_last;
      b_group <= a_group;
      b_state_addr <= a_state_addr;
      b_edge_addr <= a_edge_base + EDGE_ADDR_W'(a_edge_pos);
      b_edge_pos <= a_edge_pos;
      b_active <= a_last_group ? last_active : (LANE_W + 1)'(LANES);
      b_entry <= table_entries[b_position];
    end
  end

  // Offset (LANES*g + s) mod Z of lane 0 and the column base b*Z
  assign b_offset_sum = (OFFSET_W + 1)'({b_group, {LANE_W{1'b0}}}) + (OFFSET_W + 1)'(b_entry.shift);
  assign b_offset = Z_W'((b_offset_sum >= (OFFSET_W + 1)'(z)) ? b_offset_sum - (OFFSET_W + 1)'(z)
      : b_offset_sum);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) c_valid <= 1'b0;
    else if (flush || start) c_valid <= 1'b0;
    else if (advance) c_valid <= b_valid;
  end

  always_ff @(posedge clk) begin
    if (advance) begin
      c_iter <= b_iter;
      c_group_first <= b_group_first;
      c_group_last <= b_group_last;
      c_iter_last <= b_iter_last;
      c_state_addr <= b_state_addr;
      c_edge_addr <= b_edge_addr;
      c_edge_pos <= b_edge_pos;
      c_exponent <= b_entry.exponent;
      c_active <= b_active;
      c_offset <= b_offset;
      c_base <= SYM_W'(b_entry.column) * SYM_W'(z);
    end
  end

  // Split the window at the end of the circulant
  assign c_room  = (Z_W + 1)'(z) - (Z_W + 1)'(c_offset);
  assign c_split = ((Z_W + 1)'(c_active) < c_room) ? c_active : (LANE_W + 1)'(c_room);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) out_valid <= 1'b0;
    else if (flush || start) out_valid <= 1'b0;
    else if (advance) out_valid <= c_valid;
  end

  always_ff @(posedge clk) begin
    if (advance) begin
      out_iter <= c_iter;
      out_group_first <= c_group_first;
      out_group_last <= c_group_last;
      out_iter_last <= c_iter_last;
      out_state_addr <= c_state_addr;
      out_edge_addr <= c_edge_addr;
      out_edge_pos <= c_edge_pos;
      out_exponent <= c_exponent;
      out_start1 <= c_base + SYM_W'(c_offset);
      out_count1 <= c_split;
      out_start2 <= c_base;
      out_count2 <= c_active - c_split;
    end
  end

`ifndef SYNTHESIS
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

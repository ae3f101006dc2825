// APP memory and permutation testbench

module tb_app #(
    parameter int unsigned LANES = 8,
    parameter int unsigned NM = 16,
    parameter int unsigned PMAX = 6
);

  localparam nbl_pkg::cfg_t CFG = '{
      LANES: LANES,
      NM: NM,
      GF_PMAX: PMAX,
      AXI_ADDR_W: nbl_pkg::CFG_DEFAULT.AXI_ADDR_W,
      AXI_DATA_W: nbl_pkg::CFG_DEFAULT.AXI_DATA_W,
      AXI_ID_W: nbl_pkg::CFG_DEFAULT.AXI_ID_W,
      LITE_ADDR_W: nbl_pkg::CFG_DEFAULT.LITE_ADDR_W,
      LITE_DATA_W: nbl_pkg::CFG_DEFAULT.LITE_DATA_W,
      SLOTS: nbl_pkg::CFG_DEFAULT.SLOTS,
      SLOT_ENTRIES: nbl_pkg::CFG_DEFAULT.SLOT_ENTRIES,
      PIPES: nbl_pkg::CFG_DEFAULT.PIPES
  };

  localparam int unsigned P = PMAX;
  localparam int unsigned Q = 1 << P;
  /* verilator lint_off UNUSEDPARAM */
  `include "nbl_types.svh"
  /* verilator lint_on UNUSEDPARAM */

  localparam int unsigned SYM_W = nbl_pkg::SYM_W;
  localparam int unsigned LLR_W = nbl_pkg::LLR_W;
  localparam int unsigned VEC_W = $bits(vec_t);
  localparam int unsigned Z = 63;
  localparam int unsigned GROUPS = (Z + LANES - 1) / LANES;
  localparam int unsigned APP_WORDS = (nbl_pkg::N_MAX + LANES - 1) / LANES;
  localparam int unsigned SYMBOLS = APP_WORDS * LANES;
  localparam int unsigned SIDE_W = 16;
  localparam int unsigned WATCHDOG_CYCLES = 2_000_000;

  typedef logic [VEC_W-1:0] word_t;

  // Clock and reset
  logic clk;
  logic rst_n;

  initial clk = 1'b0;
  always #5 clk = !clk;

  // Memory ports
  logic app_rd_valid;
  logic [SYM_W-1:0] app_rd_start;
  logic [LANE_W:0] app_rd_count;
  logic [LANES-1:0] app_rd_bank_valid;
  vec_t [LANES-1:0] app_rd_bank_data;
  logic app_wr_valid;
  logic [SYM_W-1:0] app_wr_start;
  logic [LANE_W:0] app_wr_count;
  vec_t [LANES-1:0] app_wr_bank_data;

  // Permutation ports
  logic [nbl_pkg::FIELD_W-1:0] field_p;
  logic rd_valid;
  vec_t [LANES-1:0] rd_run1;
  vec_t [LANES-1:0] rd_run2;
  logic [LANE_W-1:0] rd_rot1;
  logic [LANE_W-1:0] rd_rot2;
  logic [LANE_W:0] rd_split;
  logic [P-1:0] rd_exponent;
  logic [SIDE_W-1:0] rd_side;
  logic rd_out_valid;
  vec_t [LANES-1:0] rd_lane;
  logic [SIDE_W-1:0] rd_out_side;
  logic wr_valid;
  vec_t [LANES-1:0] wr_lane;
  logic [LANE_W-1:0] wr_rot1;
  logic [LANE_W-1:0] wr_rot2;
  logic [LANE_W:0] wr_split;
  logic [P-1:0] wr_exponent;
  logic [SIDE_W-1:0] wr_side;
  logic wr_out_valid;
  vec_t [LANES-1:0] wr_run1;
  vec_t [LANES-1:0] wr_run2;
  logic [SIDE_W-1:0] wr_out_side;

  nbl_app #(
      .CFG(CFG)
  ) u_app (
      .clk          (clk),
      .rst_n        (rst_n),
      .rd_valid     (app_rd_valid),
      .rd_start     (app_rd_start),
      .rd_count     (app_rd_count),
      .rd_bank_valid(app_rd_bank_valid),
      .rd_bank_data (app_rd_bank_data),
      .wr_valid     (app_wr_valid),
      .wr_start     (app_wr_start),
      .wr_count     (app_wr_count),
      .wr_bank_data (app_wr_bank_data)
  );

  nbl_perm #(
      .CFG   (CFG),
      .SIDE_W(SIDE_W)
  ) u_perm (
      .clk         (clk),
      .rst_n       (rst_n),
      .field_p     (field_p),
      .rd_valid    (rd_valid),
      .rd_run1     (rd_run1),
      .rd_run2     (rd_run2),
      .rd_rot1     (rd_rot1),
      .rd_rot2     (rd_rot2),
      .rd_split    (rd_split),
      .rd_exponent (rd_exponent),
      .rd_side     (rd_side),
      .rd_out_valid(rd_out_valid),
      .rd_lane     (rd_lane),
      .rd_out_side (rd_out_side),
      .wr_valid    (wr_valid),
      .wr_lane     (wr_lane),
      .wr_rot1     (wr_rot1),
      .wr_rot2     (wr_rot2),
      .wr_split    (wr_split),
      .wr_exponent (wr_exponent),
      .wr_side     (wr_side),
      .wr_out_valid(wr_out_valid),
      .wr_run1     (wr_run1),
      .wr_run2     (wr_run2),
      .wr_out_side (wr_out_side)
  );

  // Backdoor view of one word row
  logic [$clog2(APP_WORDS)-1:0] peek_address;
  word_t [LANES-1:0] peek_word;

  for (genvar bank = 0; bank < LANES; bank++) begin : gen_peek
    assign peek_word[bank] = u_app.gen_bank[bank].u_ram.mem[peek_address];
  end

  // Scoreboard state
  int unsigned passed = 0;
  int unsigned failed = 0;
  int unsigned errors = 0;
  int unsigned compared = 0;
  int unsigned cycle;
  int vectors_fd;

  word_t image[SYMBOLS];

  int unsigned round_p;
  int unsigned round_shift;
  int unsigned round_column;
  int unsigned e_write[GROUPS];
  int unsigned e_read[GROUPS];
  bit active[GROUPS][LANES];
  word_t check_vec[GROUPS][LANES];
  word_t stored_vec[GROUPS][LANES];
  word_t read_vec[GROUPS][LANES];

  // Run geometry of one group
  typedef struct {
    int unsigned first;
    int unsigned count1;
    int unsigned count2;
    int unsigned start1;
    int unsigned start2;
    int unsigned split;
  } runs_t;

  // Count cycles and stop a hung test
  initial cycle = 0;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle >= WATCHDOG_CYCLES) begin
      $display("tb_app: watchdog expired after %0d cycles", cycle);
      $display("%0d passed, %0d failed", passed, failed + 1);
      $fatal(1, "tb_app: watchdog");
    end
  end

  // Report a mismatch
  function automatic void error(string text);
    errors++;
    if (errors <= 20) $display("tb_app: ERROR %s", text);
  endfunction

  // Close a test
  function automatic void finish_test(string name, int unsigned errors_before);
    if (errors == errors_before) begin
      passed++;
    end else begin
      failed++;
      $display("tb_app: FAIL %s (%0d errors)", name, errors - errors_before);
    end
  endfunction

  // Split the window of a group into its runs
  function automatic runs_t group_runs(int unsigned group);
    runs_t runs;
    int unsigned active_lanes;
    active_lanes = (Z - LANES * group < LANES) ? Z - LANES * group : LANES;
    runs.first   = (LANES * group + round_shift) % Z;
    runs.count1  = (Z - runs.first < active_lanes) ? Z - runs.first : active_lanes;
    runs.count2  = active_lanes - runs.count1;
    runs.start1  = round_column * Z + runs.first;
    runs.start2  = round_column * Z;
    if (runs.count2 != 0) runs.split = runs.count1;
    else runs.split = ($urandom_range(1) != 0) ? LANES : runs.count1;
    return runs;
  endfunction

  // Global index of a lane
  function automatic int unsigned lane_symbol(int unsigned group, int unsigned lane);
    return round_column * Z + (LANES * group + lane + round_shift) % Z;
  endfunction

  // Banks of a run
  function automatic logic [LANES-1:0] run_banks(int unsigned start, int unsigned count);
    logic [LANES-1:0] banks = '0;
    for (int unsigned i = 0; i < count; i++) banks[(start+i)%LANES] = 1'b1;
    return banks;
  endfunction

  // A vector of random bits for idle lanes and unused runs
  function automatic word_t garbage();
    word_t value;
    for (int unsigned i = 0; i < VEC_W; i += 32) value[i+:32] = $urandom();
    return value;
  endfunction

  // A stored background vector for a symbol
  function automatic word_t background(int unsigned symbol);
    vec_t value;
    value.mask = Q'((((Q + 1)'(1) << NM) - (Q + 1)'(1)) << (symbol % 2));
    value.dec  = DEC_W'(symbol % NM);
    for (int unsigned i = 0; i < NM - 1; i++) value.llr[i] = LLR_W'(symbol + 7 * i);
    return value;
  endfunction

  // Idle every request
  task automatic idle_inputs();
    app_rd_valid = 1'b0;
    app_rd_start = '0;
    app_rd_count = '0;
    app_wr_valid = 1'b0;
    app_wr_start = '0;
    app_wr_count = '0;
    app_wr_bank_data = '0;
    rd_valid = 1'b0;
    rd_run1 = '0;
    rd_run2 = '0;
    rd_rot1 = '0;
    rd_rot2 = '0;
    rd_split = '0;
    rd_exponent = '0;
    rd_side = '0;
    wr_valid = 1'b0;
    wr_lane = '0;
    wr_rot1 = '0;
    wr_rot2 = '0;
    wr_split = '0;
    wr_exponent = '0;
    wr_side = '0;
  endtask

  // Fill the memory with background vectors through the write port
  task automatic fill_memory();
    for (int unsigned row = 0; row < APP_WORDS; row++) begin
      app_wr_valid = 1'b1;
      app_wr_start = SYM_W'(row * LANES);
      app_wr_count = (LANE_W + 1)'(LANES);
      for (int unsigned bank = 0; bank < LANES; bank++) begin
        image[row*LANES+bank]  = background(row * LANES + bank);
        app_wr_bank_data[bank] = image[row*LANES+bank];
      end
      @(negedge clk);
    end
    app_wr_valid = 1'b0;
    @(negedge clk);
  endtask

  // Compare every word of the memory with the image
  task automatic check_image(string name);
    int unsigned errors_before = errors;
    for (int unsigned row = 0; row < APP_WORDS; row++) begin
      peek_address = $bits(peek_address)'(row);
      #1;
      for (int unsigned bank = 0; bank < LANES; bank++) begin
        if (peek_word[bank] !== image[row*LANES+bank]) begin
          error($sformatf(
                "%s: symbol %0d holds %h, expected %h",
                name,
                row * LANES + bank,
                peek_word[bank],
                image[row*LANES+bank]
                ));
        end
      end
    end
    finish_test(name, errors_before);
    @(negedge clk);
  endtask

  // Read the next round of the vector file
  function automatic int read_round();
    int code;
    int unsigned value;
    int unsigned group;
    int unsigned lane;
    int count;
    count = $fscanf(vectors_fd, "%d", code);
    while (count == 1 && code == 1) begin
      count   = $fscanf(vectors_fd, "%d", value);
      round_p = value;
      $display("tb_app: field GF(%0d)", 1 << round_p);
      count = $fscanf(vectors_fd, "%d", code);
    end
    if (count != 1 || code == 0) return 0;
    if (code != 2) $fatal(1, "tb_app: bad record code %0d", code);
    count = $fscanf(vectors_fd, "%d %d", round_shift, round_column);
    for (int unsigned g = 0; g < GROUPS; g++) begin
      for (int unsigned l = 0; l < LANES; l++) active[g][l] = 1'b0;
    end
    for (int unsigned g = 0; g < GROUPS; g++) begin
      count = $fscanf(vectors_fd, "%d", code);
      if (code != 3) $fatal(1, "tb_app: expected a group record, got %0d", code);
      count = $fscanf(vectors_fd, "%d %d %d", group, e_write[g], e_read[g]);
      if (group != g) $fatal(1, "tb_app: group %0d out of order", group);
      for (int unsigned l = 0; l < LANES; l++) begin
        if (LANES * g + l >= Z) continue;
        count = $fscanf(
            vectors_fd,
            "%d %d %h %h %h",
            code,
            lane,
            check_vec[g][l],
            stored_vec[g][l],
            read_vec[g][l]
        );
        if (count != 5 || code != 4 || lane != l) $fatal(1, "tb_app: bad lane record");
        active[g][l] = 1'b1;
      end
    end
    return 1;
  endfunction

  // Write every group through the write path into the memory
  task automatic write_groups(string name);
    int unsigned errors_before = errors;
    int unsigned sent = 0;
    int unsigned written = 0;
    int unsigned lanes_written = 0;
    int unsigned expected_group[$];
    int unsigned ready_group[$];
    vec_t [LANES-1:0] ready_run1[$];
    vec_t [LANES-1:0] ready_run2[$];
    bit second_pending = 1'b0;
    vec_t [LANES-1:0] second_data;
    runs_t second_runs;
    runs_t runs;
    int unsigned group;

    while (written < GROUPS) begin
      // Collect products in request order
      if (wr_out_valid) begin
        if (expected_group.size() == 0) begin
          error($sformatf("%s: unexpected write output", name));
        end else begin
          group = expected_group.pop_front();
          if (wr_out_side != SIDE_W'(group))
            error($sformatf("%s: write side %0d, expected %0d", name, wr_out_side, group));
          ready_group.push_back(group);
          ready_run1.push_back(wr_run1);
          ready_run2.push_back(wr_run2);
        end
      end

      // Issue one write request a cycle
      if (sent < GROUPS) begin
        runs = group_runs(sent);
        wr_valid = 1'b1;
        wr_rot1 = LANE_W'(runs.start1 % LANES);
        wr_rot2 = LANE_W'(runs.start2 % LANES);
        wr_split = (LANE_W + 1)'(runs.split);
        wr_exponent = P'(e_write[sent]);
        wr_side = SIDE_W'(sent);
        for (int unsigned l = 0; l < LANES; l++) begin
          wr_lane[l] = active[sent][l] ? check_vec[sent][l] : garbage();
        end
        expected_group.push_back(sent);
        sent++;
      end else begin
        wr_valid = 1'b0;
        wr_lane  = '0;
      end

      // Write the runs of the oldest product
      app_wr_valid = 1'b0;
      if (second_pending) begin
        app_wr_valid = 1'b1;
        app_wr_start = SYM_W'(second_runs.start2);
        app_wr_count = (LANE_W + 1)'(second_runs.count2);
        app_wr_bank_data = second_data;
        second_pending = 1'b0;
        written++;
      end else if (ready_group.size() != 0) begin
        group = ready_group.pop_front();
        runs = group_runs(group);
        app_wr_valid = 1'b1;
        app_wr_start = SYM_W'(runs.start1);
        app_wr_count = (LANE_W + 1)'(runs.count1);
        app_wr_bank_data = ready_run1.pop_front();
        second_data = ready_run2.pop_front();
        for (int unsigned l = 0; l < LANES; l++) begin
          if (active[group][l]) begin
            image[lane_symbol(group, l)] = stored_vec[group][l];
            lanes_written++;
          end
        end
        if (runs.count2 != 0) begin
          second_pending = 1'b1;
          second_runs = runs;
        end else begin
          written++;
        end
      end
      @(negedge clk);
    end
    app_wr_valid = 1'b0;
    wr_valid = 1'b0;
    @(negedge clk);
    if (wr_out_valid) error($sformatf("%s: write output after the last request", name));
    if (lanes_written != Z)
      error($sformatf("%s: %0d lanes written, expected %0d", name, lanes_written, Z));
    finish_test(name, errors_before);
  endtask

  // Read every group back through the read path and compare
  task automatic read_groups(string name, int unsigned abort_after);
    int unsigned errors_before = errors;
    int unsigned compared_before = compared;
    int unsigned issued = 0;
    int unsigned checked = 0;
    int unsigned op_group[$];
    bit op_second[$];
    int unsigned expected_group[$];
    bit last_valid = 1'b0;
    int unsigned last_group = 0;
    bit last_second = 1'b0;
    vec_t [LANES-1:0] held_run1;
    runs_t runs;
    int unsigned group;
    logic [LANES-1:0] banks;

    // List the memory reads, one or two per group
    for (int unsigned g = 0; g < GROUPS; g++) begin
      runs = group_runs(g);
      op_group.push_back(g);
      op_second.push_back(1'b0);
      if (runs.count2 != 0) begin
        op_group.push_back(g);
        op_second.push_back(1'b1);
      end
    end

    while (checked < GROUPS) begin
      if (wr_out_valid) error($sformatf("%s: write output while reading", name));

      // Compare read products in request order
      if (rd_out_valid) begin
        if (expected_group.size() == 0) begin
          error($sformatf("%s: unexpected read output", name));
        end else begin
          group = expected_group.pop_front();
          if (rd_out_side != SIDE_W'(group))
            error($sformatf("%s: read side %0d, expected %0d", name, rd_out_side, group));
          for (int unsigned l = 0; l < LANES; l++) begin
            if (!active[group][l]) continue;
            compared++;
            if (rd_lane[l] !== read_vec[group][l]) begin
              error($sformatf(
                    "%s: group %0d lane %0d e=%0d read %h, expected %h",
                    name,
                    group,
                    l,
                    e_read[group],
                    rd_lane[l],
                    read_vec[group][l]
                    ));
            end
          end
          checked++;
        end
      end

      // Pass memory data of the last read to the permutation
      rd_valid = 1'b0;
      rd_run1  = '0;
      rd_run2  = '0;
      if (last_valid) begin
        runs = group_runs(last_group);
        banks = last_second ? run_banks(runs.start2, runs.count2) :
            run_banks(runs.start1, runs.count1);
        if (app_rd_bank_valid !== banks) begin
          error($sformatf("%s: bank valid %b, expected %b", name, app_rd_bank_valid, banks));
        end
        if (!last_second && runs.count2 != 0) begin
          held_run1 = app_rd_bank_data;
        end else begin
          rd_valid = 1'b1;
          rd_run1  = last_second ? held_run1 : app_rd_bank_data;
          for (int unsigned b = 0; b < LANES; b++) begin
            rd_run2[b] = last_second ? app_rd_bank_data[b] : garbage();
          end
          rd_rot1 = LANE_W'(runs.start1 % LANES);
          rd_rot2 = LANE_W'(runs.start2 % LANES);
          rd_split = (LANE_W + 1)'(runs.split);
          rd_exponent = P'(e_read[last_group]);
          rd_side = SIDE_W'(last_group);
          expected_group.push_back(last_group);
        end
      end

      // Issue the next memory read
      last_valid   = 1'b0;
      app_rd_valid = 1'b0;
      if (op_group.size() != 0) begin
        last_group = op_group.pop_front();
        last_second = op_second.pop_front();
        last_valid = 1'b1;
        runs = group_runs(last_group);
        app_rd_valid = 1'b1;
        app_rd_start = SYM_W'(last_second ? runs.start2 : runs.start1);
        app_rd_count = (LANE_W + 1)'(last_second ? runs.count2 : runs.count1);
        issued++;
      end

      // Reset in mid-traffic when asked
      if (abort_after != 0 && issued == abort_after) begin
        wr_valid = 1'b1;
        wr_lane  = '0;
        @(negedge clk);
        rst_n = 1'b0;
        idle_inputs();
        for (int unsigned c = 0; c < 3; c++) begin
          @(negedge clk);
          if (rd_out_valid || wr_out_valid || app_rd_bank_valid != '0) begin
            error($sformatf("%s: valid output during reset", name));
          end
        end
        rst_n = 1'b1;
        finish_test(name, errors_before);
        return;
      end
      @(negedge clk);
    end
    rd_valid = 1'b0;
    app_rd_valid = 1'b0;
    @(negedge clk);
    if (rd_out_valid) error($sformatf("%s: read output after the last request", name));
    if (compared - compared_before != Z) begin
      error($sformatf("%s: %0d lanes compared, expected %0d", name, compared - compared_before, Z));
    end
    finish_test(name, errors_before);
  endtask

  // Read and write one word row in the same cycle
  task automatic same_cycle_test();
    int unsigned errors_before = errors;
    int unsigned row = APP_WORDS / 2;
    vec_t [LANES-1:0] old_data;
    vec_t [LANES-1:0] new_data;
    for (int unsigned b = 0; b < LANES; b++) begin
      old_data[b] = image[row*LANES+b];
      new_data[b] = image[row*LANES+(b+1)%LANES];
    end
    app_rd_valid = 1'b1;
    app_rd_start = SYM_W'(row * LANES);
    app_rd_count = (LANE_W + 1)'(LANES);
    app_wr_valid = 1'b1;
    app_wr_start = SYM_W'(row * LANES);
    app_wr_count = (LANE_W + 1)'(LANES);
    app_wr_bank_data = new_data;
    @(negedge clk);
    app_wr_valid = 1'b0;
    if (app_rd_bank_data !== old_data) error("same cycle: read did not return the old word");
    @(negedge clk);
    app_rd_valid = 1'b0;
    if (app_rd_bank_data !== new_data) error("same cycle: next read did not return the new word");
    for (int unsigned b = 0; b < LANES; b++) image[row*LANES+b] = new_data[b];
    finish_test("same-cycle read and write", errors_before);
    @(negedge clk);
  endtask

  // Run the whole test
  initial begin
    string path;
    string name;
    int unsigned rounds;
    rounds = 0;
    $display("tb_app: LANES=%0d NM=%0d GF_PMAX=%0d RD_LAT=%0d WR_LAT=%0d", LANES, NM, PMAX,
             u_perm.RD_LAT, u_perm.WR_LAT);
    if (!$value$plusargs("vectors=%s", path)) $fatal(1, "tb_app: +vectors=FILE missing");
    vectors_fd = $fopen(path, "r");
    if (vectors_fd == 0) $fatal(1, "tb_app: cannot open %s", path);

    rst_n = 1'b0;
    idle_inputs();
    field_p = nbl_pkg::FIELD_W'(nbl_pkg::P_GF16);
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);

    $display("tb_app: fill memory");
    fill_memory();
    check_image("fill");

    // Write and read back every shift of every field
    while (read_round() != 0) begin
      if (field_p != nbl_pkg::FIELD_W'(round_p)) begin
        field_p = nbl_pkg::FIELD_W'(round_p);
        // Give the copy of the field in nbl_perm a cycle to follow
        @(negedge clk);
      end
      name = $sformatf("GF(%0d) shift %0d", 1 << round_p, round_shift);
      write_groups({name, " write"});
      check_image({name, " image"});
      read_groups({name, " read"}, 0);
      rounds++;
      if (round_shift % 16 == 15) begin
        $display("tb_app: GF(%0d) shift %0d done, %0d passed, %0d failed", 1 << round_p,
                 round_shift, passed, failed);
      end
    end
    $fclose(vectors_fd);
    if (rounds == 0) begin
      error("no rounds in the vector file");
      failed++;
    end

    // Directed cases on the last round
    $display("tb_app: directed cases");
    same_cycle_test();
    check_image("image after same-cycle access");
    read_groups("read with reset in mid-traffic", GROUPS / 2);
    read_groups("read in the first cycle after reset", 0);
    write_groups("write after reset");
    check_image("image after reset");
    read_groups("read after reset", 0);

    $display("tb_app: %0d rounds, %0d lane vectors compared, %0d cycles", rounds, compared, cycle);
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "tb_app: failures");
    $finish;
  end

endmodule

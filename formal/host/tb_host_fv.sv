// Random run of the host proof harness

module tb_host_fv #(
    parameter bit FAIR = 1'b1,
    parameter int unsigned PIPES = 1,
    parameter int unsigned JOBS = 4,
    parameter int unsigned CORE_WAIT = 2,
    parameter int unsigned RETIRE_BOUND = 32,
    parameter longint unsigned CYCLES = 200_000,
    parameter longint unsigned WATCHDOG = CYCLES + 1_000
);

  localparam int unsigned RING_W = 3;
  localparam int unsigned WAIT = 2;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = !clk;

  // Free inputs of the harness
  logic fw_go = 1'b0;
  logic [2:0] fw_reg = '0;
  logic [RING_W-1:0] fw_data = '0;
  logic hold_in = 1'b0;
  logic load_busy_in = 1'b0;
  logic [nbl_pkg::SLOTS-1:0] slot_valid_in = '0;
  logic fetch_ready_in = 1'b0;
  logic beat_offer = 1'b0;
  logic [1:0] op_in = '0;
  logic [1:0] slot_in = '0;
  logic [4:0] variant_in = '0;
  logic mark_in = 1'b0;
  logic fetch_done_offer = 1'b0;
  logic fetch_err_in = 1'b0;
  logic cpl_ready_in = 1'b0;
  logic cpl_take_in = 1'b0;
  logic cpl_done_offer = 1'b0;
  logic cpl_err_in = 1'b0;
  logic stage_ready_in = 1'b0;
  logic stage_done_offer = 1'b0;
  logic stage_err_in = 1'b0;
  logic exec_ready_in = 1'b0;
  logic [PIPES-1:0] exec_done_offer = '0;
  logic [PIPES-1:0] exec_max_iter_in = '0;
  logic ret_ready_in = 1'b0;
  logic rows_read_offer = 1'b0;
  logic ret_done_offer = 1'b0;
  logic ret_err_in = 1'b0;
  logic recycle_in = 1'b0;

  nbl_host_fv #(
      .JOBS        (JOBS),
      .PIPES       (PIPES),
      .RING_W      (RING_W),
      .FAIR        (FAIR),
      .WAIT        (WAIT),
      .CORE_WAIT   (CORE_WAIT),
      .RETIRE_BOUND(RETIRE_BOUND)
  ) u_fv (
      .clk             (clk),
      .rst_n           (rst_n),
      .fw_go           (fw_go),
      .fw_reg          (fw_reg),
      .fw_data         (fw_data),
      .hold_in         (hold_in),
      .load_busy_in    (load_busy_in),
      .slot_valid_in   (slot_valid_in),
      .fetch_ready_in  (fetch_ready_in),
      .beat_offer      (beat_offer),
      .op_in           (op_in),
      .slot_in         (slot_in),
      .variant_in      (variant_in),
      .mark_in         (mark_in),
      .fetch_done_offer(fetch_done_offer),
      .fetch_err_in    (fetch_err_in),
      .cpl_ready_in    (cpl_ready_in),
      .cpl_take_in     (cpl_take_in),
      .cpl_done_offer  (cpl_done_offer),
      .cpl_err_in      (cpl_err_in),
      .stage_ready_in  (stage_ready_in),
      .stage_done_offer(stage_done_offer),
      .stage_err_in    (stage_err_in),
      .exec_ready_in   (exec_ready_in),
      .exec_done_offer (exec_done_offer),
      .exec_max_iter_in(exec_max_iter_in),
      .ret_ready_in    (ret_ready_in),
      .rows_read_offer (rows_read_offer),
      .ret_done_offer  (ret_done_offer),
      .ret_err_in      (ret_err_in),
      .recycle_in      (recycle_in)
  );

  function automatic bit chance(int unsigned pct);
    return ($urandom_range(99) < pct);
  endfunction

  // Firmware: mostly submissions and consumption, now and then errors and ring changes
  task automatic pick_firmware();
    int unsigned roll;
    int unsigned size;
    fw_go = 1'b0;
    if (u_fv.fw_state != 2'd0 || !chance(20)) return;
    fw_go = 1'b1;
    roll  = $urandom_range(99);
    size  = (u_fv.sq_size < 16'd2) ? 2 : int'(u_fv.sq_size);
    if (u_fv.sq_size < 16'd2 || u_fv.cq_size < 16'd2) begin
      fw_reg  = u_fv.ctrl_enable ? 3'd0 : (u_fv.sq_size < 16'd2 ? 3'd3 : 3'd6);
      fw_data = u_fv.ctrl_enable ? 3'd0 : RING_W'($urandom_range(7, 2));
    end else if (roll < 35) begin
      fw_reg  = 3'd4;
      fw_data = RING_W'((int'(u_fv.sq_tail) + $urandom_range(size - 1)) % size);
    end else if (roll < 70) begin
      fw_reg  = 3'd7;
      fw_data = RING_W'($urandom);
    end else if (roll < 82) begin
      fw_reg  = 3'd1;
      fw_data = 3'd3;
    end else if (roll < 94) begin
      fw_reg  = 3'd0;
      fw_data = RING_W'(chance(85));
    end else begin
      fw_reg  = 3'($urandom_range(6, 2));
      fw_data = RING_W'($urandom_range(7, 2));
    end
  endtask

  // Count what the properties looked at
  longint unsigned completions = 0;
  longint unsigned pairs = 0;
  longint unsigned fetch_errors = 0;
  longint unsigned cpl_errors = 0;
  longint unsigned wraps = 0;
  longint unsigned full_table = 0;
  longint unsigned peak_retire_wait = 0;
  longint unsigned peak_fetch_wait = 0;
  longint unsigned marked_overtakes = 0;
  longint unsigned reading_dispatches = 0;
  longint unsigned beside_dispatches = 0;

  // Cores that run the first marked job
  logic [PIPES-1:0] first_cores;

  always_comb begin
    for (int unsigned k = 0; k < PIPES; k++) first_cores[k] = (u_fv.core_code[k] == 2'd1);
  end

  // Tell whether core k runs a decode younger than the decode of another running core. Functions
  // read the harness at the sampling edge, where a combinational copy in this module could lag.
  function automatic bit runs_younger(int unsigned k);
    for (int unsigned other = 0; other < PIPES; other++) begin
      if (other != k && u_fv.core_running[k] && u_fv.core_running[other] &&
          u_fv.entry_position[u_fv.u_jobs.core_owner[other]] <
          u_fv.entry_position[u_fv.u_jobs.core_owner[k]])
        return 1'b1;
    end
    return 1'b0;
  endfunction

  // Count both finish orders of two running decodes, and finishes in one cycle
  longint unsigned earlier_first = 0;
  longint unsigned later_first = 0;
  longint unsigned together = 0;

  always @(posedge clk) begin
    if (rst_n) begin
      for (int unsigned k = 0; k < PIPES; k++) begin
        for (int unsigned other = 0; other < PIPES; other++) begin
          if (other != k && u_fv.done_valid[k] && u_fv.core_running[other]) begin
            if (u_fv.done_valid[other]) together++;
            else if (runs_younger(k)) later_first++;
            else earlier_first++;
          end
        end
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n) begin
      if (u_fv.cpl_ok) completions++;
      if (u_fv.cpl_ok && u_fv.record_code == 2'd2) pairs++;
      for (int unsigned k = 0; k < PIPES; k++) begin
        if (u_fv.done_valid[k] && u_fv.core_code[k] == 2'd2 && u_fv.in_exec[1] &&
            !(u_fv.done_valid & first_cores))
          marked_overtakes++;
      end
      if (u_fv.exec_take && u_fv.core_reading[u_fv.exec_core]) reading_dispatches++;
      if (u_fv.exec_take && u_fv.core_empty[u_fv.exec_core] && u_fv.core_reading != '0)
        beside_dispatches++;
      if (u_fv.fetch_done_valid && u_fv.fetch_done_err) fetch_errors++;
      if (u_fv.cpl_done_valid && u_fv.cpl_done_err) cpl_errors++;
      if (u_fv.cpl_ok && u_fv.model_cq_tail + 16'd1 == u_fv.cq_size) wraps++;
      if (32'(u_fv.outstanding) == JOBS) full_table++;
      if (longint'(u_fv.retire_wait) > peak_retire_wait)
        peak_retire_wait = longint'(u_fv.retire_wait);
      if (longint'(u_fv.fetch_wait) > peak_fetch_wait) peak_fetch_wait = longint'(u_fv.fetch_wait);
    end
  end

  // Fail a run whose stimulus has not ended within its cycle budget
  initial begin
    repeat (WATCHDOG) @(posedge clk);
    $display("tb_host_fv: cycle watchdog expired after %0d cycles", WATCHDOG);
    $display("0 passed, 1 failed");
    $fatal(1, "tb_host_fv: cycle watchdog");
  end

  initial begin
    int unsigned error_pct;
    int unsigned speed;
    int unsigned core_speed[PIPES];
    bit race;
    $display(
        "tb_host_fv: %0d cycles of random stimulus on the proof harness, PIPES=%0d JOBS=%0d FAIR=%0d CORE_WAIT=%0d, watchdog at %0d cycles",
        CYCLES, PIPES, JOBS, FAIR, CORE_WAIT, WATCHDOG);
    slot_valid_in = '1;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    for (longint unsigned cycle = 0; cycle < CYCLES; cycle++) begin
      @(negedge clk);

      // Vary the error rate and the speed of every channel in long stretches
      if (cycle % 10000 == 0) begin
        error_pct = $urandom_range(6);
        speed = $urandom_range(90, 20);
        for (int unsigned k = 0; k < PIPES; k++) begin
          core_speed[k] = chance(30) ? 0 : chance(30) ? 100 : $urandom_range(speed / 2, 1);
        end
        race = (!FAIR || CORE_WAIT > WAIT) && (PIPES > 1) && chance(40);
        if (cycle % 20000 == 0)
          $display("tb_host_fv: cycle %0d, %0d completions so far", cycle, completions);
      end
      pick_firmware();
      hold_in = chance(3) ? 1'b1 : (hold_in && chance(80));
      load_busy_in = chance(2);
      if (chance(1)) slot_valid_in[$urandom_range(nbl_pkg::SLOTS-1)] = chance(85);
      fetch_ready_in = chance(speed);
      beat_offer = chance(speed);
      op_in = chance(90) ? 2'($urandom_range(1)) : 2'($urandom);
      slot_in = 2'($urandom);
      variant_in = chance(80) ? 5'b00010 : 5'($urandom);
      mark_in = chance(30);
      fetch_done_offer = chance(speed);
      fetch_err_in = chance(error_pct);
      cpl_ready_in = chance(speed);
      cpl_take_in = chance(speed);
      cpl_done_offer = chance(speed);
      cpl_err_in = chance(error_pct);
      stage_ready_in = chance(speed);
      stage_done_offer = chance(speed / 4);
      stage_err_in = chance(error_pct);
      exec_ready_in = chance(speed);
      for (int unsigned k = 0; k < PIPES; k++) begin
        exec_done_offer[k]  = chance(core_speed[k]);
        exec_max_iter_in[k] = chance(30);
      end
      ret_ready_in = chance(speed);
      rows_read_offer = chance(speed / 2);
      ret_done_offer = chance(speed / 2);

      // Let a younger decode overtake: stage fast, finish the younger decode at once and hold the
      // oldest running one
      if (race) begin
        stage_ready_in = chance(90);
        stage_done_offer = chance(90);
        exec_ready_in = chance(50);
        for (int unsigned k = 0; k < PIPES; k++) begin
          exec_done_offer[k] = runs_younger(k) || chance(10);
        end
        mark_in = chance(80);
        ret_ready_in = chance(90);
        ret_done_offer = chance(90);
      end
      ret_err_in = chance(error_pct);
      recycle_in = chance(50);

      // Reset the harness in mid-traffic now and then
      if (cycle % 50000 == 49999) begin
        rst_n = 1'b0;
        @(negedge clk);
        rst_n = 1'b1;
      end
    end
    $display(
        "tb_host_fv: %0d completions, %0d ordered pairs, %0d fetch errors, %0d completion errors",
        completions, pairs, fetch_errors, cpl_errors);
    $display(
        "tb_host_fv: %0d ring wraps, %0d cycles with a full job table, peak waits %0d retire, %0d fetch",
        wraps, full_table, peak_retire_wait, peak_fetch_wait);
    $display(
        "tb_host_fv: finish order of two running decodes: %0d earlier first, %0d later first, %0d together",
        earlier_first, later_first, together / 2);
    $display("tb_host_fv: %0d marked second decodes finished while the first ran",
             marked_overtakes);
    $display("tb_host_fv: %0d decodes given behind an output read, %0d beside one",
             reading_dispatches, beside_dispatches);

    // Fair channels with cores as fast as the rest never run two decodes at once
    // (fair_one_running), so only the free run and the run with slower cores must show both finish
    // orders with two cores, and only the free run a decode given behind an output read
    if (completions == 0 || pairs == 0 || fetch_errors == 0 || cpl_errors == 0 || wraps == 0 ||
        full_table == 0 || (PIPES > 1 && beside_dispatches == 0) ||
        ((!FAIR || PIPES == 1) && reading_dispatches == 0) ||
        ((!FAIR || CORE_WAIT > WAIT) && PIPES > 1 &&
         (earlier_first == 0 || later_first == 0 || marked_overtakes == 0))) begin
      $display("tb_host_fv: stimulus did not reach the properties");
      $display("0 passed, 1 failed");
      $fatal(1, "tb_host_fv: vacuous run");
    end
    $display("%0d passed, 0 failed", completions);
    $finish;
  end

endmodule

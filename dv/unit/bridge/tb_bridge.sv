// =============================================================================
// tb_bridge.sv : register bridge testbench
// =============================================================================

`timescale 1ns / 1ps

module tb_bridge;
  import oq_pkg::*;

  // ---------------------------------------------------------------------------
  // Settings
  // ---------------------------------------------------------------------------

  localparam real BX_PERIOD = 25.0;
  localparam real PER_PERIOD = 2.604;
  localparam int DELIVERY_BOUND = 60;
  localparam int DROP_BOUND = 8;
  localparam int SYNC_STAGES = 2;
  localparam int EPISODES = 400;
  localparam int WATCHDOG = 400000;

  localparam oq_per_cfg_t CFG_RESET = '{
      fine_time: 1'b0,
      trigger_mode: 1'b0,
      lanes: LANES_RESET,
      age_limit: AGE_LIMIT_RESET,
      trigger_latency: LATENCY_RESET,
      trigger_window: WINDOW_RESET
  };

  // ---------------------------------------------------------------------------
  // Clocks, resets and DUT
  // ---------------------------------------------------------------------------

  logic        bx_clk;
  logic        bx_rst_n;
  logic        per_clk;
  logic        per_rst_n;
  oq_per_cfg_t cfg;
  logic        bx_per_ready;
  oq_per_cfg_t per_cfg;
  logic        per_cfg_valid;
  logic        bx_upset;
  logic        per_upset;
  real         per_half;

  initial begin
    bx_clk = 1'b0;
    forever #(BX_PERIOD / 2) bx_clk = ~bx_clk;
  end

  // The periphery period and phase move a little with the seed
  initial begin
    per_clk  = 1'b0;
    per_half = PER_PERIOD / 2 * (1.0 + real'($urandom_range(0, 200)) / 10000.0);
    #(real'($urandom_range(0, 2600)) / 1000.0);
    forever #(per_half) per_clk = ~per_clk;
  end

  oq_bridge u_dut (
      .i_bx_clk       (bx_clk),
      .i_bx_rst_n     (bx_rst_n),
      .i_cfg          (cfg),
      .o_bx_per_ready (bx_per_ready),
      .o_bx_upset     (bx_upset),
      .i_per_clk      (per_clk),
      .i_per_rst_n    (per_rst_n),
      .o_per_cfg      (per_cfg),
      .o_per_cfg_valid(per_cfg_valid),
      .o_per_upset    (per_upset)
  );

  // A twin without upsets takes the same inputs, and every output of the
  // design must match it once both sides have been reset
  logic        twin_bx_per_ready;
  logic        twin_bx_upset;
  oq_per_cfg_t twin_per_cfg;
  logic        twin_per_cfg_valid;
  logic        twin_per_upset;

  oq_bridge u_twin (
      .i_bx_clk       (bx_clk),
      .i_bx_rst_n     (bx_rst_n),
      .i_cfg          (cfg),
      .o_bx_per_ready (twin_bx_per_ready),
      .o_bx_upset     (twin_bx_upset),
      .i_per_clk      (per_clk),
      .i_per_rst_n    (per_rst_n),
      .o_per_cfg      (twin_per_cfg),
      .o_per_cfg_valid(twin_per_cfg_valid),
      .o_per_upset    (twin_per_upset)
  );

  // ---------------------------------------------------------------------------
  // Error accounting and watchdog
  // ---------------------------------------------------------------------------

  int errors;
  int bx_cycles;

  task automatic fail(string message);
    errors++;
    $error("%s", message);
  endtask

  always @(posedge bx_clk) begin
    bx_cycles++;
    if (bx_cycles > WATCHDOG) begin
      $display("TEST FAILED: watchdog after %0d bx cycles", bx_cycles);
      $fatal(1, "watchdog");
    end
  end

  // ---------------------------------------------------------------------------
  // Image history
  // ---------------------------------------------------------------------------

  // Every value the register file offers gets a generation number in order
  oq_per_cfg_t history      [$];
  int          applied_gen;
  int          bx_reset_gen;

  task automatic offer(oq_per_cfg_t value);
    cfg = value;
    history.push_back(value);
  endtask

  function automatic int find_image(oq_per_cfg_t value, int from);
    for (int gen = from; gen < history.size(); gen++) begin
      if (history[gen] == value) begin
        return gen;
      end
    end
    return -1;
  endfunction

  // ---------------------------------------------------------------------------
  // Periphery side checks
  // ---------------------------------------------------------------------------

  bit          per_in_reset_prev;
  bit          invalid_since_per_reset;
  oq_per_cfg_t per_cfg_prev;
  bit          per_valid_prev;
  int          images_applied;
  int          valid_rises;

  // Outputs are random until the first reset edge
  bit          per_started;

  always @(posedge per_clk) begin
    per_started = per_started || per_in_reset_prev;
    if (!per_started) begin
      per_cfg_prev = per_cfg;
    end else if (per_in_reset_prev) begin
      if (per_cfg_valid !== 1'b0 || per_cfg !== CFG_RESET) begin
        fail("periphery image not at reset values after its reset");
      end
      invalid_since_per_reset = 1'b1;
    end else begin
      if (per_cfg_valid === 1'b1) begin
        invalid_since_per_reset = 1'b0;
      end
      if (invalid_since_per_reset && per_cfg !== CFG_RESET) begin
        fail("periphery image changed before the first complete image");
      end
      if (!per_cfg_valid && per_cfg !== per_cfg_prev) begin
        fail("periphery image changed while not valid");
      end

      // A new image must be one the register file offered, in order, and not
      // older than the last bx reset once it becomes valid
      if (per_cfg !== per_cfg_prev || (per_cfg_valid && !per_valid_prev)) begin
        int from;
        int gen;
        from = applied_gen;
        if (per_cfg_valid && !per_valid_prev && bx_reset_gen > from) begin
          from = bx_reset_gen;
        end
        gen = find_image(per_cfg, from);
        if (gen < 0) begin
          fail($sformatf(
               "periphery image %h was never offered from generation %0d on", per_cfg, from));
        end else begin
          applied_gen = gen;
        end
        images_applied += int'(per_cfg !== per_cfg_prev);
        valid_rises += int'(per_cfg_valid && !per_valid_prev);
      end
    end
    per_cfg_prev      = per_cfg;
    per_valid_prev    = per_cfg_valid;
    per_in_reset_prev = !per_rst_n;
  end

  // ---------------------------------------------------------------------------
  // bx side checks
  // ---------------------------------------------------------------------------

  bit bx_in_reset_prev;
  int since_bx_reset;
  bit drop_pending;

  bit bx_started;

  // Periphery image flag as sampled at the last bx edges, newest first
  bit per_valid_at_bx[SYNC_STAGES];

  // After a bx reset the flag must be seen low, then high for the new image
  bit old_image_gone;
  bit new_image_seen;

  always @(posedge bx_clk) begin
    bx_started = bx_started || bx_in_reset_prev;
    if (bx_in_reset_prev && bx_per_ready !== 1'b0) begin
      fail("o_bx_per_ready set right after a bx reset");
    end

    // The flag is the periphery's own, delayed by the synchronizer alone
    if (bx_started && bx_per_ready === 1'b1 && !per_valid_at_bx[SYNC_STAGES-1]) begin
      fail($sformatf(
           "o_bx_per_ready set with no periphery image %0d bx edges before", SYNC_STAGES));
    end
    if (bx_started && bx_per_ready === 1'b1 && !new_image_seen) begin
      fail("o_bx_per_ready set before the first image after a bx reset");
    end

    for (int i = SYNC_STAGES - 1; i > 0; i--) begin
      per_valid_at_bx[i] = per_valid_at_bx[i-1];
    end
    per_valid_at_bx[0] = (per_cfg_valid === 1'b1);
    if (!bx_rst_n) begin
      old_image_gone = 1'b0;
      new_image_seen = 1'b0;
    end else if (!per_valid_at_bx[0]) begin
      old_image_gone = 1'b1;
    end else if (old_image_gone) begin
      new_image_seen = 1'b1;
    end

    // The periphery must drop its valid flag soon after every bx reset
    if (!bx_rst_n) begin
      since_bx_reset = 0;
      drop_pending   = 1'b1;
    end else begin
      since_bx_reset++;
    end
    if (drop_pending && per_cfg_valid === 1'b0) begin
      drop_pending = 1'b0;
    end
    if (drop_pending && since_bx_reset > DROP_BOUND && per_rst_n) begin
      fail("periphery still valid long after a bx reset");
      drop_pending = 1'b0;
    end
    bx_in_reset_prev = !bx_rst_n;
  end

  // ---------------------------------------------------------------------------
  // Stimulus
  // ---------------------------------------------------------------------------

  function automatic oq_per_cfg_t random_cfg();
    return oq_per_cfg_t'({$urandom(), $urandom()});
  endfunction

  // The register file returns to its reset values with the bx reset
  task automatic bx_reset(int length, bit early_change = 1'b1);
    @(negedge bx_clk);
    bx_rst_n = 1'b0;
    offer(CFG_RESET);
    bx_reset_gen = history.size() - 1;
    repeat (length) @(negedge bx_clk);
    bx_rst_n = 1'b1;

    // Sometimes a register change in the first cycle after the reset
    if (early_change && $urandom_range(0, 1) == 1) begin
      @(posedge bx_clk);
      #1;
      offer(random_cfg());
    end
  endtask

  task automatic per_reset(int length);
    @(negedge per_clk);
    per_rst_n = 1'b0;
    repeat (length) @(negedge per_clk);
    per_rst_n = 1'b1;
  endtask

  function automatic int reset_length();
    case ($urandom_range(
        0, 3
    ))
      0, 1:    return 1;
      2:       return $urandom_range(2, 5);
      default: return $urandom_range(6, 60);
    endcase
  endfunction

  task automatic change_cfg(int count, int gap);
    repeat (count) begin
      @(negedge bx_clk);
      if (bx_rst_n) begin
        offer(random_cfg());
      end
      repeat (gap) @(negedge bx_clk);
    end
  endtask

  // Waits until a transfer is in flight, then a little more
  task automatic wait_mid_transfer();
    int guard;
    guard = 0;
    while (u_dut.bx_req !== 1'b1 && guard < 200) begin
      @(posedge per_clk);
      guard++;
    end
    repeat ($urandom_range(0, 12)) @(posedge per_clk);
  endtask

  int convergence_checks;

  task automatic check_converged(string where);
    repeat (DELIVERY_BOUND) @(negedge bx_clk);
    convergence_checks++;
    if (per_cfg_valid !== 1'b1 || per_cfg !== cfg) begin
      fail($sformatf(
           "%s: periphery holds %h valid %0b, register file %h", where, per_cfg, per_cfg_valid, cfg
           ));
    end
    if (bx_per_ready !== 1'b1) begin
      fail($sformatf("%s: o_bx_per_ready low after delivery", where));
    end
  endtask

  // A change in the first bx cycle after an image completes
  task automatic change_after_image();
    change_cfg(1, 0);
    @(posedge per_cfg_valid or posedge u_dut.per_apply);
    @(negedge bx_clk);
    offer(random_cfg());
    check_converged("change after image");
  endtask

  // FINE_TIME changed alone must reach the periphery, and the image sent
  // again after a reset of either domain must carry the register file's value
  int fine_time_checks[2];

  function automatic oq_per_cfg_t with_fine_time(oq_per_cfg_t value, logic fine_time);
    value.fine_time = fine_time;
    return value;
  endfunction

  task automatic check_fine_time(logic expected, string where);
    check_converged(where);
    if (per_cfg.fine_time !== expected) begin
      fail($sformatf("%s: periphery FINE_TIME %b, expected %b", where, per_cfg.fine_time, expected));
    end
    fine_time_checks[expected]++;
  endtask

  task automatic set_fine_time(logic value);
    @(negedge bx_clk);
    offer(with_fine_time(cfg, value));
  endtask

  task automatic fine_time_episode();
    set_fine_time(!cfg.fine_time);
    check_fine_time(cfg.fine_time, "FINE_TIME changed alone");
    set_fine_time(!cfg.fine_time);
    check_fine_time(cfg.fine_time, "FINE_TIME changed back");

    set_fine_time(1'b1);
    check_fine_time(1'b1, "FINE_TIME set");
    per_reset(reset_length());
    check_fine_time(1'b1, "FINE_TIME after a periphery reset");

    bx_reset(reset_length(), 1'b0);
    check_fine_time(1'b0, "FINE_TIME after a bx reset");
    set_fine_time(1'b1);
    check_fine_time(1'b1, "FINE_TIME set after a bx reset");

    fork
      bx_reset(reset_length(), 1'b0);
      per_reset(reset_length());
    join
    check_fine_time(1'b0, "FINE_TIME after both resets");
  endtask

  // One copy of a triplicated register flipped until the next edge of its
  // clock, which must leave every output unchanged and give one cycle of
  // the upset flag of its side. The registers are drawn in this order, each
  // with its own copy.
  localparam int TARGETS = 5;
  localparam string TARGET_NAME[TARGETS] = '{
      "u_bx_state",
      "u_per_state",
      "u_per_cfg",
      "u_bx_snapshot",
      "u_per_shadow"
  };
  localparam int TARGET_COPY[TARGETS] = '{1, 0, 2, 0, 1};
  localparam bit TARGET_BX[TARGETS] = '{1'b1, 1'b0, 1'b0, 1'b1, 1'b0};

  int target_index[TARGETS];

  oq_upset_check #(
      .FLAG("o_bx_upset")
  ) u_bx_upsets (
      .i_clk       (bx_clk),
      .i_check     (bx_started && bx_rst_n),
      .i_on        (1'b1),
      .i_upset     (bx_upset),
      .i_twin_upset(twin_bx_upset),
      .i_running   (1'b0),
      .i_allowed   (1'b0),
      .i_phase     (1'b0)
  );

  oq_upset_check #(
      .FLAG("o_per_upset")
  ) u_per_upsets (
      .i_clk       (per_clk),
      .i_check     (per_started && per_rst_n),
      .i_on        (1'b1),
      .i_upset     (per_upset),
      .i_twin_upset(twin_per_upset),
      .i_running   (1'b0),
      .i_allowed   (1'b0),
      .i_phase     (1'b0)
  );

  function automatic void find_targets();
    string path;
    for (int target = 0; target < TARGETS; target++) begin
      path = {"tb_bridge.u_dut.", TARGET_NAME[target], "."};
      target_index[target] = -1;
      if (u_bx_upsets.find(path, TARGET_NAME[target]) != 0) begin
        target_index[target] = u_bx_upsets.found[0];
      end
    end
  endfunction

  task automatic inject_upset();
    int target;
    target = $urandom_range(0, TARGETS - 1);
    if (TARGET_BX[target]) begin
      @(negedge bx_clk);
      u_bx_upsets.flip(target_index[target], TARGET_COPY[target]);
    end else begin
      @(negedge per_clk);
      u_per_upsets.flip(target_index[target], TARGET_COPY[target]);
    end

    // The flag is counted before a reset of a later episode can clear it
    repeat (3) @(posedge bx_clk);
  endtask

  always @(posedge bx_clk) begin
    if (bx_started && bx_rst_n && bx_per_ready !== twin_bx_per_ready)
      fail("o_bx_per_ready differs from the twin");
  end

  always @(posedge per_clk) begin
    if (per_started && per_rst_n && (per_cfg !== twin_per_cfg || per_cfg_valid !== twin_per_cfg_valid))
      fail("periphery image differs from the twin");
  end

  task automatic episode();
    case ($urandom_range(
        0, 10
    ))
      9: begin
        fork
          change_cfg($urandom_range(1, 5), $urandom_range(0, 8));
          repeat ($urandom_range(
              1, 4
          )) begin
            repeat ($urandom_range(0, 20)) @(negedge bx_clk);
            inject_upset();
          end
        join
      end
      0: change_cfg($urandom_range(1, 30), 0);
      1: change_cfg($urandom_range(1, 10), $urandom_range(1, 20));
      2: bx_reset(reset_length());
      3: per_reset(reset_length());
      4: begin
        change_cfg(1, 0);
        wait_mid_transfer();
        bx_reset(reset_length());
      end
      5: begin
        change_cfg(1, 0);
        wait_mid_transfer();
        per_reset(reset_length());
      end
      6: begin
        fork
          bx_reset(reset_length());
          per_reset(reset_length());
        join
      end
      7: change_after_image();
      default: begin
        change_cfg($urandom_range(0, 3), $urandom_range(0, 5));
        check_converged("quiet period");
      end
    endcase
  endtask

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------

  initial begin
    int upsets_injected;

    errors                  = 0;
    bx_cycles               = 0;
    applied_gen             = 0;
    bx_reset_gen            = 0;
    invalid_since_per_reset = 1'b1;
    per_cfg_prev            = CFG_RESET;
    per_valid_prev          = 1'b0;
    bx_rst_n                = 1'b0;
    per_rst_n               = 1'b0;
    history.delete();
    offer(CFG_RESET);
    u_bx_upsets.start("tb_bridge");
    u_per_upsets.start("tb_bridge");

    fork
      begin
        repeat ($urandom_range(1, 4)) @(negedge bx_clk);
        bx_rst_n = 1'b1;
      end
      begin
        repeat ($urandom_range(1, 40)) @(negedge per_clk);
        per_rst_n = 1'b1;
      end
    join
    find_targets();
    check_converged("after power-up");
    fine_time_episode();

    for (int i = 0; i < EPISODES; i++) begin
      episode();
      if (i % 100 == 50) begin
        fine_time_episode();
      end
    end
    check_converged("end");

    upsets_injected = u_bx_upsets.injected + u_per_upsets.injected;
    $display("images applied %0d, valid rises %0d, convergence checks %0d, upsets %0d",
             images_applied, valid_rises, convergence_checks, upsets_injected);
    $display("FINE_TIME checks with the bit clear %0d, set %0d", fine_time_checks[0],
             fine_time_checks[1]);
    u_bx_upsets.report(0);
    u_per_upsets.report(0);
    if (images_applied < EPISODES / 4 || valid_rises < EPISODES / 10 || upsets_injected == 0) begin
      fail("too few images delivered");
    end
    if (fine_time_checks[0] == 0 || fine_time_checks[1] == 0) begin
      fail("FINE_TIME not checked both ways");
    end
    errors += u_bx_upsets.errors + u_per_upsets.errors;
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED: %0d mismatches", errors);
    end
    $finish;
  end

endmodule

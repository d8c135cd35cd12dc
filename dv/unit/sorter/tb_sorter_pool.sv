// =============================================================================
// tb_sorter_pool.sv : free address pool recycling testbench
// =============================================================================

module tb_sorter_pool;

  // ---------------------------------------------------------------------------
  // Configuration
  // ---------------------------------------------------------------------------

  localparam int BANK_DEPTH = 64;
  localparam int INDEX_W = $clog2(BANK_DEPTH);
  localparam int RUN_CYCLES = 40000;
  localparam int PHASE_CYCLES = 400;
  localparam int FLUSH_CYCLE = RUN_CYCLES / 2;
  localparam int STUCK_LIMIT = 16;
  localparam int WATCHDOG_CYCLES = RUN_CYCLES + 40 * BANK_DEPTH + 200;

  logic               clk;
  logic               rst_n;
  logic               flush;
  logic               available;
  logic [INDEX_W-1:0] index;
  logic               pop;
  logic               push;
  logic [INDEX_W-1:0] push_index;
  logic               corrected;
  logic               uncorrectable;
  logic               mismatch;

  oq_sorter_pool #(
      .BANK_DEPTH  (BANK_DEPTH),
      .READ_LATENCY(2)
  ) dut (
      .i_clk          (clk),
      .i_rst_n        (rst_n),
      .i_ram_rst_n    (rst_n),
      .i_flush        (flush),
      .o_available    (available),
      .o_index        (index),
      .i_pop          (pop),
      .i_push         (push),
      .i_push_index   (push_index),
      .o_corrected    (corrected),
      .o_uncorrectable(uncorrectable),
      .o_mismatch     (mismatch)
  );

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  // ---------------------------------------------------------------------------
  // Reference model
  // ---------------------------------------------------------------------------

  bit allocated         [BANK_DEPTH];
  int in_use            [         $];
  int errors;
  int cycle;
  int handed_out;
  int since_flush;
  int recycled;
  int coincident;
  int staged_coincident;
  int flushes;
  int stuck;

  function automatic int free_count();
    return BANK_DEPTH - in_use.size();
  endfunction

  task automatic fail(string text);
    $error("tb_sorter_pool: %s", text);
    errors++;
  endtask

  // Hand-out checks at the clock edge
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (rst_n && flush) begin
      foreach (allocated[i]) allocated[i] = 1'b0;
      in_use.delete();
      since_flush = 0;
      flushes++;
    end else if (rst_n) begin
      if (available && free_count() == 0) begin
        fail("index offered while every index is in use");
      end
      if (!available && free_count() > 0) begin
        stuck++;
        if (stuck == STUCK_LIMIT) begin
          fail($sformatf("%0d free indices held back for %0d cycles", free_count(), stuck));
        end
      end else begin
        stuck = 0;
      end

      if (pop) begin
        if (!available) begin
          fail("pop while no index is available");
        end else if (allocated[int'(index)]) begin
          fail($sformatf("index %0d handed out while still in use", index));
        end else begin
          allocated[int'(index)] = 1'b1;
          in_use.push_back(int'(index));
          handed_out++;
          since_flush++;
          if (since_flush > BANK_DEPTH) begin
            recycled++;
          end
        end
        if (push) begin
          coincident++;
          if (dut.pop_in) begin
            staged_coincident++;
          end
        end
      end

      if (corrected || uncorrectable || mismatch) begin
        fail("upset reported without a fault");
      end
    end
  end

  always @(posedge clk) begin
    if (cycle > WATCHDOG_CYCLES) begin
      $display("TEST FAILED: watchdog at cycle %0d", cycle);
      $fatal(1, "tb_sorter_pool: watchdog");
    end
  end

  // ---------------------------------------------------------------------------
  // Driver
  // ---------------------------------------------------------------------------

  // Return one index in use, picked at random, at the falling edge
  task automatic drive_push();
    int position;
    position                    = $urandom_range(0, in_use.size() - 1);
    push                        = 1'b1;
    push_index                  = INDEX_W'(in_use[position]);
    allocated[in_use[position]] = 1'b0;
    in_use.delete(position);
  endtask

  // Free level that the traffic leans towards. Most phases keep fewer than
  // four indices free, so freed indices are handed out again from the push
  // staging while more are pushed in the same cycle.
  function automatic int pick_target();
    int choice;
    choice = $urandom_range(0, 9);
    if (choice < 6) return $urandom_range(0, 3);
    if (choice < 8) return $urandom_range(4, 16);
    return $urandom_range(BANK_DEPTH / 4, BANK_DEPTH);
  endfunction

  initial begin
    int target;
    int pop_percent;
    int push_percent;
    int wait_cycles;

    errors            = 0;
    cycle             = 0;
    handed_out        = 0;
    since_flush       = 0;
    recycled          = 0;
    coincident        = 0;
    staged_coincident = 0;
    flushes           = 0;
    stuck             = 0;
    flush             = 1'b0;
    pop               = 1'b0;
    push              = 1'b0;
    push_index        = '0;

    rst_n             = 1'b0;
    repeat (4) @(posedge clk);
    @(negedge clk);
    rst_n  = 1'b1;

    // Random traffic around a moving free level
    target = pick_target();
    for (int step = 0; step < RUN_CYCLES; step++) begin
      @(negedge clk);
      pop   = 1'b0;
      push  = 1'b0;
      flush = 1'b0;
      if (step % PHASE_CYCLES == 0) begin
        target = pick_target();
      end

      if (step == FLUSH_CYCLE) begin
        flush = 1'b1;
        continue;
      end

      if (free_count() > target) begin
        pop_percent  = 90;
        push_percent = 50;
      end else begin
        pop_percent  = 50;
        push_percent = 90;
      end
      if (available && ($urandom_range(0, 99) < pop_percent)) begin
        pop = 1'b1;
      end
      if (in_use.size() > 0 && ($urandom_range(0, 99) < push_percent)) begin
        drive_push();
      end
    end

    // Every index returned
    while (in_use.size() > 0) begin
      @(negedge clk);
      pop = 1'b0;
      drive_push();
    end
    @(negedge clk);
    push = 1'b0;

    // Every index handed out once more, then nothing left
    wait_cycles = 0;
    while (in_use.size() < BANK_DEPTH && wait_cycles < 20 * BANK_DEPTH) begin
      pop = available;
      @(negedge clk);
      wait_cycles++;
    end
    pop = 1'b0;
    if (in_use.size() != BANK_DEPTH) begin
      fail($sformatf("%0d of %0d indices came back", in_use.size(), BANK_DEPTH));
    end
    repeat (2 * STUCK_LIMIT) @(negedge clk);

    // Scenario reached
    if (recycled < 20 * BANK_DEPTH) begin
      fail($sformatf("only %0d recycled indices handed out", recycled));
    end
    if (staged_coincident < 200) begin
      fail($sformatf("only %0d pushes while the push staging handed out an index", staged_coincident
           ));
    end
    if (flushes != 1) begin
      fail($sformatf("%0d flushes", flushes));
    end

    $display("tb_sorter_pool: %0d entries, %0d handed out, %0d recycled", BANK_DEPTH, handed_out,
             recycled);
    $display("tb_sorter_pool: %0d pushes with a pop, %0d of them from the push staging",
             coincident, staged_coincident);
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED: %0d errors", errors);
      $fatal(1, "tb_sorter_pool: failed");
    end
    $finish;
  end

endmodule

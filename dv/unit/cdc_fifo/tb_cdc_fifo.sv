// =============================================================================
// tb_cdc_fifo.sv : dual-clock FIFO unit testbench
// =============================================================================

`timescale 1ps / 1ps

module tb_cdc_fifo;

  localparam int WIDTH         = 16;
  localparam int DEPTH         = 8;
  localparam int PTR_W         = $clog2(DEPTH) + 1;
  localparam int CLOSE_LATENCY = 4;
  localparam int WATCHDOG      = 400_000;

  // The read side drains the FIFO at a write reset
`ifdef CDC_FIFO_DRAIN
  localparam bit DRAIN = 1'b1;
`else
  localparam bit DRAIN = 1'b0;
`endif

  // ---------------------------------------------------------------------------
  // Clocks
  // ---------------------------------------------------------------------------

  logic wr_clk = 1'b0;
  logic rd_clk = 1'b0;
  int   wr_half = 12_500;
  int   rd_half = 1_302;
  int   jitter  = 0;

  always begin
    #(wr_half + ((jitter > 0) ? int'($urandom_range(jitter)) : 0));
    wr_clk = ~wr_clk;
  end

  always begin
    #(rd_half + ((jitter > 0) ? int'($urandom_range(jitter)) : 0));
    rd_clk = ~rd_clk;
  end

  // ---------------------------------------------------------------------------
  // Device under test
  // ---------------------------------------------------------------------------

  logic             wr_rst_n;
  logic             wr_valid;
  logic [WIDTH-1:0] wr_data;
  logic             wr_ready;
  logic             wr_open;
  logic             wr_restart;
  logic             wr_mismatch;
  logic             rd_rst_n;
  logic             rd_valid;
  logic [WIDTH-1:0] rd_data;
  logic             rd_ready;
  logic             rd_open;
  logic             rd_mismatch;

  oq_cdc_fifo #(
    .WIDTH               (WIDTH),
    .DEPTH               (DEPTH),
    .DRAIN_AT_WRITE_RESET(DRAIN)
  ) u_dut (
    .i_wr_clk     (wr_clk),
    .i_wr_rst_n   (wr_rst_n),
    .i_wr_valid   (wr_valid),
    .i_wr_data    (wr_data),
    .o_wr_ready   (wr_ready),
    .o_wr_open    (wr_open),
    .o_wr_restart (wr_restart),
    .o_wr_mismatch(wr_mismatch),
    .i_rd_clk     (rd_clk),
    .i_rd_rst_n   (rd_rst_n),
    .o_rd_valid   (rd_valid),
    .o_rd_data    (rd_data),
    .i_rd_ready   (rd_ready),
    .o_rd_open    (rd_open),
    .o_rd_mismatch(rd_mismatch)
  );

  // ---------------------------------------------------------------------------
  // Scoreboard
  // ---------------------------------------------------------------------------

  typedef struct {
    int seq;
    int epoch;
  } entry_t;

  entry_t queue[$];
  int     errors        = 0;
  int     next_seq      = 0;
  int     epoch         = 0;
  int     delivered     = 0;
  int     flushed_seen  = 0;
  int     flushed_model = 0;
  int     mismatches    = 0;
  int     restarts      = 0;
  bit     check_flush   = 1'b1;
  bit     upsets_armed  = 1'b0;
  int     wr_load       = 60;
  int     rd_load       = 60;
  bit     wr_quiet      = 1'b0;

  // Seen from the write side, the count of a restart covers entries not yet
  // read. A reset of the write side itself clears that count, so those
  // restarts are checked for order only.
  function automatic int pending_in_epoch();
    int count;
    count = 0;
    foreach (queue[i]) begin
      if (queue[i].epoch == epoch) count++;
    end
    return count;
  endfunction

  task automatic fail(string message);
    errors++;
    $error("%s", message);
  endtask

  // Write driver
  always @(posedge wr_clk) begin
    if (wr_valid && wr_ready) begin
      queue.push_back('{seq: next_seq, epoch: epoch});
      next_seq++;
    end
    if (wr_restart) begin
      restarts++;
      if (check_flush && wr_rst_n) begin
        if (int'(u_dut.wr_flushed) != pending_in_epoch()) begin
          fail($sformatf("restart flushed %0d entries, model holds %0d unread",
                         u_dut.wr_flushed, pending_in_epoch()));
        end
        flushed_seen += int'(u_dut.wr_flushed);
      end
      epoch++;
    end
    wr_data <= WIDTH'(next_seq);
    if (wr_valid && !wr_ready) begin
      wr_valid <= 1'b1;
    end else begin
      wr_valid <= !wr_quiet && (int'($urandom_range(99)) < wr_load);
    end
  end

  // Read checker
  always @(posedge rd_clk) begin
    if (rd_valid && rd_ready) begin
      while (queue.size() > 0 && queue[0].epoch < epoch && int'(rd_data) != queue[0].seq) begin
        void'(queue.pop_front());
        flushed_model++;
      end
      if (queue.size() == 0) begin
        fail($sformatf("read %0d with nothing outstanding", rd_data));
      end else if (int'(rd_data) != queue[0].seq) begin
        fail($sformatf("read %0d, expected %0d", rd_data, queue[0].seq));
        void'(queue.pop_front());
      end else begin
        void'(queue.pop_front());
        delivered++;
      end
    end
    rd_ready <= (int'($urandom_range(99)) < rd_load);
  end

  // Upset indications
  always @(posedge wr_clk) if (wr_rst_n && wr_mismatch) mismatches++;
  always @(posedge rd_clk) if (rd_rst_n && rd_mismatch) mismatches++;

  // ---------------------------------------------------------------------------
  // Closed ports around a reset
  // ---------------------------------------------------------------------------

  // Once the reset has been taken, the far side must close within
  // CLOSE_LATENCY of its own cycles and accept nothing until the reset ends. It may reopen when its own
  // side of the handshake is over. A draining read side looks at its last
  // entry for two more cycles before it answers.
  int wr_cycle    = 0;
  int rd_cycle    = 0;
  int wr_deadline = -1;
  int rd_deadline = -1;
  bit wr_in_reset = 1'b1;
  bit rd_in_reset = 1'b1;

  always @(posedge wr_clk) begin
    wr_cycle++;
    if (wr_cycle > WATCHDOG) begin
      $display("TEST FAILED: watchdog expired");
      $fatal(1, "cycle watchdog");
    end
    if (!wr_rst_n && wr_valid && wr_ready) fail("write accepted during the write reset");
    wr_in_reset = !wr_rst_n;
    if (rd_in_reset) begin
      if (wr_deadline < 0) wr_deadline = wr_cycle + CLOSE_LATENCY;
      if (wr_cycle >= wr_deadline && wr_open) fail("write side open during a read reset");
    end else begin
      wr_deadline = -1;
    end
  end

  always @(posedge rd_clk) begin
    rd_cycle++;
    if (!rd_rst_n && rd_valid) fail("read data offered during the read reset");
    rd_in_reset = !rd_rst_n;
    if (wr_in_reset) begin
      if (rd_deadline < 0 || (DRAIN && rd_valid)) begin
        rd_deadline = rd_cycle + CLOSE_LATENCY + (DRAIN ? 2 : 0);
      end
      if (rd_cycle >= rd_deadline && rd_open) fail("read side open during a write reset");
    end else begin
      rd_deadline = -1;
    end
  end

  // ---------------------------------------------------------------------------
  // Sequences
  // ---------------------------------------------------------------------------

  task automatic wr_reset(int cycles);
    @(negedge wr_clk);
    wr_rst_n = 1'b0;
    repeat (cycles) @(negedge wr_clk);
    wr_rst_n = 1'b1;
  endtask

  task automatic rd_reset(int cycles);
    @(negedge rd_clk);
    rd_rst_n = 1'b0;
    repeat (cycles) @(negedge rd_clk);
    rd_rst_n = 1'b1;
  endtask

  task automatic wait_open();
    int guard;
    guard = 0;
    while (!(wr_open && rd_open)) begin
      if (DRAIN) rd_load = 100;
      @(posedge wr_clk);
      guard++;
      if (guard > (DRAIN ? 200 + 40 * DEPTH * rd_half / wr_half : 200)) begin
        fail("ports did not reopen after a reset");
        return;
      end
    end
  endtask

  task automatic drain();
    wr_quiet = 1'b1;
    rd_load  = 100;
    repeat (DEPTH * 4 + 8) @(posedge wr_clk);
    repeat (DEPTH * 4 + 8) @(posedge rd_clk);
    foreach (queue[i]) begin
      if (queue[i].epoch == epoch) begin
        fail($sformatf("entry %0d written after the last restart was never read",
                       queue[i].seq));
      end
    end
    flushed_model += queue.size();
    queue.delete();
    wr_quiet = 1'b0;
  endtask

  task automatic traffic(int cycles);
    repeat (cycles) begin
      @(posedge wr_clk);
      if ($urandom_range(63) == 0) begin
        wr_load = int'($urandom_range(100));
        rd_load = int'($urandom_range(100));
      end
    end
  endtask

  logic [PTR_W-1:0] upset_value;
  logic             upset_flag;
  logic [5:0]       upset_state;

  // One copy of the pointer, the request, the echo or the handshake state,
  // held for part of one cycle and then released
  task automatic upset(bit write_side);
    int count_start;
    int target;
    count_start = mismatches;
    target      = int'($urandom_range(5));
    if (write_side) begin
      @(posedge wr_clk);
      #1;
      case (target)
        0: begin
          upset_flag = !u_dut.u_core.u_write.u_req.copy0_r;
          force u_dut.u_core.u_write.u_req.copy0_r = upset_flag;
        end
        1: begin
          upset_flag = !u_dut.u_core.u_write.u_ack.copy2_r;
          force u_dut.u_core.u_write.u_ack.copy2_r = upset_flag;
        end
        2: begin
          upset_state = u_dut.u_core.u_write.u_state.copy1_r ^ 6'(1 << $urandom_range(5));
          force u_dut.u_core.u_write.u_state.copy1_r = upset_state;
        end
        default: begin
          upset_value = u_dut.u_core.u_write.u_ptr.copy1_r ^ PTR_W'(1 << $urandom_range(PTR_W - 1));
          force u_dut.u_core.u_write.u_ptr.copy1_r = upset_value;
        end
      endcase
      @(negedge wr_clk);
      release u_dut.u_core.u_write.u_req.copy0_r;
      release u_dut.u_core.u_write.u_ack.copy2_r;
      release u_dut.u_core.u_write.u_state.copy1_r;
      release u_dut.u_core.u_write.u_ptr.copy1_r;
      repeat (3) @(posedge wr_clk);
    end else begin
      @(posedge rd_clk);
      #1;
      case (target)
        0: begin
          upset_flag = !u_dut.u_core.u_read.u_req.copy1_r;
          force u_dut.u_core.u_read.u_req.copy1_r = upset_flag;
        end
        1: begin
          upset_flag = !u_dut.u_core.u_read.u_ack.copy0_r;
          force u_dut.u_core.u_read.u_ack.copy0_r = upset_flag;
        end
        2: begin
          upset_state = u_dut.u_core.u_read.u_state.copy0_r ^ 6'(1 << $urandom_range(5));
          force u_dut.u_core.u_read.u_state.copy0_r = upset_state;
        end
        default: begin
          upset_value = u_dut.u_core.u_read.u_ptr.copy2_r ^ PTR_W'(1 << $urandom_range(PTR_W - 1));
          force u_dut.u_core.u_read.u_ptr.copy2_r = upset_value;
        end
      endcase
      @(negedge rd_clk);
      release u_dut.u_core.u_read.u_req.copy1_r;
      release u_dut.u_core.u_read.u_ack.copy0_r;
      release u_dut.u_core.u_read.u_state.copy0_r;
      release u_dut.u_core.u_read.u_ptr.copy2_r;
      repeat (3) @(posedge rd_clk);
    end
    if (mismatches - count_start != 1) begin
      fail($sformatf("upset reported in %0d cycles, expected one", mismatches - count_start));
    end
  endtask

  task automatic run_phase(string name, int wr_half_ps, int rd_half_ps, int jitter_ps,
                           bit with_upsets);
    int base;
    $display("phase %s: write half period %0d ps, read half period %0d ps", name, wr_half_ps,
             rd_half_ps);
    wr_half = wr_half_ps;
    rd_half = rd_half_ps;
    jitter  = jitter_ps;

    // Plain traffic, no upset may be reported
    base = mismatches;
    wr_load = 100;
    rd_load = 100;
    traffic(300);
    wr_load = 70;
    rd_load = 30;
    traffic(300);
    traffic(300);
    if (mismatches != base) fail("upset reported with no injected upset");

    // Read reset alone, one cycle upward, with an access right after
    check_flush = 1'b1;
    for (int length = 1; length <= 6; length++) begin
      traffic(int'($urandom_range(10, 60)));
      wr_load = 100;
      rd_load = 100;
      rd_reset(length);
      wait_open();
    end
    repeat (4) begin
      traffic(int'($urandom_range(10, 60)));
      rd_reset(int'($urandom_range(1, 40)));
      wait_open();
    end

    // Write reset alone
    for (int length = 1; length <= 6; length++) begin
      traffic(int'($urandom_range(10, 60)));
      wr_load = 100;
      rd_load = 100;
      check_flush = 1'b0;
      wr_reset(length);
      wait_open();
      traffic(8);
      check_flush = 1'b1;
    end

    // Write reset with the read side stalled. Every entry written before it
    // is read and the restart flushes nothing, unless a read reset cuts the
    // drain short, when the restart counts what is left.
    if (DRAIN) begin
      for (int variant = 0; variant < 8; variant++) begin
        int lost_before;
        wr_load     = 100;
        rd_load     = 0;
        repeat (DEPTH * 3) @(posedge wr_clk);
        lost_before = flushed_model;
        check_flush = 1'b1;
        wr_reset(1 + variant % 3);
        repeat (10 + 4 * variant) @(posedge wr_clk);
        if (pending_in_epoch() != DEPTH) begin
          fail($sformatf("%0d entries held under the stall, expected %0d", pending_in_epoch(),
                         DEPTH));
        end
        if (!rd_valid) fail("held entries not offered during the write reset");
        if (variant >= 6) begin
          rd_load = 30;
          repeat (variant) @(posedge rd_clk);
          rd_reset(2);
        end
        rd_load = (variant % 2 == 0) ? 100 : 10;
        wait_open();
        rd_load = 100;
        repeat (20) @(posedge wr_clk);
        if (variant < 6 && flushed_model != lost_before) begin
          fail($sformatf("%0d entries lost at a write reset with the read side stalled",
                         flushed_model - lost_before));
        end
      end
    end

    // Overlapping resets
    repeat (12) begin
      traffic(int'($urandom_range(10, 60)));
      check_flush = 1'b0;
      fork
        rd_reset(int'($urandom_range(1, 12)));
        begin
          repeat ($urandom_range(0, 6)) @(posedge wr_clk);
          wr_reset(int'($urandom_range(1, 4)));
        end
      join
      wait_open();
      traffic(8);
      check_flush = 1'b1;
    end

    // Reset of one side while the other side's handshake is under way
    repeat (16) begin
      traffic(int'($urandom_range(10, 60)));
      check_flush = 1'b0;
      wr_reset(int'($urandom_range(1, 2)));
      repeat ($urandom_range(0, 40)) @(posedge rd_clk);
      rd_reset(int'($urandom_range(1, 2)));
      wait_open();
      traffic(8);
      rd_reset(int'($urandom_range(1, 2)));
      repeat ($urandom_range(0, 12)) @(posedge wr_clk);
      wr_reset(int'($urandom_range(1, 2)));
      wait_open();
      traffic(8);
      check_flush = 1'b1;
    end
    repeat (8) begin
      traffic(int'($urandom_range(10, 60)));
      check_flush = 1'b0;
      rd_reset(1);
      repeat ($urandom_range(0, 10)) @(posedge rd_clk);
      rd_reset(int'($urandom_range(1, 3)));
      repeat ($urandom_range(0, 4)) @(posedge wr_clk);
      wr_reset(1);
      wait_open();
      traffic(8);
      check_flush = 1'b1;
    end

    // Resets of either side at random, without waiting for the ports
    check_flush = 1'b0;
    fork
      repeat (10) begin
        repeat ($urandom_range(0, 30)) @(posedge rd_clk);
        rd_reset(int'($urandom_range(1, 3)));
      end
      repeat (10) begin
        repeat ($urandom_range(0, 8)) @(posedge wr_clk);
        wr_reset(int'($urandom_range(1, 3)));
      end
      traffic(100);
    join
    wait_open();
    traffic(8);
    check_flush = 1'b1;

    // Upsets in one copy under full and empty conditions
    if (with_upsets) begin
      upsets_armed = 1'b1;
      wr_load = 100;
      rd_load = 10;
      traffic(50);
      repeat (12) upset(1'b1);
      repeat (12) upset(1'b0);
      wr_load = 10;
      rd_load = 100;
      traffic(50);
      repeat (12) upset(1'b1);
      repeat (12) upset(1'b0);
      upsets_armed = 1'b0;
    end

    drain();
  endtask

  // ---------------------------------------------------------------------------
  // Main
  // ---------------------------------------------------------------------------

  initial begin
    wr_rst_n = 1'b0;
    rd_rst_n = 1'b0;
    wr_valid = 1'b0;
    wr_data  = '0;
    rd_ready = 1'b0;
    repeat (4) @(posedge wr_clk);
    fork
      wr_reset(2);
      rd_reset(3);
    join
    wait_open();

    run_phase("bx and periphery", 12_500, 1_302, 0, 1'b1);
    run_phase("bx and periphery, jitter", 12_500, 1_302, 97, 1'b0);
    run_phase("equal", 5_000, 5_003, 0, 1'b0);
    run_phase("write twice as fast", 2_500, 5_011, 0, 1'b0);
    run_phase("read twice as fast", 5_011, 2_500, 0, 1'b0);
    run_phase("periphery writes, bx reads", 1_302, 12_500, 0, 1'b0);

    if (delivered < 2000) fail($sformatf("only %0d entries delivered", delivered));
    if (flushed_seen > flushed_model) fail("more entries counted flushed than were lost");
    $display("delivered %0d, lost to restarts %0d (%0d counted on read resets), restarts %0d",
             delivered, flushed_model, flushed_seen, restarts);
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED: %0d errors", errors);
      $fatal(1, "errors");
    end
    $finish;
  end

endmodule

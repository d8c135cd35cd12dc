// =============================================================================
// tb_pulse_seq.sv : test-pulse sequencer testbench
// =============================================================================

`timescale 1ns / 1ps

module tb_pulse_seq;
  import oq_pkg::*;

  // ---------------------------------------------------------------------------
  // Settings
  // ---------------------------------------------------------------------------

  localparam real CLK_PERIOD     = 25.0;
  localparam int  WATCHDOG       = 2_000_000;
  localparam int  RANDOM_STROBES = 3000;
  localparam int  UPSETS         = 200;

  // Edges from an upset to the last one at which its mismatch may be seen
  localparam int  MISMATCH_WINDOW = 3;

  // ---------------------------------------------------------------------------
  // Clock, reset and DUT
  // ---------------------------------------------------------------------------

  logic                     clk;
  logic                     rst_n;
  logic                     cal;
  logic                     start;
  logic                     stop;
  logic [PULSE_COUNT_W-1:0] delay;
  logic [PULSE_COUNT_W-1:0] count;
  logic [PULSE_WIDTH_W-1:0] width;
  logic [PULSE_COUNT_W-1:0] period;
  logic                     test_pulse;
  logic                     busy;
  logic                     mismatch;

  initial clk = 1'b0;
  always #(CLK_PERIOD / 2) clk = ~clk;

  oq_pulse_seq u_dut (
    .i_clk       (clk),
    .i_rst_n     (rst_n),
    .i_cal       (cal),
    .i_start     (start),
    .i_stop      (stop),
    .i_delay     (delay),
    .i_count     (count),
    .i_width     (width),
    .i_period    (period),
    .o_test_pulse(test_pulse),
    .o_busy      (busy),
    .o_mismatch  (mismatch)
  );

  // ---------------------------------------------------------------------------
  // Errors and watchdog
  // ---------------------------------------------------------------------------

  int errors;
  int error_prints;

  function automatic void fail(string message);
    errors++;
    if (error_prints < 40) begin
      error_prints++;
      $error("%s", message);
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Reference model
  // ---------------------------------------------------------------------------

  // Edges are numbered from the first one after time 0. A start taken at edge
  // E puts pulse k high at the edges S + k P to S + k P + W - 1, with
  // S = E + 1 + D, and BUSY from edge E + 1 to the end of the last period,
  // edge S + N P - 1. Values are those sampled at the next edge.
  longint edge_number;
  bit     model_started;
  bit     model_active;
  longint model_first;
  longint model_end;
  int     model_count;
  int     model_width;
  int     model_period;
  bit     model_pulse;
  bit     model_busy;

  // Stimulus coverage
  int starts_by_cal;
  int starts_by_start;
  int starts_by_both;
  int ignored_busy;
  int ignored_zero;
  int boundary_refused;
  int boundary_taken;
  int stops_running;
  int stops_with_start;
  int resets_running;
  int pulses_seen;

  function automatic void model_edge(bit reset_n, bit cal_in, bit start_in, bit stop_in,
                                     int delay_in, int count_in, int width_in, int period_in);
    longint next;
    longint offset;
    bit     wants;

    wants = cal_in || start_in;
    if (!reset_n) begin
      if (model_active && model_busy) resets_running++;
      model_active = 0;
    end else if (stop_in) begin
      if (model_busy) stops_running++;
      if (wants) stops_with_start++;
      model_active = 0;
    end else if (wants && model_busy) begin
      ignored_busy++;
      if (edge_number == model_end) boundary_refused++;
    end else if (wants && count_in == 0) begin
      ignored_zero++;
    end else if (wants) begin
      if (model_active && edge_number == model_end + 1) boundary_taken++;
      if (cal_in && start_in) starts_by_both++;
      else if (cal_in) starts_by_cal++;
      else starts_by_start++;
      model_active = 1;
      model_count  = count_in;
      model_width  = (width_in == 0) ? 1 : width_in;
      model_period = (period_in < model_width + 1) ? model_width + 1 : period_in;
      model_first  = edge_number + 1 + longint'(delay_in);
      model_end    = model_first + longint'(model_count) * longint'(model_period) - 1;
    end

    next        = edge_number + 1;
    model_busy  = model_active && next <= model_end;
    model_pulse = 0;
    if (model_active && next >= model_first) begin
      offset      = next - model_first;
      model_pulse = (offset / model_period < model_count) && (offset % model_period < model_width);
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Checks at every edge, then the model steps
  // ---------------------------------------------------------------------------

  longint upset_edge;
  int     mismatch_seen;
  bit     upset_open;
  int     upsets_counted;

  always @(posedge clk) begin
    edge_number++;
    if (edge_number > WATCHDOG) begin
      $display("TEST FAILED: watchdog after %0d cycles", edge_number);
      $fatal(1, "watchdog");
    end

    if (model_started) begin
      if (test_pulse !== model_pulse)
        fail($sformatf("edge %0d: o_test_pulse %b, expected %b", edge_number, test_pulse, model_pulse));
      if (busy !== model_busy)
        fail($sformatf("edge %0d: o_busy %b, expected %b", edge_number, busy, model_busy));
      if (test_pulse === 1'b1 && model_pulse) pulses_seen++;

      // A single upset shows as a mismatch at exactly one edge
      if (upset_open && edge_number > upset_edge + MISMATCH_WINDOW) begin
        if (mismatch_seen != 1)
          fail($sformatf("upset before edge %0d: o_mismatch high at %0d edges, expected 1", upset_edge,
                         mismatch_seen));
        else
          upsets_counted++;
        upset_open = 0;
      end
      if (mismatch !== 1'b0) begin
        if (upset_open) mismatch_seen++;
        else fail($sformatf("edge %0d: o_mismatch %b without an upset", edge_number, mismatch));
      end
    end

    if (rst_n === 1'b0) model_started = 1;
    if (model_started) begin
      model_edge(rst_n, cal, start, stop, int'(delay), int'(count), int'(width), int'(period));
    end
  end

  // ---------------------------------------------------------------------------
  // Stimulus helpers, driven at the falling edge
  // ---------------------------------------------------------------------------

  task automatic idle(int cycles);
    repeat (cycles) begin
      @(negedge clk);
      cal   = 1'b0;
      start = 1'b0;
      stop  = 1'b0;
      rst_n = 1'b1;
    end
  endtask

  task automatic set_params(int d, int n, int w, int p);
    @(negedge clk);
    delay  = PULSE_COUNT_W'(d);
    count  = PULSE_COUNT_W'(n);
    width  = PULSE_WIDTH_W'(w);
    period = PULSE_COUNT_W'(p);
  endtask

  // One strobe at the next edge: 1 CAL, 2 START, 3 both, 4 STOP, 5 STOP and START
  task automatic strobe(int kind);
    @(negedge clk);
    cal   = (kind == 1 || kind == 3);
    start = (kind == 2 || kind == 3 || kind == 5);
    stop  = (kind == 4 || kind == 5);
    @(negedge clk);
    cal   = 1'b0;
    start = 1'b0;
    stop  = 1'b0;
  endtask

  // Waits until the model has finished its sequence
  task automatic wait_done();
    while (model_busy) idle(1);
    idle(2);
  endtask

  // Returns at the falling edge that releases the reset, so a strobe set
  // next is taken at the first edge after it
  task automatic reset_for(int cycles);
    @(negedge clk);
    rst_n = 1'b0;
    repeat (cycles) @(negedge clk);
    rst_n = 1'b1;
  endtask

  // Randomizes every parameter input while a sequence runs, which must not
  // change it
  task automatic scramble_params(int cycles);
    repeat (cycles) begin
      @(negedge clk);
      delay  = PULSE_COUNT_W'($urandom_range(20));
      count  = PULSE_COUNT_W'($urandom_range(6));
      width  = PULSE_WIDTH_W'($urandom_range(20));
      period = PULSE_COUNT_W'($urandom_range(40));
    end
  endtask

  // ---------------------------------------------------------------------------
  // Directed cases
  // ---------------------------------------------------------------------------

  task automatic directed();
    int widths[6];
    int delays[5];
    widths = '{0, 1, 2, 15, 16, 255};
    delays = '{0, 1, 2, 7, 300};

    // Reset values of the pulse registers
    set_params(0, 1, 4, 128);
    strobe(2);
    wait_done();

    // DELAY, then WIDTH with COUNT and PERIOD
    foreach (delays[i]) begin
      set_params(delays[i], 2, 3, 5);
      strobe(i % 2 == 0 ? 2 : 1);
      wait_done();
    end
    foreach (widths[i]) begin
      set_params(3, 3, widths[i], widths[i] + 4);
      strobe(2);
      wait_done();
    end

    // PERIOD below, at and above its floor of width + 1
    set_params(1, 4, 5, 0);
    strobe(2);
    wait_done();
    set_params(1, 4, 5, 5);
    strobe(1);
    wait_done();
    set_params(1, 4, 5, 6);
    strobe(2);
    wait_done();
    set_params(0, 5, 0, 1);
    strobe(2);
    wait_done();

    // COUNT 0 is ignored, a long COUNT runs out
    set_params(0, 0, 3, 10);
    strobe(2);
    idle(20);
    set_params(2, 40, 2, 3);
    strobe(3);
    wait_done();

    // Parameters changed during a sequence apply to the next one only
    set_params(4, 3, 6, 12);
    strobe(2);
    scramble_params(30);
    wait_done();

    // CAL and START during a sequence are ignored
    set_params(5, 3, 4, 10);
    strobe(1);
    idle(8);
    strobe(1);
    idle(3);
    strobe(2);
    idle(6);
    strobe(3);
    wait_done();

    // Start at the last BUSY edge (refused) and at the first edge after it
    for (int shift = -2; shift <= 1; shift++) begin
      set_params(2, 2, 3, 6);
      strobe(1);
      while (edge_number + 2 < model_end + longint'(shift)) idle(1);
      set_params(0, 1, 2, 3);
      strobe(1);
      wait_done();
    end

    // STOP inside a pulse, between pulses, with a start, and while idle
    set_params(0, 4, 8, 12);
    strobe(2);
    idle(4);
    strobe(4);
    idle(4);
    set_params(0, 4, 2, 12);
    strobe(1);
    idle(6);
    strobe(4);
    idle(4);
    strobe(5);
    idle(6);
    set_params(0, 3, 2, 5);
    strobe(2);
    idle(5);
    strobe(5);
    idle(10);
    strobe(4);
    idle(4);

    // Reset during a sequence, then a start at the first edge after it
    set_params(1, 5, 4, 9);
    strobe(2);
    idle(12);
    set_params(0, 2, 3, 5);
    reset_for(1);
    cal = 1'b1;
    @(negedge clk);
    cal = 1'b0;
    wait_done();
    set_params(3, 5, 4, 9);
    strobe(1);
    idle(7);
    reset_for(6);
    start = 1'b1;
    @(negedge clk);
    start = 1'b0;
    wait_done();
  endtask

  // ---------------------------------------------------------------------------
  // Random strobes, parameters and resets
  // ---------------------------------------------------------------------------

  task automatic random_run();
    int draw;
    repeat (RANDOM_STROBES) begin
      @(negedge clk);
      cal   = 1'b0;
      start = 1'b0;
      stop  = 1'b0;
      rst_n = 1'b1;
      draw  = $urandom_range(999);
      if (draw < 40) begin
        delay  = PULSE_COUNT_W'($urandom_range(12));
        count  = PULSE_COUNT_W'($urandom_range(5));
        width  = PULSE_WIDTH_W'($urandom_range(18));
        period = PULSE_COUNT_W'($urandom_range(30));
      end
      draw = $urandom_range(999);
      if (draw < 30) cal = 1'b1;
      else if (draw < 60) start = 1'b1;
      else if (draw < 70) {cal, start} = 2'b11;
      else if (draw < 78) stop = 1'b1;
      else if (draw < 81) {stop, cal} = 2'b11;
      else if (draw < 83) rst_n = 1'b0;
      idle($urandom_range(6));
    end
  endtask

  // ---------------------------------------------------------------------------
  // Upsets in one copy of the sequencer's triplicated registers
  // ---------------------------------------------------------------------------

  task automatic upsets();
    int found[$];
    string fragments[$];
    int pick;
    bit done;
    fragments = '{"u_dut."};
    oq_upset_pkg::find(fragments, found);
    if (found.size() == 0) begin
      fail("no triplicated register found in the sequencer");
      return;
    end
    $display("%0d triplicated registers in the sequencer", found.size());

    repeat (UPSETS) begin
      if (!model_busy) begin
        set_params($urandom_range(6), $urandom_range(5, 1), $urandom_range(6), $urandom_range(16));
        strobe($urandom_range(2, 1));
      end
      idle($urandom_range(4));
      @(negedge clk);
      cal   = 1'b0;
      start = 1'b0;
      pick  = found[$urandom_range(found.size() - 1)];
      if (!oq_upset_pkg::self_correct[pick]) continue;
      oq_upset_pkg::flip(pick, $urandom_range(2), $urandom_range(oq_upset_pkg::widths[pick] - 1), done);
      if (!done) fail($sformatf("no probe flipped %s", oq_upset_pkg::paths[pick]));
      upset_edge    = edge_number + 1;
      upset_open    = 1;
      mismatch_seen = 0;
      idle(MISMATCH_WINDOW + 2);
    end
    wait_done();
  endtask

  // ---------------------------------------------------------------------------
  // Main
  // ---------------------------------------------------------------------------

  initial begin
    rst_n  = 1'b0;
    cal    = 1'b0;
    start  = 1'b0;
    stop   = 1'b0;
    delay  = '0;
    count  = '0;
    width  = '0;
    period = '0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    idle(4);

    directed();
    $display("directed: %0d CAL, %0d START, %0d both, %0d ignored busy, %0d ignored count 0",
             starts_by_cal, starts_by_start, starts_by_both, ignored_busy, ignored_zero);
    if (boundary_refused == 0 || boundary_taken == 0)
      fail($sformatf("boundary starts: %0d refused, %0d taken; both expected", boundary_refused,
                     boundary_taken));
    if (stops_running == 0 || stops_with_start == 0 || resets_running == 0 || ignored_zero == 0)
      fail("directed cases missed a STOP, a STOP with a start, a reset or a COUNT of 0");

    random_run();
    wait_done();
    upsets();

    $display("%0d sequences by CAL, %0d by START, %0d by both; %0d ignored while busy, %0d stops, %0d resets",
             starts_by_cal, starts_by_start, starts_by_both, ignored_busy, stops_running, resets_running);
    $display("%0d pulse edges seen, %0d upsets counted", pulses_seen, upsets_counted);
    if (pulses_seen == 0) fail("no pulse seen");
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

endmodule

// =============================================================================
// tb_seu_access.sv : counter bank access path testbench
// =============================================================================

`timescale 1ps / 1ps

module tb_seu_access;

  import oq_pkg::*;
  import oq_seu_pkg::*;

  localparam int LOST_W      = 4;
  localparam int UPSET_W     = 2;
  localparam int BX_HALF     = 12_500;
  localparam int PER_HALF    = 1_302;
  localparam int ACK_LOCAL   = 3;
  localparam int ACK_MAX     = 8;
  localparam int WATCHDOG    = 400_000;

  // ---------------------------------------------------------------------------
  // Clocks and device under test
  // ---------------------------------------------------------------------------

  logic bx_clk = 1'b0;
  logic per_clk = 1'b0;

  always #(BX_HALF) bx_clk = ~bx_clk;
  always #(PER_HALF) per_clk = ~per_clk;

  logic                                 bx_rst_n;
  logic                                 per_rst_n;
  logic [STATION_W-1:0]                 scrub_station;
  logic [N_SP_COLS-1:0][HITS_W-1:0]     hits_inc;
  logic [N_SP_COLS-1:0][LOST_W-1:0]     lost_hits_inc;
  logic [N_SP_COLS-1:0]                 overflow_packets_inc;
  logic [N_SP_COLS-1:0][HITS_W-1:0]     overflow_hits_inc;
  logic [N_SP_COLS-1:0][UPSET_W-1:0]    column_upset_inc;
  logic [N_SP_COLS-1:0]                 eoc_upset;
  logic [1:0]                           bx_upset;
  logic [5:0]                           fast;
  logic                                 cnt_req;
  logic                                 cnt_write;
  logic [CNT_ADDR_W-1:0]                cnt_addr;
  logic [15:0]                          cnt_wdata;
  logic                                 cnt_ack;
  logic [15:0]                          cnt_rdata;
  logic                                 late_inc;
  logic [COL_W-1:0]                     late_column;
  logic                                 loss_inc;
  logic [GAP_COUNT_W-1:0]               loss_packets;
  logic [GAP_COUNT_W-1:0]               loss_hits;
  logic                                 frame_loss_inc;
  logic [GAP_COUNT_W-1:0]               frame_loss_packets;
  logic [GAP_COUNT_W-1:0]               frame_loss_hits;
  logic [1:0]                           sorter_upset_inc;
  logic [N_SP_COLS-1:0]                 eoc_rd_upset;
  logic                                 accepted_inc;
  logic [5:0]                           refused_inc;
  logic                                 unmatched_inc;
  logic [COL_W-1:0]                     unmatched_column;
  logic                                 truncated_inc;
  logic                                 truncated_packets_inc;

  oq_seu #(
    .LOST_W           (LOST_W),
    .UPSET_W          (UPSET_W),
    .BX_UPSET_SOURCES (2),
    .PER_UPSET_SOURCES(1)
  ) u_dut (
    .i_bx_clk              (bx_clk),
    .i_bx_rst_n            (bx_rst_n),
    .o_scrub_station       (scrub_station),
    .i_hits_inc            (hits_inc),
    .i_lost_hits_inc       (lost_hits_inc),
    .i_overflow_packets_inc(overflow_packets_inc),
    .i_overflow_hits_inc   (overflow_hits_inc),
    .i_column_upset_inc    (column_upset_inc),
    .i_eoc_upset           (eoc_upset),
    .i_bx_upset            (bx_upset),
    .i_fast_corrected      (fast[0]),
    .i_fast_dropped        (fast[1]),
    .i_fast_trigger        (fast[2]),
    .i_fast_bcr            (fast[3]),
    .i_fast_ecr            (fast[4]),
    .i_fast_cal            (fast[5]),
    .i_cnt_req             (cnt_req),
    .i_cnt_write           (cnt_write),
    .i_cnt_addr            (cnt_addr),
    .i_cnt_wdata           (cnt_wdata),
    .o_cnt_ack             (cnt_ack),
    .o_cnt_rdata           (cnt_rdata),
    .i_per_clk             (per_clk),
    .i_per_rst_n           (per_rst_n),
    .i_late_inc            (late_inc),
    .i_late_column         (late_column),
    .i_loss_inc            (loss_inc),
    .i_loss_packets        (loss_packets),
    .i_loss_hits           (loss_hits),
    .i_frame_loss_inc      (frame_loss_inc),
    .i_frame_loss_packets  (frame_loss_packets),
    .i_frame_loss_hits     (frame_loss_hits),
    .i_sorter_upset_inc    (sorter_upset_inc),
    .i_eoc_rd_upset        (eoc_rd_upset),
    .i_per_upset           (1'b0),
    .i_trigger_accepted_inc(accepted_inc),
    .i_trigger_refused_inc (refused_inc),
    .i_unmatched_inc       (unmatched_inc),
    .i_unmatched_column    (unmatched_column),
    .i_truncated_inc       (truncated_inc),
    .i_truncated_packets_inc(truncated_packets_inc)
  );

  // ---------------------------------------------------------------------------
  // Models
  // ---------------------------------------------------------------------------

  longint column_model[N_SP_COLS][COLUMN_BX_COUNTERS];
  longint chip_model[BX_COUNTERS];
  longint total_model[TOTAL_COUNTERS];
  longint late_model[N_SP_COLS];
  longint unmatched_model[N_SP_COLS];
  longint per_model[PER_COUNTERS];
  int     errors     = 0;
  int     checks     = 0;
  bit     bx_traffic = 1'b0;
  bit     per_traffic = 1'b0;
  int     bx_cycle   = 0;
  int     per_latency_max = 0;
  logic [3:0]           service_upset;
  logic [63:0]          control_upset;
  logic [STATION_W-1:0] station_upset;

  task automatic fail(string message);
    errors++;
    $error("%s", message);
  endtask

  function automatic longint saturate(longint value);
    return (value > 64'hFFFF_FFFF) ? 64'hFFFF_FFFF : value;
  endfunction

  // Increments are driven after each edge and enter the model at the next
  // edge, which is the cycle they belong to
  always @(posedge bx_clk) begin
    bx_cycle++;
    if (bx_rst_n) begin
      for (int c = 0; c < N_SP_COLS; c++) begin
        total_model[COL_HITS] = saturate(total_model[COL_HITS] + hits_inc[c]);
        total_model[COL_LOST_HITS] = saturate(total_model[COL_LOST_HITS] + lost_hits_inc[c]);
        total_model[COL_OVERFLOW_PACKETS] =
          saturate(total_model[COL_OVERFLOW_PACKETS] + overflow_packets_inc[c]);
        total_model[COL_OVERFLOW_HITS] =
          saturate(total_model[COL_OVERFLOW_HITS] + overflow_hits_inc[c]);
        column_model[c][COL_HITS] = saturate(column_model[c][COL_HITS] + hits_inc[c]);
        column_model[c][COL_LOST_HITS] = saturate(column_model[c][COL_LOST_HITS] + lost_hits_inc[c]);
        column_model[c][COL_OVERFLOW_PACKETS] =
          saturate(column_model[c][COL_OVERFLOW_PACKETS] + overflow_packets_inc[c]);
        column_model[c][COL_OVERFLOW_HITS] =
          saturate(column_model[c][COL_OVERFLOW_HITS] + overflow_hits_inc[c]);
        column_model[c][COL_UPSETS] =
          saturate(column_model[c][COL_UPSETS] + column_upset_inc[c] + eoc_upset[c]);
      end
      chip_model[BX_UPSETS] += $countones(bx_upset);
      for (int k = 0; k < 6; k++) chip_model[k+1] += fast[k];
    end
    #1;
    for (int c = 0; c < N_SP_COLS; c++) begin
      hits_inc[c]             <= bx_traffic ? HITS_W'($urandom_range(16)) : '0;
      lost_hits_inc[c]        <= bx_traffic ? LOST_W'($urandom) : '0;
      overflow_packets_inc[c] <= bx_traffic && ($urandom_range(3) == 0);
      overflow_hits_inc[c]    <= bx_traffic ? HITS_W'($urandom_range(16)) : '0;
      column_upset_inc[c]     <= bx_traffic && ($urandom_range(7) == 0) ? UPSET_W'($urandom) : '0;
      eoc_upset[c]            <= bx_traffic && ($urandom_range(7) == 0);
    end
    bx_upset <= bx_traffic ? 2'($urandom) : '0;
    fast     <= bx_traffic ? 6'($urandom) : '0;
  end

  always @(posedge per_clk) begin
    if (per_rst_n) begin
      if (late_inc) late_model[late_column]++;
      if (loss_inc) begin
        per_model[PER_LOST_PACKETS] += loss_packets;
        per_model[PER_LOST_HITS]    += loss_hits;
      end
      if (frame_loss_inc) begin
        per_model[PER_LOST_PACKETS] += frame_loss_packets;
        per_model[PER_LOST_HITS]    += frame_loss_hits;
      end
      per_model[PER_UPSETS] += sorter_upset_inc + $countones(eoc_rd_upset);
      per_model[TRIGGERS_ACCEPTED] += accepted_inc;
      per_model[TRIGGERS_REFUSED]  += refused_inc;
      per_model[UNMATCHED_PACKETS] += unmatched_inc;
      per_model[TRUNCATED_EVENTS]  += truncated_inc;
      per_model[TRUNCATED_PACKETS] += truncated_packets_inc;
      if (unmatched_inc) unmatched_model[unmatched_column]++;
    end
    #1;
    late_inc         <= per_traffic && ($urandom_range(1) == 0);
    late_column      <= COL_W'($urandom_range(N_SP_COLS - 1));
    loss_inc         <= per_traffic && ($urandom_range(15) == 0);
    loss_packets     <= GAP_COUNT_W'($urandom);
    loss_hits        <= GAP_COUNT_W'($urandom);
    frame_loss_inc     <= per_traffic && ($urandom_range(7) == 0);
    frame_loss_packets <= GAP_COUNT_W'($urandom);
    frame_loss_hits    <= GAP_COUNT_W'($urandom);
    sorter_upset_inc <= per_traffic ? 2'($urandom) : '0;
    eoc_rd_upset     <= per_traffic ? N_SP_COLS'({$urandom, $urandom}) & N_SP_COLS'({$urandom, $urandom}) : '0;
    accepted_inc     <= per_traffic && ($urandom_range(3) == 0);
    refused_inc      <= per_traffic && ($urandom_range(7) == 0) ? 6'($urandom_range(33)) : '0;
    unmatched_inc    <= per_traffic && ($urandom_range(1) == 0);
    unmatched_column <= COL_W'($urandom_range(N_SP_COLS - 1));
    truncated_inc    <= per_traffic && ($urandom_range(5) == 0);
    truncated_packets_inc <= per_traffic && ($urandom_range(2) == 0);
  end

  // ---------------------------------------------------------------------------
  // Access
  // ---------------------------------------------------------------------------

  // One access; returns the data and the cycles to the acknowledge
  task automatic access(input bit write, input int address, input logic [15:0] wdata,
                        output logic [15:0] rdata, output int latency);
    cnt_req   <= 1'b1;
    cnt_write <= write;
    cnt_addr  <= CNT_ADDR_W'(address - 32'h2000);
    cnt_wdata <= wdata;
    @(posedge bx_clk);
    #1;
    cnt_req <= 1'b0;
    latency = 0;
    do begin
      latency++;
      @(posedge bx_clk);
      if (latency > ACK_MAX + 2) break;
    end while (!cnt_ack);
    rdata = cnt_rdata;
    #1;
  endtask

  // Snapshot of the bx model in the request cycle, which excludes that
  // cycle's increments
  task automatic read_bx(int address, longint expected_low_source, string name);
    logic [15:0] low;
    logic [15:0] high;
    int          latency;
    longint      expected;
    @(posedge bx_clk);
    #2;
    expected = expected_low_source;
    access(1'b0, address, '0, low, latency);
    if (latency != ACK_LOCAL) fail($sformatf("%s: acknowledge after %0d cycles", name, latency));
    access(1'b0, address + 1, '0, high, latency);
    checks++;
    if ({high, low} != expected[31:0]) begin
      fail($sformatf("%s: read %h, expected %h", name, {high, low}, expected[31:0]));
    end
  endtask

  function automatic int column_address(int column, int kind);
    return 32'h2000 + 16 * column + 2 * kind;
  endfunction

  task automatic read_per(int address, longint expected, string name, bit allow_zero = 1'b0);
    logic [15:0] low;
    logic [15:0] high;
    int          latency;
    access(1'b0, address, '0, low, latency);
    if (latency > ACK_MAX) fail($sformatf("%s: acknowledge after %0d cycles", name, latency));
    if (latency > per_latency_max) per_latency_max = latency;
    access(1'b0, address + 1, '0, high, latency);
    checks++;
    if (({high, low} != expected[31:0]) && !(allow_zero && ({high, low} == '0))) begin
      fail($sformatf("%s: read %h, expected %h", name, {high, low}, expected[31:0]));
    end
  endtask

  // bx traffic keeps running while bx counters are read: the model is
  // sampled at the edge that starts the request cycle
  task automatic check_bx_live(int column, int kind);
    logic [15:0] low;
    logic [15:0] high;
    int          latency;
    longint      expected;
    @(posedge bx_clk);
    #2;
    expected = (kind < 0) ? chip_model[-kind-1] : column_model[column][kind];
    access(1'b0, (kind < 0) ? 32'h3000 + 2 * (-kind - 1) : column_address(column, kind), '0,
           low, latency);
    if (latency != ACK_LOCAL) fail($sformatf("bx read: acknowledge after %0d cycles", latency));
    access(1'b0, ((kind < 0) ? 32'h3000 + 2 * (-kind - 1) : column_address(column, kind)) + 1,
           '0, high, latency);
    checks++;
    if ({high, low} != expected[31:0]) begin
      fail($sformatf("column %0d counter %0d: read %h, expected %h", column, kind, {high, low},
                     expected[31:0]));
    end
  endtask

  task automatic check_total_live(int total);
    logic [15:0] low;
    logic [15:0] high;
    int          latency;
    longint      expected;
    @(posedge bx_clk);
    #2;
    expected = total_model[total];
    access(1'b0, 32'h3010 + 2 * total, '0, low, latency);
    if (latency != ACK_LOCAL) fail($sformatf("total read: acknowledge after %0d cycles", latency));
    access(1'b0, 32'h3010 + 2 * total + 1, '0, high, latency);
    checks++;
    if ({high, low} != expected[31:0]) begin
      fail($sformatf("total %0d: read %h, expected %h", total, {high, low}, expected[31:0]));
    end
  endtask

  task automatic quiet_periphery();
    per_traffic = 1'b0;
    repeat (20) @(posedge per_clk);
  endtask

  task automatic clear_models(bit bx, bit per);
    if (bx) begin
      foreach (column_model[c, k]) column_model[c][k] = 0;
      foreach (chip_model[k]) chip_model[k] = 0;
      foreach (total_model[k]) total_model[k] = 0;
    end
    if (per) begin
      foreach (late_model[c]) late_model[c] = 0;
      foreach (unmatched_model[c]) unmatched_model[c] = 0;
      foreach (per_model[k]) per_model[k] = 0;
    end
  endtask

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------

  initial begin
    #(WATCHDOG * 1000);
    $display("TEST FAILED: watchdog");
    $fatal(1, "watchdog");
  end

  initial begin
    logic [15:0] data;
    int          latency;
    int unsigned seed;

    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));

    cnt_req   = 1'b0;
    cnt_write = 1'b0;
    cnt_addr  = '0;
    cnt_wdata = '0;
    bx_rst_n  = 1'b0;
    per_rst_n = 1'b0;
    clear_models(1'b1, 1'b1);
    repeat (4) @(posedge bx_clk);
    #1;
    bx_rst_n  = 1'b1;
    per_rst_n = 1'b1;
    repeat (10) @(posedge bx_clk);

    // Live bx reads under traffic
    bx_traffic  = 1'b1;
    per_traffic = 1'b1;
    repeat (200) @(posedge bx_clk);
    for (int i = 0; i < 200; i++) begin
      int column;
      int kind;
      column = $urandom_range(N_SP_COLS - 1);
      kind   = $urandom_range(COLUMN_BX_COUNTERS - 1);
      if ($urandom_range(3) == 0) kind = -1 - int'($urandom_range(BX_COUNTERS - 1));
      check_bx_live(column, kind);
    end

    // Totals of the column counters under the same traffic
    for (int i = 0; i < 40; i++) begin
      int total;
      total = $urandom_range(TOTAL_COUNTERS - 1);
      check_total_live(total);
    end
    access(1'b0, 32'h3010 + 2 * TOTAL_COUNTERS, '0, data, latency);
    if (data != 0 || latency != ACK_LOCAL) fail("unlisted address after the totals");

    // Periphery reads after the periphery goes quiet
    quiet_periphery();
    for (int c = 0; c < N_SP_COLS; c++) begin
      read_per(column_address(c, COL_LATE_PACKETS), late_model[c], $sformatf("late %0d", c));
      read_per(column_address(c, COL_UNMATCHED_PACKETS), unmatched_model[c],
               $sformatf("unmatched %0d", c));
    end
    for (int k = 0; k < PER_COUNTERS; k++) begin
      read_per(32'h3100 + 2 * k, per_model[k], $sformatf("periphery counter %0d", k));
    end

    // Unlisted addresses and the clear register read 0
    access(1'b0, 32'h2000 + 16 * N_SP_COLS, '0, data, latency);
    if (data != 0) fail("unlisted column reads non-zero");
    access(1'b0, column_address(0, 7), '0, data, latency);
    if (data != 0) fail("counter index 7 reads non-zero");
    access(1'b0, 32'h3F00, '0, data, latency);
    if (data != 0 || latency != ACK_LOCAL) fail("COUNTER_CLEAR read");

    // Clear of the periphery only, then of the bx domain under traffic
    access(1'b1, 32'h3F00, 16'h0002, data, latency);
    if (latency > ACK_MAX) fail("periphery clear acknowledge late");
    clear_models(1'b0, 1'b1);
    read_per(32'h3100 + 2 * PER_LOST_HITS, 0, "lost hits after clear");
    bx_traffic = 1'b0;
    repeat (4) @(posedge bx_clk);
    #2;
    access(1'b1, 32'h3F00, 16'h0001, data, latency);
    clear_models(1'b1, 1'b0);
    repeat (4) @(posedge bx_clk);
    read_bx(column_address(3 % N_SP_COLS, COL_HITS), column_model[3 % N_SP_COLS][COL_HITS],
            "hits after clear");
    read_bx(32'h3010, total_model[COL_HITS], "total hits after clear");

    // Periphery reset: every read is answered within the bound, with 0
    per_traffic = 1'b1;
    repeat (50) @(posedge bx_clk);
    quiet_periphery();
    per_rst_n = 1'b0;
    clear_models(1'b0, 1'b1);
    for (int i = 0; i < 20; i++) begin
      access(1'b0, column_address(i % N_SP_COLS, COL_LATE_PACKETS), '0, data, latency);
      if (latency > ACK_MAX) fail($sformatf("read in periphery reset: %0d cycles", latency));
      if (data != 0) fail("read in periphery reset returned data");
    end
    #1;
    per_rst_n = 1'b1;
    for (int i = 0; i < 40; i++) begin
      read_per(column_address(i % N_SP_COLS, COL_LATE_PACKETS), 0, "late after reset", 1'b1);
    end

    // bx reset alone keeps the periphery counters
    per_traffic = 1'b1;
    repeat (100) @(posedge bx_clk);
    quiet_periphery();
    @(posedge bx_clk);
    #1;
    bx_rst_n = 1'b0;
    clear_models(1'b1, 1'b0);
    repeat (2) @(posedge bx_clk);
    #1;
    bx_rst_n = 1'b1;
    read_bx(32'h3000 + 2 * FAST_TRIGGERS, 0, "fast triggers after bx reset");
    read_bx(32'h3010 + 2 * COL_OVERFLOW_HITS, 0, "total overflow hits after bx reset");
    for (int c = 0; c < N_SP_COLS; c++) begin
      read_per(column_address(c, COL_LATE_PACKETS), late_model[c], "late after bx reset", 1'b1);
    end
    read_per(32'h3100, per_model[PER_UPSETS], "periphery upsets after bx reset");

    // One copy of each triplicated control register flipped for one cycle:
    // the periphery service counts in PER_UPSETS, the access control and
    // the scrub position in BX_UPSETS
    per_traffic = 1'b0;
    bx_traffic  = 1'b0;
    repeat (4) @(posedge bx_clk);
    @(posedge per_clk);
    #1;
    service_upset = ~u_dut.u_per_bank.u_service.copy1_r;
    force u_dut.u_per_bank.u_service.copy1_r = service_upset;
    @(negedge per_clk);
    release u_dut.u_per_bank.u_service.copy1_r;
    per_model[PER_UPSETS]++;
    @(posedge bx_clk);
    #1;
    control_upset = u_dut.u_access.u_control.copy2_r ^ 1'b1;
    force u_dut.u_access.u_control.copy2_r = control_upset;
    @(negedge bx_clk);
    release u_dut.u_access.u_control.copy2_r;
    @(posedge bx_clk);
    #1;
    station_upset = u_dut.u_scrubber.u_station.copy0_r ^ 1'b1;
    force u_dut.u_scrubber.u_station.copy0_r = station_upset;
    @(negedge bx_clk);
    release u_dut.u_scrubber.u_station.copy0_r;
    chip_model[BX_UPSETS] += 2;
    repeat (4) @(posedge bx_clk);
    read_per(32'h3100, per_model[PER_UPSETS], "periphery upsets after injection");
    read_bx(32'h3000, chip_model[BX_UPSETS], "bx upsets after injection");

    repeat (10) @(posedge bx_clk);
    $display("%0d checks, longest periphery acknowledge %0d cycles", checks, per_latency_max);
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED: %0d errors", errors);
      $fatal(1, "errors");
    end
    $finish;
  end

endmodule

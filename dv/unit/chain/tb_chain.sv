// =============================================================================
// tb_chain.sv : column bus to merge output with both clocks
// =============================================================================

`timescale 1ps / 1ps

module tb_chain;

  import oq_pkg::*;

  localparam int BX_HALF  = 12_500;
  localparam int PER_HALF = 1_302;
  localparam int CROSSINGS = 6000;
  localparam int WATCHDOG = 20_000;

  // ---------------------------------------------------------------------------
  // Clocks and design
  // ---------------------------------------------------------------------------

  logic bx_clk = 1'b0;
  logic per_clk = 1'b0;

  always #(BX_HALF) bx_clk = ~bx_clk;
  always #(PER_HALF) per_clk = ~per_clk;

  logic           rst_n;
  logic           bus_valid       [2];
  oq_bus_packet_t bus_packet      [2];
  logic           eoc_valid       [2];
  oq_record_t     eoc_record      [2];
  logic           eoc_ready       [2];
  logic           overflow_packet [2];
  logic           merge_valid;
  oq_record_t     merge_record;
  logic           merge_ready;
  oq_time_t       now;

  for (genvar c = 0; c < 2; c++) begin : g_eoc
    /* verilator lint_off PINCONNECTEMPTY */
    oq_eoc #(
        .COLUMN(c)
    ) u_eoc (
        .i_bx_clk              (bx_clk),
        .i_bx_rst_n            (rst_n),
        .i_bus_valid           (bus_valid[c]),
        .i_bus_packet          (bus_packet[c]),
        .o_hits_inc            (),
        .o_overflow_packets_inc(overflow_packet[c]),
        .o_overflow_hits_inc   (),
        .o_upset               (),
        .i_per_clk             (per_clk),
        .i_per_rst_n           (rst_n),
        .o_valid               (eoc_valid[c]),
        .o_record              (eoc_record[c]),
        .i_ready               (eoc_ready[c]),
        .o_rd_upset            ()
    );
    /* verilator lint_on PINCONNECTEMPTY */
  end

  logic merge_upset;

  oq_merge #(
      .N_INPUTS(2)
  ) u_merge (
      .i_clk      (per_clk),
      .i_rst_n    (rst_n),
      .i_now      (now),
      .i_age_limit(AGE_LIMIT_W'(128)),
      .i_valid    (eoc_valid),
      .i_record   (eoc_record),
      .o_ready    (eoc_ready),
      .o_valid    (merge_valid),
      .o_record   (merge_record),
      .i_ready    (merge_ready),
      .o_upset    (merge_upset)
  );

  // ---------------------------------------------------------------------------
  // Scoreboard of column 0, whose packets carry unique crossings
  // ---------------------------------------------------------------------------

  int errors = 0;
  int written[oq_time_t];
  int dropped[oq_time_t];
  int delivered[oq_time_t];
  int bx_cycle = 0;
  int bus_load = 30;
  int ready_load = 90;

  task automatic fail(string message);
    errors++;
    $error("tb_chain: %s", message);
  endtask

  always @(posedge bx_clk) begin
    if (rst_n && g_eoc[0].u_eoc.bus_valid_r) begin
      oq_time_t key;
      key = g_eoc[0].u_eoc.bus_packet_r.crossing;
      if (g_eoc[0].u_eoc.write_packet) written[key] = 1;
      if (g_eoc[0].u_eoc.drop_packet) begin
        dropped[key] = 1;
        if (!overflow_packet[0]) fail($sformatf("drop of crossing %0d not counted", key));
      end
    end
  end

  always @(posedge per_clk) begin
    if (rst_n && merge_upset !== 1'b0) fail("merge upset flagged with no upset injected");
  end

  always @(posedge per_clk) begin
    if (rst_n && merge_valid && merge_ready && merge_record.kind == REC_PACKET
        && merge_record.column == COL_W'(0)) begin
      oq_time_t key;
      key = merge_record.crossing;
      if (delivered.exists(key)) fail($sformatf("crossing %0d left the merge twice", key));
      if (!written.exists(key)) fail($sformatf("crossing %0d left without being written", key));
      delivered[key] = 1;
    end
  end

  // ---------------------------------------------------------------------------
  // Followed packet for the assertions
  // ---------------------------------------------------------------------------

  logic     watching;
  oq_time_t watched;
  logic     at_eoc;
  logic     delivered_now;
  logic     new_watch;
  int       followed = 0;

  assign at_eoc = watching && g_eoc[0].u_eoc.bus_valid_r
               && (g_eoc[0].u_eoc.bus_packet_r.crossing == watched);
  assign delivered_now = watching && merge_valid && merge_ready
                      && (merge_record.kind == REC_PACKET) && (merge_record.column == COL_W'(0))
                      && (merge_record.crossing == watched);

  chain_sva u_sva (
      .i_bx_clk   (bx_clk),
      .i_per_clk  (per_clk),
      .i_rst_n    (rst_n),
      .i_at_eoc   (at_eoc),
      .i_write    (g_eoc[0].u_eoc.write_packet),
      .i_drop     (g_eoc[0].u_eoc.drop_packet),
      .i_overflow (overflow_packet[0]),
      .i_delivered(delivered_now),
      .i_new_watch(new_watch)
  );

  // ---------------------------------------------------------------------------
  // Stimulus
  // ---------------------------------------------------------------------------

  always @(posedge bx_clk) begin
    bx_cycle++;
    #1;
    now <= oq_time_t'(bx_cycle);
    for (int c = 0; c < 2; c++) begin
      bus_valid[c]         <= rst_n && (int'($urandom_range(99)) < bus_load);
      bus_packet[c]        <= '0;
      bus_packet[c].station <= STATION_W'($urandom);
      bus_packet[c].crossing <= (c == 0) ? oq_time_t'(bx_cycle) : oq_time_t'($urandom);
      bus_packet[c].hitmap <= HITMAP_W'($urandom) | HITMAP_W'(1);
    end
  end

  always @(posedge per_clk) begin
    #1;
    merge_ready <= (int'($urandom_range(99)) < ready_load);
  end

  // Follow a new column-0 packet whenever the last one has a known fate
  initial begin
    watching  = 1'b0;
    watched   = '0;
    new_watch = 1'b0;
    wait (rst_n);
    forever begin
      @(posedge bx_clk);
      #2;
      if (bus_valid[0] && (!watching || dropped.exists(watched) || delivered.exists(watched))) begin
        new_watch = 1'b1;
        watching  = 1'b1;
        watched   = bus_packet[0].crossing;
        followed++;
        @(posedge bx_clk);
        #2;
        new_watch = 1'b0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------

  initial begin
    int unsigned seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    rst_n       = 1'b0;
    merge_ready = 1'b0;
    now         = '0;
    for (int c = 0; c < 2; c++) begin
      bus_valid[c]  = 1'b0;
      bus_packet[c] = '0;
    end
    repeat (4) @(posedge bx_clk);
    #1;
    rst_n = 1'b1;

    // Light load, then bursts with a slow merge output so that both ends of
    // column overflow, then light load again
    repeat (CROSSINGS / 3) @(posedge bx_clk);
    bus_load   = 90;
    ready_load = 5;
    repeat (CROSSINGS / 3) @(posedge bx_clk);
    bus_load   = 30;
    ready_load = 90;
    repeat (CROSSINGS / 3) @(posedge bx_clk);
    bus_load = 0;
    repeat (100) @(posedge bx_clk);

    foreach (written[key]) begin
      if (!delivered.exists(key)) fail($sformatf("written crossing %0d never left", key));
    end
    foreach (dropped[key]) begin
      if (delivered.exists(key)) fail($sformatf("dropped crossing %0d left the merge", key));
    end
    if (dropped.num() == 0) fail("no packet was dropped");
    $display("tb_chain: %0d written, %0d dropped, %0d delivered, %0d followed", written.num(),
             dropped.num(), delivered.num(), followed);
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED: %0d errors", errors);
      $fatal(1, "errors");
    end
    $finish;
  end

  initial begin
    repeat (WATCHDOG) @(posedge bx_clk);
    $display("TEST FAILED: watchdog");
    $fatal(1, "watchdog");
  end

endmodule

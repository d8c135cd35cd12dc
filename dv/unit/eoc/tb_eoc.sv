// =============================================================================
// tb_eoc.sv : end of column unit testbench
// =============================================================================

`timescale 1ps / 1ps

module tb_eoc;

  import oq_pkg::*;

  localparam int COLUMN   = 5;
  localparam int PTR_W    = $clog2(EOC_DEPTH) + 1;
  localparam int WATCHDOG = 300_000;

  // ---------------------------------------------------------------------------
  // Clocks
  // ---------------------------------------------------------------------------

  logic bx_clk  = 1'b0;
  logic per_clk = 1'b0;
  int   jitter  = 0;

  always begin
    #(12_500 + ((jitter > 0) ? int'($urandom_range(jitter)) : 0));
    bx_clk = ~bx_clk;
  end

  always begin
    #(1_302 + ((jitter > 0) ? int'($urandom_range(jitter / 10)) : 0));
    per_clk = ~per_clk;
  end

  // ---------------------------------------------------------------------------
  // Device under test
  // ---------------------------------------------------------------------------

  logic              bx_rst_n;
  oq_base_t          base;
  logic              bus_valid;
  oq_bus_packet_t    bus_packet;
  logic [HITS_W-1:0] hits_inc;
  logic              overflow_packets_inc;
  logic [HITS_W-1:0] overflow_hits_inc;
  logic              upset;
  logic              per_rst_n;
  logic              rec_valid;
  oq_record_t        record;
  logic              rec_ready;
  logic              rd_upset;

  oq_eoc #(
    .COLUMN(COLUMN)
  ) u_dut (
    .i_bx_clk              (bx_clk),
    .i_bx_rst_n            (bx_rst_n),
    .i_base                (base),
    .i_bus_valid           (bus_valid),
    .i_bus_packet          (bus_packet),
    .o_hits_inc            (hits_inc),
    .o_overflow_packets_inc(overflow_packets_inc),
    .o_overflow_hits_inc   (overflow_hits_inc),
    .o_upset               (upset),
    .i_per_clk             (per_clk),
    .i_per_rst_n           (per_rst_n),
    .o_valid               (rec_valid),
    .o_record              (record),
    .i_ready               (rec_ready),
    .o_rd_upset            (rd_upset)
  );

  // ---------------------------------------------------------------------------
  // Reference model
  // ---------------------------------------------------------------------------

  // Packets sent and neither delivered nor covered by a delivered gap record,
  // in send order. A gap record covers the oldest of them, and its crossing
  // is the oldest lost crossing because crossings rise with send order here.
  typedef struct {
    oq_bus_packet_t packet;
    int             hits;
    oq_base_t       base;
    bit             must_lose;
  } sent_t;

  sent_t sent[$];
  int    errors           = 0;
  int    crossing         = 0;
  int    bus_load         = 10;
  int    ready_load       = 100;
  bit    bus_quiet        = 1'b0;
  int    upsets           = 0;
  int    rd_upsets        = 0;

  // Segment totals, cleared after each drain
  int    seg_delivered_hits;
  int    seg_gap_packets;
  int    seg_gap_hits;
  int    seg_hits_inc;
  int    seg_overflow_packets;
  int    seg_overflow_hits;
  bit    seg_bx_reset;

  // Whole run
  int    total_sent       = 0;
  int    total_delivered  = 0;
  int    total_gap_packets = 0;
  int    total_gaps       = 0;
  int    base_delivered[4] = '{default: 0};
  int    saturated_gaps   = 0;

  localparam int GAP_MAX = (1 << GAP_COUNT_W) - 1;

  task automatic fail(string message);
    errors++;
    $error("%s", message);
  endtask

  function automatic oq_bus_packet_t random_packet();
    oq_bus_packet_t packet;
    int             entry;
    packet          = '0;
    packet.station  = STATION_W'($urandom);
    packet.crossing = oq_time_t'(crossing);
    packet.hitmap   = HITMAP_W'($urandom);
    if (packet.hitmap == '0) packet.hitmap[$urandom_range(HITMAP_W - 1)] = 1'b1;
    entry = 0;
    for (int i = 0; i < HITMAP_W; i++) begin
      if (packet.hitmap[i]) begin
        packet.hit_data[entry].tot  = TOT_BITS'($urandom_range(TOT_MAX, 1));
        packet.hit_data[entry].fine = FINE_BITS'($urandom);
        entry++;
      end
    end
    return packet;
  endfunction

  function automatic int count_hits(logic [HITMAP_W-1:0] hitmap);
    int count;
    count = 0;
    for (int i = 0; i < HITMAP_W; i++) count += int'(hitmap[i]);
    return count;
  endfunction

  // Bus driver. A packet takes the time-base number that the end of column
  // sees in the cycle after the edge that samples it.
  bit base_due = 1'b0;

  always @(posedge bx_clk) begin
    crossing = (crossing + 1) % (1 << TIME_W);
    if (bx_rst_n && bus_valid) begin
      sent.push_back('{packet: bus_packet, hits: count_hits(bus_packet.hitmap),
                       base: '0, must_lose: 1'b0});
      total_sent++;
      base_due = 1'b1;
    end
    bus_valid  <= !bus_quiet && (int'($urandom_range(99)) < bus_load);
    bus_packet <= random_packet();
  end

  always @(negedge bx_clk) begin
    if (base_due) sent[sent.size()-1].base = base;
    base_due = 1'b0;
  end

  // A gap record written while a packet is due must take that packet along
  always @(posedge bx_clk) begin
    if (bx_rst_n && u_dut.fifo_wr_valid && u_dut.fifo_wr_ready
        && u_dut.fifo_wr_data.kind == REC_GAP && u_dut.bus_valid_r) begin
      int position;
      position = -1;
      foreach (sent[i]) if (sent[i].packet == u_dut.bus_packet_r) position = i;
      if (position < 0) begin
        fail("due packet not found for a gap record written beside it");
      end else begin
        sent[position].must_lose = 1'b1;
      end
    end
  end

  // Counter increments
  always @(posedge bx_clk) begin
    if (bx_rst_n) begin
      seg_hits_inc         += int'(hits_inc);
      seg_overflow_packets += int'(overflow_packets_inc);
      seg_overflow_hits    += int'(overflow_hits_inc);
      upsets               += int'(upset);
    end
  end

  always @(posedge per_clk) begin
    if (per_rst_n) begin
      rd_upsets += int'(rd_upset);
    end
  end

  // Record checker. After a restart by the periphery reset the first record
  // must be the gap when older packets are outstanding. After a bx reset the
  // start queue goes ahead of it.
  bit rd_was_open   = 1'b0;
  bit after_restart = 1'b0;
  bit per_restart   = 1'b0;

  always @(posedge per_clk) begin
    if (!per_rst_n) per_restart = 1'b1;
    if (u_dut.starting) per_restart = 1'b0;
    if (u_dut.rd_open && !rd_was_open) begin
      after_restart = per_restart;
      per_restart   = 1'b0;
    end
    rd_was_open = u_dut.rd_open;
    if (per_rst_n && rec_valid && rec_ready) begin
      if (int'(record.column) != COLUMN) fail($sformatf("record column %0d", record.column));
      if (record.kind == REC_PACKET) begin
        int position;
        position = -1;
        foreach (sent[i]) begin
          if (position < 0 && sent[i].packet.station == record.station
              && sent[i].packet.crossing == record.crossing
              && sent[i].packet.hitmap == record.hitmap
              && sent[i].packet.hit_data == record.hit_data) begin
            position = i;
          end
        end
        if (after_restart && position > 0) begin
          fail($sformatf("packet of crossing %0d delivered ahead of the gap after a restart",
                         record.crossing));
        end
        if (position < 0) begin
          fail($sformatf("packet of crossing %0d delivered but not outstanding", record.crossing));
        end else begin
          if (sent[position].must_lose) fail("packet dropped into a gap was delivered too");
          if (record.base != sent[position].base) begin
            fail($sformatf("packet of crossing %0d carries time base %0d, written in %0d",
                           record.crossing, record.base, sent[position].base));
          end
          seg_delivered_hits += sent[position].hits;
          total_delivered++;
          base_delivered[record.base]++;
          sent.delete(position);
        end
        after_restart = 1'b0;
      end else begin
        int         packets;
        int         hits;
        int         covered_hits;
        oq_record_t gap_counts;
        covered_hits = 0;
        packets = int'(gap_packets(record.hit_data));
        hits    = int'(gap_hits(record.hit_data));
        total_gaps++;
        gap_counts = make_gap('0, '0, GAP_COUNT_W'(packets), GAP_COUNT_W'(hits));
        if (record.hit_data != gap_counts.hit_data) begin
          fail("gap record with hit data beside its counts");
        end
        // A saturated packet count covers every outstanding packet, because
        // the saturation run drains as soon as it stops dropping
        if (packets == GAP_MAX && sent.size() >= GAP_MAX) begin
          packets = sent.size();
          saturated_gaps++;
        end
        if (packets == 0 || packets > sent.size()) begin
          fail($sformatf("gap of %0d packets with %0d outstanding", packets, sent.size()));
        end else begin
          if (sent[0].packet.crossing != record.crossing) begin
            fail($sformatf("gap first loss %0d, expected %0d", record.crossing,
                           sent[0].packet.crossing));
          end
          if (record.base != sent[0].base) begin
            fail($sformatf("gap carries time base %0d, first loss in %0d", record.base,
                           sent[0].base));
          end
          covered_hits = 0;
          repeat (packets) begin
            covered_hits += sent[0].hits;
            void'(sent.pop_front());
          end
          // Both counts saturate at the top of their 16 bits
          if (hits != ((covered_hits > GAP_MAX) ? GAP_MAX : covered_hits)) begin
            fail($sformatf("gap of %0d packets counts %0d hits, expected %0d", packets, hits,
                           covered_hits));
          end
          if (covered_hits > GAP_MAX) saturated_gaps++;
        end
        seg_gap_packets   += packets;
        after_restart      = 1'b0;
        seg_gap_hits      += covered_hits;
        total_gap_packets += packets;
      end
    end
    rec_ready <= (int'($urandom_range(99)) < ready_load);
  end

  // ---------------------------------------------------------------------------
  // Resets
  // ---------------------------------------------------------------------------

  // Time-base number as the top steps it, in the first cycle of a bx reset,
  // cleared only while both resets are asserted
  bit base_running = 1'b0;

  always @(posedge bx_clk) begin
    if (!per_rst_n && !bx_rst_n) begin
      base         <= '0;
      base_running <= 1'b0;
    end else begin
      base_running <= bx_rst_n;
      if (!bx_rst_n && base_running) base <= base + 1'b1;
    end
  end

  // Drops while the buffer is open, sampled between edges
  int drops_while_open = 0;

  always @(negedge bx_clk) begin
    if (bx_rst_n && u_dut.fifo_wr_open && overflow_packets_inc) drops_while_open++;
  end

  // Watchdog
  int bx_cycle = 0;

  always @(posedge bx_clk) begin
    bx_cycle++;
    if (bx_cycle > WATCHDOG) begin
      $display("TEST FAILED: watchdog expired");
      $fatal(1, "cycle watchdog");
    end
  end

  always @(posedge per_clk) begin
    if (!per_rst_n && rec_valid) fail("record offered during the periphery reset");
  end

  task automatic bx_reset(int cycles);
    seg_bx_reset = 1'b1;
    @(negedge bx_clk);
    bx_rst_n = 1'b0;
    repeat (cycles) @(negedge bx_clk);
    bx_rst_n = 1'b1;
  endtask

  task automatic per_reset(int cycles);
    @(negedge per_clk);
    per_rst_n = 1'b0;
    repeat (cycles) @(negedge per_clk);
    per_rst_n = 1'b1;
  endtask

  task automatic wait_open();
    int guard;
    guard = 0;
    while (!(u_dut.fifo_wr_open && u_dut.rd_open)) begin
      @(posedge bx_clk);
      guard++;
      if (guard > 100) begin
        fail("buffer did not reopen after a reset");
        return;
      end
    end
  endtask

  // ---------------------------------------------------------------------------
  // Sequences
  // ---------------------------------------------------------------------------

  task automatic clear_segment();
    seg_delivered_hits   = 0;
    seg_gap_packets      = 0;
    seg_gap_hits         = 0;
    seg_hits_inc         = 0;
    seg_overflow_packets = 0;
    seg_overflow_hits    = 0;
    seg_bx_reset         = 1'b0;
  endtask

  task automatic drain(string name);
    bus_quiet  = 1'b1;
    ready_load = 100;
    repeat (EOC_DEPTH + 40) @(posedge bx_clk);
    if (sent.size() != 0) begin
      fail($sformatf("%s: %0d packets neither delivered nor in a gap", name, sent.size()));
      sent.delete();
    end
    if (!seg_bx_reset) begin
      if (seg_overflow_packets != seg_gap_packets) begin
        fail($sformatf("%s: overflow counted %0d packets, gap records %0d", name,
                       seg_overflow_packets, seg_gap_packets));
      end
      if (seg_overflow_hits != seg_gap_hits) begin
        fail($sformatf("%s: overflow counted %0d hits, gap records %0d", name,
                       seg_overflow_hits, seg_gap_hits));
      end
      if (seg_hits_inc < seg_delivered_hits
          || seg_hits_inc > seg_delivered_hits + seg_gap_hits) begin
        fail($sformatf("%s: %0d hits written, %0d delivered, %0d in gaps", name, seg_hits_inc,
                       seg_delivered_hits, seg_gap_hits));
      end
    end
    $display("%s: gap packets %0d, delivered hits %0d", name, seg_gap_packets,
             seg_delivered_hits);
    clear_segment();
    bus_quiet = 1'b0;
  endtask

  task automatic run(int cycles);
    repeat (cycles) @(posedge bx_clk);
  endtask

  // Gap priority, walk slot and count, start flag, start queue head and count
  localparam int CONTROL_W = 1 + $clog2(EOC_DEPTH) + $clog2(EOC_DEPTH) + 1 + 1 + 2 + 3;

  logic [PTR_W-1:0]     upset_value;
  logic [CONTROL_W-1:0] upset_control;

  task automatic inject(bit write_side);
    int count_start;
    count_start = upsets;
    if (write_side) begin
      @(posedge bx_clk);
      #1;
      if ($urandom_range(1) == 0) begin
        upset_value = u_dut.u_fifo.u_write.u_ptr.copy1_r ^ PTR_W'(1 << $urandom_range(PTR_W - 1));
        force u_dut.u_fifo.u_write.u_ptr.copy1_r = upset_value;
      end else begin
        upset_control = u_dut.u_control.copy2_r ^ CONTROL_W'(1 << $urandom_range(CONTROL_W - 1));
        force u_dut.u_control.copy2_r = upset_control;
      end
      @(negedge bx_clk);
      release u_dut.u_fifo.u_write.u_ptr.copy1_r;
      release u_dut.u_control.copy2_r;
      repeat (3) @(posedge bx_clk);
      if (upsets - count_start != 1) begin
        fail($sformatf("upset reported in %0d cycles, expected one", upsets - count_start));
      end
    end else begin
      count_start = rd_upsets;
      @(posedge per_clk);
      #1;
      upset_value = u_dut.u_fifo.u_read.u_ptr.copy0_r ^ PTR_W'(1 << $urandom_range(PTR_W - 1));
      force u_dut.u_fifo.u_read.u_ptr.copy0_r = upset_value;
      @(negedge per_clk);
      release u_dut.u_fifo.u_read.u_ptr.copy0_r;
      repeat (3) @(posedge bx_clk);
      if (rd_upsets - count_start != 1) begin
        fail($sformatf("read-side upset reported in %0d cycles, expected one",
                       rd_upsets - count_start));
      end
    end
  endtask

  // The last stage of one copy reads reset for one edge
  task automatic sync_upset(int variant);
    case (variant)
      0: force u_dut.u_per_rst_sync.sync0 = 1'b0;
      1: force u_dut.u_per_rst_sync.sync2 = 1'b0;
      2: force u_dut.u_fifo.g_keep_session.u_rd_rst_sync.sync1 = 1'b0;
      default: force u_dut.u_fifo.g_keep_session.u_rd_rst_sync.sync0 = 1'b0;
    endcase
    @(negedge bx_clk);
    release u_dut.u_per_rst_sync.sync0;
    release u_dut.u_per_rst_sync.sync2;
    release u_dut.u_fifo.g_keep_session.u_rd_rst_sync.sync1;
    release u_dut.u_fifo.g_keep_session.u_rd_rst_sync.sync0;
  endtask

  // ---------------------------------------------------------------------------
  // Main
  // ---------------------------------------------------------------------------

  initial begin
    bx_rst_n   = 1'b0;
    per_rst_n  = 1'b0;
    bus_valid  = 1'b0;
    bus_packet = '0;
    rec_ready  = 1'b0;
    clear_segment();
    repeat (4) @(posedge bx_clk);
    fork
      bx_reset(2);
      per_reset(5);
    join
    wait_open();
    drain("start");

    // Random traffic with backpressure
    bus_load   = 30;
    ready_load = 20;
    run(400);
    bus_load   = 60;
    ready_load = 5;
    run(400);
    drain("random traffic");

    // Peak rate, no upset may be reported
    bus_load   = 11;
    ready_load = 100;
    run(2000);
    bus_load   = 100;
    run(100);
    drain("peak rate");
    if (upsets != 0) fail($sformatf("%0d upsets reported without injection", upsets));
    if (rd_upsets != 0) begin
      fail($sformatf("%0d read-side upsets reported without injection", rd_upsets));
    end

    // Overflow, then drain while packets are due
    for (int round = 0; round < 6; round++) begin
      bus_load   = 70;
      ready_load = 0;
      run(60);
      bus_load   = (round % 2 == 0) ? 100 : 80;
      ready_load = 2 + round;
      run(300);
    end
    drain("overflow draining");

    // Upsets in one pointer copy during overflow
    bus_load   = 90;
    ready_load = 0;
    run(40);
    repeat (8) inject(1'b1);
    repeat (3) inject(1'b0);
    ready_load = 3;
    run(60);
    repeat (8) inject(1'b1);
    repeat (3) inject(1'b0);
    drain("upsets");

    // Periphery reset alone, one cycle upward
    for (int length = 1; length <= 8; length++) begin
      bus_load   = 50;
      ready_load = (length % 2 == 0) ? 5 : 60;
      run(int'($urandom_range(10, 40)));
      ready_load = 100;
      per_reset(length);
      wait_open();
    end
    repeat (8) begin
      bus_load   = 60;
      ready_load = int'($urandom_range(1, 40));
      run(int'($urandom_range(5, 60)));
      per_reset(int'($urandom_range(1, 200)));
      ready_load = 100;
      wait_open();
    end
    drain("periphery resets");

    // bx reset alone, one cycle upward
    for (int length = 1; length <= 8; length++) begin
      bus_load   = 50;
      ready_load = 10;
      run(int'($urandom_range(10, 40)));
      bus_load = 100;
      bx_reset(length);
      wait_open();
      bus_load = 50;
      run(20);
    end
    drain("bx resets");

    // Packets of the new time base due before the buffer has reopened after
    // a bx reset wait in the start queue and are all delivered
    for (int length = 1; length <= 4; length++) begin
      int dropped_before;
      bus_load   = 0;
      ready_load = 100;
      run(30);
      dropped_before = seg_overflow_packets;
      bx_reset(length);
      bus_load = 100;
      run(4);
      bus_load = 0;
      if (u_dut.fifo_wr_open) fail("buffer open too early to test the start queue");
      wait_open();
      run(20);
      if (seg_overflow_packets != dropped_before) begin
        fail($sformatf("%0d packets dropped while the buffer reopened",
                       seg_overflow_packets - dropped_before));
      end
    end
    drain("start queue");

    // A full start queue takes the packet due in each cycle in which it
    // writes its head, from the reopening on, so no packet is dropped while
    // the buffer is open
    for (int length = 1; length <= 3; length++) begin
      bus_load   = 100;
      ready_load = 0;
      run(EOC_DEPTH + 4);
      bx_reset(length);
      run(12);
      if (u_dut.start_count != 3'(4)) fail("start queue not full under the stall");
      drops_while_open = 0;
      ready_load = 100;
      wait_open();
      run(40);
      bus_load = 0;
      run(10);
      if (drops_while_open != 0) begin
        fail($sformatf("%0d packets dropped beside a full start queue writing its head",
                       drops_while_open));
      end
      drain($sformatf("start queue freed under load %0d", length));
    end

    // bx reset while the read side is stalled with the buffer full and a gap
    // pending. The buffer is read out under its old time base once the read
    // side is released, and the packets that arrive meanwhile wait in the
    // start queue or join the gap.
    for (int variant = 0; variant < 8; variant++) begin
      int       held_before;
      oq_base_t held_base;
      bus_load   = 100;
      ready_load = 0;
      run(EOC_DEPTH + 10 + variant);
      bus_load    = 60;
      held_base   = base;
      held_before = base_delivered[held_base];
      bx_reset(1 + variant % 3);
      run(10 + 5 * variant);
      case (variant)
        2, 3: begin
          bx_reset(1 + variant % 2);
          run(12);
        end
        4: begin
          ready_load = 3;
          run(4);
          per_reset(3);
          ready_load = 0;
          run(10);
        end
        5: begin
          ready_load = 5;
          run(2);
          bx_reset(2);
          ready_load = 0;
          run(8);
        end
        default: ;
      endcase
      if (variant < 4 && sent.size() < EOC_DEPTH + 10) begin
        fail($sformatf("only %0d packets outstanding under the stall", sent.size()));
      end
      ready_load = (variant % 2 == 0) ? 100 : 7;
      wait_open();
      run(30);
      if (variant != 4 && base_delivered[held_base] - held_before < EOC_DEPTH) begin
        fail($sformatf("%0d packets of the old time base delivered, the buffer held %0d",
                       base_delivered[held_base] - held_before, EOC_DEPTH));
      end
      drain($sformatf("bx reset under stall %0d", variant));
    end

    // One copy of a periphery-reset synchronizer reads reset inside a bx
    // reset, with the buffer, the start queue and the gap all holding
    // packets. Nothing kept may be lost, and outside a reset the upset is
    // counted once.
    for (int variant = 0; variant < 4; variant++) begin
      int count_start;
      bus_load   = 100;
      ready_load = 0;
      run(EOC_DEPTH + 8);
      fork
        bx_reset(12);
        begin
          repeat (6) @(negedge bx_clk);
          sync_upset(variant);
        end
      join
      ready_load = 100;
      wait_open();
      run(20);
      drain($sformatf("synchronizer upset in a bx reset %0d", variant));
      count_start = upsets;
      @(negedge bx_clk);
      sync_upset(variant);
      repeat (4) @(posedge bx_clk);
      if (upsets - count_start != 1) begin
        fail($sformatf("synchronizer upset reported in %0d cycles, expected one",
                       upsets - count_start));
      end
    end

    // Counts of one gap beyond 16 bits
    bus_load   = 100;
    ready_load = 0;
    run(9000);
    drain("hit count saturation");
    if (saturated_gaps != 1) fail("no gap record reached the hit count limit");
    bus_load   = 100;
    ready_load = 0;
    run(GAP_MAX + 500);
    drain("packet count saturation");
    if (saturated_gaps != 3) fail("no gap record reached the packet count limit");

    // Changing clock phase
    jitter = 200;
    bus_load   = 40;
    ready_load = 10;
    run(600);
    repeat (4) begin
      run(int'($urandom_range(5, 60)));
      per_reset(int'($urandom_range(1, 4)));
      wait_open();
    end
    drain("jitter");
    jitter = 0;

    $display("sent %0d, delivered %0d, lost %0d in %0d gap records", total_sent,
             total_delivered, total_gap_packets, total_gaps);
    if (total_gaps == 0 || total_delivered == 0) fail("no gap record or no packet delivered");
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED: %0d errors", errors);
      $fatal(1, "errors");
    end
    $finish;
  end

endmodule

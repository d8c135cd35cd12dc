// =============================================================================
// tb_seu.sv : counter bank and scrubber testbench
// =============================================================================

`timescale 1ps / 1ps

module tb_seu;
  import oq_pkg::*;

  // ---------------------------------------------------------------------------
  // Settings
  // ---------------------------------------------------------------------------

  localparam int LOST_W      = 16;
  localparam int UPSET_W     = 3;
  localparam int BX_SOURCES  = 3;
  localparam int PER_SOURCES = 2;
  localparam int BX_HALF     = 12_500;
  localparam int PER_HALF    = 1_302;
  localparam int ACK_BX      = 3;
  localparam int ACK_PER_MAX = 8;
  localparam int PER_SETTLE  = 8;
  localparam int WATCHDOG    = 1_000_000;
  localparam int RANDOM_OPS  = 3000;

  localparam longint COUNT_MAX = 64'hFFFF_FFFF;

  // Counter numbering of the models: column C counter K is 8 C + K, the bx
  // chip-wide counters follow at BX_BASE, the totals of the column counters
  // at TOTAL_BASE and the periphery ones at PER_BASE
  localparam int BX_BASE     = 8 * N_SP_COLS;
  localparam int TOTAL_BASE  = BX_BASE + 8;
  localparam int TOTALS      = 4;
  localparam int PER_BASE    = TOTAL_BASE + 8;
  localparam int N_MODEL     = PER_BASE + 8;
  localparam int K_HITS      = 0;
  localparam int K_LOST      = 1;
  localparam int K_OVF_PKT   = 2;
  localparam int K_OVF_HITS  = 3;
  localparam int K_UPSETS    = 4;
  localparam int K_LATE      = 5;
  localparam int K_UNMATCHED = 6;
  localparam int REFUSED_W   = $clog2(TRIG_PENDING + 1);

  // ---------------------------------------------------------------------------
  // Clocks and DUT
  // ---------------------------------------------------------------------------

  logic bx_clk;
  logic per_clk;
  initial begin
    bx_clk  = 1'b0;
    per_clk = 1'b0;
  end
  always #(BX_HALF) bx_clk = ~bx_clk;
  always #(PER_HALF) per_clk = ~per_clk;

  logic                              bx_rst_n;
  logic                              per_rst_n;
  logic [STATION_W-1:0]              scrub_station;
  logic [N_SP_COLS-1:0][HITS_W-1:0]  hits_inc;
  logic [N_SP_COLS-1:0][LOST_W-1:0]  lost_inc;
  logic [N_SP_COLS-1:0]              ovf_pkt_inc;
  logic [N_SP_COLS-1:0][HITS_W-1:0]  ovf_hits_inc;
  logic [N_SP_COLS-1:0][UPSET_W-1:0] col_upset_inc;
  logic [N_SP_COLS-1:0]              eoc_upset;
  logic [BX_SOURCES-1:0]             bx_upset;
  logic [5:0]                        fast;
  logic                              cnt_req;
  logic                              cnt_write;
  logic [CNT_ADDR_W-1:0]             cnt_addr;
  logic [15:0]                       cnt_wdata;
  logic                              cnt_ack;
  logic [15:0]                       cnt_rdata;
  logic                              late_inc;
  logic [COL_W-1:0]                  late_column;
  logic                              loss_inc;
  logic [GAP_COUNT_W-1:0]            loss_packets;
  logic [GAP_COUNT_W-1:0]            loss_hits;
  logic                              frame_loss_inc;
  logic [GAP_COUNT_W-1:0]            frame_loss_packets;
  logic [GAP_COUNT_W-1:0]            frame_loss_hits;
  logic [1:0]                        sorter_upset;
  logic [N_SP_COLS-1:0]              eoc_rd_upset;
  logic [PER_SOURCES-1:0]            per_upset;
  logic [3:0]                        trigger_inc;
  logic [REFUSED_W-1:0]              refused_inc;
  logic [COL_W-1:0]                  unmatched_column;

  oq_seu #(
    .LOST_W           (LOST_W),
    .UPSET_W          (UPSET_W),
    .BX_UPSET_SOURCES (BX_SOURCES),
    .PER_UPSET_SOURCES(PER_SOURCES)
  ) u_dut (
    .i_bx_clk              (bx_clk),
    .i_bx_rst_n            (bx_rst_n),
    .o_scrub_station       (scrub_station),
    .i_hits_inc            (hits_inc),
    .i_lost_hits_inc       (lost_inc),
    .i_overflow_packets_inc(ovf_pkt_inc),
    .i_overflow_hits_inc   (ovf_hits_inc),
    .i_column_upset_inc    (col_upset_inc),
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
    .i_sorter_upset_inc    (sorter_upset),
    .i_eoc_rd_upset        (eoc_rd_upset),
    .i_per_upset           (per_upset),
    .i_trigger_accepted_inc(trigger_inc[0]),
    .i_trigger_refused_inc (refused_inc),
    .i_unmatched_inc       (trigger_inc[2]),
    .i_unmatched_column    (unmatched_column),
    .i_truncated_inc       (trigger_inc[3]),
    .i_truncated_packets_inc(trigger_inc[1])
  );

  // ---------------------------------------------------------------------------
  // Errors
  // ---------------------------------------------------------------------------

  int errors;
  int error_prints;
  int checks;

  function automatic void fail(string message);
    errors++;
    if (error_prints < 40) begin
      error_prints++;
      $error("%s", message);
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Counter models
  // ---------------------------------------------------------------------------

  longint      model[N_MODEL];
  bit          latch_known;
  logic [15:0] latch;
  longint      last_per_change;
  int          scrub_model;
  bit          bx_started;
  bit          per_started;
  longint      bx_edge;

  // Stimulus switches
  bit     bx_traffic;
  bit     per_traffic;
  bit     saturate_lost;
  bit     saturate_loss;
  bit     saturate_total;
  bit     every_column;
  int     scrub_upsets;

  function automatic longint add(longint value, longint amount);
    return (value + amount > COUNT_MAX) ? COUNT_MAX : value + amount;
  endfunction

  function automatic bit is_per(int id);
    return id >= PER_BASE || (id < BX_BASE && (id % 8 == K_LATE || id % 8 == K_UNMATCHED));
  endfunction

  function automatic void clear_domain(bit periphery);
    for (int id = 0; id < N_MODEL; id++) if (is_per(id) == periphery) model[id] = 0;
  endfunction

  // Counter behind an offset of the counter range, or -1 for an unlisted one
  function automatic int counter_of(int offset);
    int column;
    int kind;
    if (offset < 16'h1000) begin
      column = offset / 16;
      kind   = (offset % 16) / 2;
      if (column >= N_SP_COLS || kind > K_UNMATCHED) return -1;
      return 8 * column + kind;
    end
    if (offset >= 16'h1000 && offset <= 16'h100D) return BX_BASE + (offset - 16'h1000) / 2;
    if (offset >= 16'h1010 && offset <= 16'h1017) return TOTAL_BASE + (offset - 16'h1010) / 2;
    if (offset >= 16'h1100 && offset <= 16'h110F) return PER_BASE + (offset - 16'h1100) / 2;
    return -1;
  endfunction

  // bx increments of the cycle ending at this edge
  always @(posedge bx_clk) begin
    longint upsets;
    longint sums[TOTALS];
    bx_edge++;
    if (bx_edge > WATCHDOG) begin
      $display("TEST FAILED: watchdog after %0d bx cycles", bx_edge);
      $fatal(1, "watchdog");
    end

    // Scrubber walk
    if (bx_started) begin
      if (scrub_station !== STATION_W'(scrub_model))
        fail($sformatf("bx edge %0d: scrub station %0d, expected %0d", bx_edge, scrub_station, scrub_model));
      scrub_model = (scrub_model + 1) % N_STATIONS;
    end

    access_edge();

    if (bx_rst_n !== 1'b1) begin
      bx_started  = 1;
      scrub_model = 0;
      clear_domain(0);
      latch_known = 1;
      latch       = 0;
    end else if (bx_started) begin
      sums = '{default: 0};
      for (int c = 0; c < N_SP_COLS; c++) begin
        sums[K_HITS]     += hits_inc[c];
        sums[K_LOST]     += lost_inc[c];
        sums[K_OVF_PKT]  += ovf_pkt_inc[c];
        sums[K_OVF_HITS] += ovf_hits_inc[c];
        model[8*c+K_HITS]     = add(model[8*c+K_HITS], hits_inc[c]);
        model[8*c+K_LOST]     = add(model[8*c+K_LOST], lost_inc[c]);
        model[8*c+K_OVF_PKT]  = add(model[8*c+K_OVF_PKT], ovf_pkt_inc[c]);
        model[8*c+K_OVF_HITS] = add(model[8*c+K_OVF_HITS], ovf_hits_inc[c]);
        model[8*c+K_UPSETS]   = add(model[8*c+K_UPSETS], longint'(col_upset_inc[c]) + eoc_upset[c]);
      end
      for (int k = 0; k < TOTALS; k++) model[TOTAL_BASE+k] = add(model[TOTAL_BASE+k], sums[k]);
      upsets = $countones(bx_upset) + scrub_upsets;
      scrub_upsets = 0;
      model[BX_BASE+0] = add(model[BX_BASE+0], upsets);
      for (int i = 0; i < 6; i++) model[BX_BASE+1+i] = add(model[BX_BASE+1+i], fast[i]);
    end
  end

  // Periphery increments, each with the time it was counted
  longint per_count_time[N_MODEL];

  // Cycles in which the sorter and the framer both report a loss
  int     loss_meetings;

  always @(posedge per_clk) begin
    longint upsets;
    if (per_rst_n !== 1'b1) begin
      per_started = 1;
      clear_domain(1);
    end else if (per_started) begin
      if (late_inc) model[8*late_column+K_LATE] = add(model[8*late_column+K_LATE], 1);
      if (loss_inc) begin
        model[PER_BASE+1] = add(model[PER_BASE+1], loss_packets);
        model[PER_BASE+2] = add(model[PER_BASE+2], loss_hits);
      end
      if (frame_loss_inc) begin
        model[PER_BASE+1] = add(model[PER_BASE+1], frame_loss_packets);
        model[PER_BASE+2] = add(model[PER_BASE+2], frame_loss_hits);
      end
      loss_meetings += int'(loss_inc && frame_loss_inc && !saturate_loss);
      upsets = sorter_upset + $countones(eoc_rd_upset) + $countones(per_upset);
      model[PER_BASE+0] = add(model[PER_BASE+0], upsets);
      model[PER_BASE+3] = add(model[PER_BASE+3], trigger_inc[0]);
      model[PER_BASE+4] = add(model[PER_BASE+4], refused_inc);
      model[PER_BASE+5] = add(model[PER_BASE+5], trigger_inc[2]);
      model[PER_BASE+6] = add(model[PER_BASE+6], trigger_inc[3]);
      model[PER_BASE+7] = add(model[PER_BASE+7], trigger_inc[1]);
      if (trigger_inc[2]) begin
        model[8*unmatched_column+K_UNMATCHED] = add(model[8*unmatched_column+K_UNMATCHED], 1);
      end
      if (late_inc || loss_inc || frame_loss_inc || upsets != 0 || trigger_inc != 0 || refused_inc != 0) last_per_change = $time;
    end
  end

  // ---------------------------------------------------------------------------
  // Access port model
  // ---------------------------------------------------------------------------

  // A bx access is answered at edge R + 3 and a periphery one by R + 8. The
  // expected word is fixed at the request edge, before its own increments.
  bit          pending;
  longint      pending_edge;
  int          pending_id;
  bit          pending_per;
  bit          pending_check;
  logic [15:0] pending_data;
  bit          per_path_down;
  int          acks;

  task automatic access_edge();
    logic [15:0] data;
    int          offset;
    int          id;
    longint      value;

    // Acknowledge
    if (pending) begin
      if (cnt_ack === 1'b1) begin
        acks++;
        if (!pending_per && bx_edge != pending_edge + ACK_BX)
          fail($sformatf("access at edge %0d acknowledged at %0d, expected %0d", pending_edge, bx_edge,
                         pending_edge + ACK_BX));
        if (pending_check && cnt_rdata !== pending_data)
          fail($sformatf("access at edge %0d to offset %h read %h, expected %h", pending_edge, cnt_addr,
                         cnt_rdata, pending_data));
        pending = 0;
      end else if (bx_edge > pending_edge + (pending_per ? ACK_PER_MAX : ACK_BX)) begin
        fail($sformatf("access at edge %0d not acknowledged by edge %0d", pending_edge, bx_edge));
        pending = 0;
      end
    end else if (cnt_ack === 1'b1 && bx_started) begin
      fail($sformatf("bx edge %0d: acknowledge without an access", bx_edge));
    end

    if (cnt_req !== 1'b1 || bx_rst_n !== 1'b1) return;
    if (pending) fail($sformatf("bx edge %0d: access while another is open", bx_edge));
    checks++;
    offset        = int'(cnt_addr);
    id            = counter_of(offset);
    pending       = 1;
    pending_edge  = bx_edge;
    pending_per   = 0;
    pending_check = !cnt_write;
    pending_data  = 16'h0000;

    // Clear
    if (cnt_write) begin
      if (offset == 16'h1F00) begin
        if (cnt_wdata[0]) clear_domain(0);
        if (cnt_wdata[1]) begin
          pending_per = 1;
          if (!per_path_down) clear_domain(1);
        end
      end
      return;
    end

    // High half from the latch, low half and the latch from the counter.
    // An unlisted odd address may read the latch or 0, so it is not checked.
    if (offset % 2 == 1) begin
      pending_check = latch_known && counter_of(offset - 1) >= 0;
      pending_data  = latch;
      return;
    end
    if (id < 0) begin
      latch_known = 0;
      return;
    end
    pending_per = is_per(id);
    value       = (pending_per && per_path_down) ? 0 : model[id];
    if (pending_per && $time - last_per_change < PER_SETTLE * 2 * PER_HALF) begin
      pending_check = 0;
      latch_known   = 0;
    end else begin
      pending_data = value[15:0];
      latch        = value[31:16];
      latch_known  = 1;
    end
  endtask

  // ---------------------------------------------------------------------------
  // Stimulus
  // ---------------------------------------------------------------------------

  // Increments after every edge
  always @(negedge bx_clk) begin
    for (int c = 0; c < N_SP_COLS; c++) begin
      hits_inc[c]      = bx_traffic && $urandom_range(3) == 0 ? HITS_W'($urandom_range(SP_PIXELS)) : '0;
      lost_inc[c]      = (saturate_lost && c == 0) || saturate_total ? '1 :
                         bx_traffic && $urandom_range(7) == 0 ? LOST_W'($urandom_range(40)) : '0;
      ovf_pkt_inc[c]   = bx_traffic && $urandom_range(15) == 0;
      ovf_hits_inc[c]  = ovf_pkt_inc[c] ? HITS_W'($urandom_range(SP_PIXELS, 1)) : '0;
      col_upset_inc[c] = bx_traffic && $urandom_range(15) == 0 ? UPSET_W'($urandom) : '0;
      eoc_upset[c]     = bx_traffic && $urandom_range(7) == 0;
      if (every_column) begin
        hits_inc[c]     = HITS_W'(SP_PIXELS);
        lost_inc[c]     = '1;
        ovf_pkt_inc[c]  = 1'b1;
        ovf_hits_inc[c] = HITS_W'(SP_PIXELS);
      end
    end
    bx_upset = bx_traffic ? BX_SOURCES'($urandom) & BX_SOURCES'($urandom) : '0;
    fast     = bx_traffic ? 6'($urandom) : '0;
  end

  always @(negedge per_clk) begin
    late_inc     = per_traffic && $urandom_range(3) == 0;
    late_column  = COL_W'($urandom_range(N_SP_COLS - 1));
    loss_inc     = saturate_loss || (per_traffic && $urandom_range(15) == 0);
    loss_packets = saturate_loss ? '1 : GAP_COUNT_W'($urandom_range(20));
    loss_hits    = saturate_loss ? '1 : GAP_COUNT_W'($urandom_range(60));
    frame_loss_inc     = saturate_loss || (per_traffic && $urandom_range(7) == 0);
    frame_loss_packets = saturate_loss ? '1 : GAP_COUNT_W'($urandom_range(1, 3));
    frame_loss_hits    = saturate_loss ? '1 : GAP_COUNT_W'($urandom);
    sorter_upset = per_traffic ? 2'($urandom) : '0;
    eoc_rd_upset = per_traffic && $urandom_range(3) == 0 ? N_SP_COLS'($urandom) : '0;
    per_upset    = per_traffic ? PER_SOURCES'($urandom) : '0;
    trigger_inc  = per_traffic ? 4'($urandom) : '0;
    refused_inc  = per_traffic && $urandom_range(7) == 0 ? REFUSED_W'($urandom_range(TRIG_PENDING)) : '0;
    unmatched_column = COL_W'($urandom_range(N_SP_COLS - 1));
  end

  // One access, requested for one cycle, then the acknowledge awaited
  task automatic access(bit write, int offset, logic [15:0] wdata = 16'h0000);
    @(negedge bx_clk);
    cnt_req   = 1'b1;
    cnt_write = write;
    cnt_addr  = CNT_ADDR_W'(offset);
    cnt_wdata = wdata;
    @(negedge bx_clk);
    cnt_req = 1'b0;
    while (pending) @(negedge bx_clk);
  endtask

  function automatic int column_offset(int column, int kind, int half);
    return 16 * column + 2 * kind + half;
  endfunction

  // Periphery counters are read with their increments paused, so the word
  // is exact
  task automatic per_quiet(bit quiet);
    per_traffic = !quiet;
    if (quiet) repeat (2 * PER_SETTLE) @(posedge per_clk);
  endtask

  task automatic read_counter(int offset);
    access(0, offset);
    access(0, offset + 1);
  endtask

  task automatic read_everything();
    for (int c = 0; c < N_SP_COLS; c++) begin
      for (int k = 0; k <= K_UNMATCHED; k++) read_counter(column_offset(c, k, 0));
    end
    for (int i = 0; i < 7; i++) read_counter(16'h1000 + 2 * i);
    for (int i = 0; i < TOTALS; i++) read_counter(16'h1010 + 2 * i);
    for (int i = 0; i < 8; i++) read_counter(16'h1100 + 2 * i);
  endtask

  task automatic bx_reset(int cycles);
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

  // ---------------------------------------------------------------------------
  // Cases
  // ---------------------------------------------------------------------------

  task automatic random_accesses(int count);
    int draw;
    int column;
    repeat (count) begin
      draw   = $urandom_range(99);
      column = $urandom_range(N_SP_COLS + 1);
      if (draw < 45) begin
        read_counter(column_offset(column, $urandom_range(7), 0));
      end else if (draw < 60) begin
        access(0, column_offset(column, $urandom_range(7), $urandom_range(1)));
      end else if (draw < 70) begin
        read_counter(16'h1000 + 2 * $urandom_range(15));
      end else if (draw < 80) begin
        per_quiet(1);
        read_counter(($urandom_range(1) ? 16'h1100 + 2 * $urandom_range(7) :
                      column_offset(column, $urandom_range(K_UNMATCHED, K_LATE), 0)));
        per_quiet(0);
      end else if (draw < 85) begin
        access(0, $urandom_range(16'h1FFF));
      end else if (draw < 88) begin
        access(1, $urandom_range(16'h1EFF), 16'($urandom));
      end else if (draw < 92) begin
        access(1, 16'h1F00, 16'h0001);
      end else if (draw < 94) begin
        per_quiet(1);
        access(1, 16'h1F00, 16'($urandom_range(3)));
        per_quiet(0);
      end else begin
        // Low half of one counter, then another's low half, then a high half
        access(0, column_offset(column, K_HITS, 0));
        access(0, 16'h1000 + 2 * $urandom_range(10));
        access(0, column_offset(column, K_HITS, 1));
      end
      repeat ($urandom_range(3)) @(negedge bx_clk);
    end
  endtask

  // LOST_HITS of column 0 and PER_LOST_HITS run into saturation
  task automatic saturation();
    bx_traffic    = 0;
    per_traffic   = 0;
    saturate_lost = 1;
    saturate_loss = 1;
    repeat (65540) @(negedge bx_clk);
    saturate_loss = 0;
    repeat (2 * PER_SETTLE) @(posedge per_clk);
    read_counter(column_offset(0, K_LOST, 0));
    read_counter(16'h1104);
    read_counter(16'h1102);
    if (model[K_LOST] != COUNT_MAX || model[PER_BASE+2] != COUNT_MAX)
      fail("saturation: the model did not saturate, the case is too short");
    repeat (200) @(negedge bx_clk);
    saturate_lost = 0;
    read_counter(column_offset(0, K_LOST, 0));
    access(1, 16'h1F00, 16'h0003);
    read_counter(column_offset(0, K_LOST, 0));
    read_counter(16'h1104);
    bx_traffic  = 1;
    per_traffic = 1;
  endtask

  // Resets of one domain under traffic, the counters read in the first
  // access after each; a periphery access while its path is in reset reads 0
  task automatic resets();
    repeat (300) @(negedge bx_clk);
    bx_reset(3);
    read_counter(column_offset(1, K_HITS, 0));
    read_counter(16'h1010);
    per_quiet(1);
    read_counter(16'h1100);
    per_quiet(0);
    repeat (300) @(negedge bx_clk);

    per_quiet(1);
    per_reset(5);
    read_counter(16'h1100);
    read_counter(column_offset(2, K_LATE, 0));
    per_quiet(0);
    read_counter(column_offset(2, K_HITS, 0));
    for (int i = 0; i < TOTALS; i++) read_counter(16'h1010 + 2 * i);
    repeat (300) @(negedge bx_clk);

    // Access while the periphery is held in reset: zero and the latch zeroed
    per_quiet(1);
    fork
      per_reset(400);
      begin
        repeat (2) @(negedge bx_clk);
        per_path_down = 1;
        read_counter(16'h1100);
        access(0, column_offset(3, K_HITS, 1));
        access(1, 16'h1F00, 16'h0002);
        per_path_down = 0;
      end
    join
    per_quiet(0);
    repeat (100) @(negedge bx_clk);
  endtask

  // One copy of the scrubber position upset: the walk goes on unchanged
  // and BX_UPSETS counts it once
  task automatic scrubber_upsets();
    int    found[$];
    string fragments[$];
    bit    done;
    fragments = '{"tb_seu.u_dut.", "scrub"};
    oq_upset_pkg::find(fragments, found);
    if (found.size() == 0) begin
      fail("no triplicated scrubber position found");
      return;
    end
    bx_traffic = 0;
    repeat (4) @(negedge bx_clk);
    for (int i = 0; i < 6; i++) begin
      @(negedge bx_clk);
      oq_upset_pkg::flip(found[0], i % 3, $urandom_range(oq_upset_pkg::widths[found[0]] - 1), done);
      if (!done) fail("scrubber copy not flipped");
      scrub_upsets = 1;
      repeat (5) @(negedge bx_clk);
      read_counter(16'h1000);
    end
    bx_traffic = 1;
  endtask

  // One copy of the bx clear and of the totals' clear upset: no counter is
  // cleared, and BX_UPSETS counts each once
  task automatic clear_upsets();
    string names[2];
    int    found[$];
    string fragments[$];
    bit    done;
    names      = '{".u_bx_clear.", ".u_total_clear."};
    bx_traffic = 0;
    if (model[TOTAL_BASE+K_HITS] == 0 || model[BX_BASE+0] == 0)
      fail("clear upsets: HITS total or BX_UPSETS is zero, so a clear would not show");
    foreach (names[k]) begin
      fragments = '{"tb_seu.u_dut.", names[k]};
      oq_upset_pkg::find(fragments, found);
      if (found.size() != 1) begin
        fail($sformatf("%0d triplicated registers found for %s, expected 1", found.size(), names[k]));
        continue;
      end
      repeat (20) @(negedge bx_clk);
      oq_upset_pkg::flip(found[0], $urandom_range(2), 0, done);
      if (!done) fail($sformatf("%s copy not flipped", names[k]));
      scrub_upsets = 1;
      repeat (5) @(negedge bx_clk);
      read_counter(16'h1000);
    end
    per_quiet(1);
    read_everything();
    per_quiet(0);
    bx_traffic = 1;
  endtask

  // ---------------------------------------------------------------------------
  // Totals of the column counters
  // ---------------------------------------------------------------------------

  // Low half now, high half once the count has carried into it under
  // traffic: the latch must hold the high half of the moment of the low read
  task automatic total_atomic(int total);
    longint low_read;
    int     waited;
    access(0, 16'h1010 + 2 * total);
    low_read = model[TOTAL_BASE+total];
    while (model[TOTAL_BASE+total][31:16] == low_read[31:16] && waited < 40_000) begin
      @(negedge bx_clk);
      waited++;
    end
    access(0, 16'h1010 + 2 * total + 1);
    if (model[TOTAL_BASE+total][31:16] == low_read[31:16])
      fail($sformatf("total %0d: high half did not move while the latch was held", total));
  endtask

  // Every column counts at full increment in one cycle
  task automatic totals_every_column();
    longint expected[TOTALS];
    expected = '{N_SP_COLS * SP_PIXELS, N_SP_COLS * (2 ** LOST_W - 1), N_SP_COLS, N_SP_COLS * SP_PIXELS};
    bx_traffic = 0;
    repeat (4) @(negedge bx_clk);
    access(1, 16'h1F00, 16'h0001);
    repeat (4) @(negedge bx_clk);
    every_column = 1;
    @(negedge bx_clk);
    every_column = 0;
    repeat (4) @(negedge bx_clk);
    for (int i = 0; i < TOTALS; i++) begin
      read_counter(16'h1010 + 2 * i);
      if (model[TOTAL_BASE+i] != expected[i])
        fail($sformatf("total %0d: model holds %0d after one cycle of every column, expected %0d", i,
                       model[TOTAL_BASE+i], expected[i]));
    end
    bx_traffic = 1;
  endtask

  // TOTAL_LOST_HITS saturates while no column counter does, then a clear
  // under traffic restarts it
  task automatic totals_saturation();
    int cycles;
    cycles = int'(COUNT_MAX / (N_SP_COLS * (2 ** LOST_W - 1))) + 8;
    bx_traffic     = 0;
    saturate_total = 1;
    repeat (cycles) @(negedge bx_clk);
    saturate_total = 0;
    read_counter(16'h1012);
    read_counter(column_offset(N_SP_COLS - 1, K_LOST, 0));
    if (model[TOTAL_BASE+K_LOST] != COUNT_MAX || model[8*(N_SP_COLS-1)+K_LOST] == COUNT_MAX)
      fail("total saturation: the total did not saturate alone, the case is wrong");
    bx_traffic = 1;
    repeat (50) @(negedge bx_clk);
    read_counter(16'h1012);
    access(1, 16'h1F00, 16'h0001);
    for (int i = 0; i < TOTALS; i++) read_counter(16'h1010 + 2 * i);
  endtask

  // ---------------------------------------------------------------------------
  // Main
  // ---------------------------------------------------------------------------

  initial begin
    bx_rst_n      = 1'b0;
    per_rst_n     = 1'b0;
    cnt_req       = 1'b0;
    cnt_write     = 1'b0;
    cnt_addr      = '0;
    cnt_wdata     = '0;
    bx_traffic    = 0;
    per_traffic   = 0;
    saturate_lost = 0;
    saturate_loss = 0;
    saturate_total = 0;
    every_column  = 0;
    latch_known   = 0;
    repeat (4) @(negedge bx_clk);
    bx_rst_n  = 1'b1;
    per_rst_n = 1'b1;
    repeat (40) @(negedge bx_clk);

    // Every counter after reset, then under traffic
    per_quiet(1);
    read_everything();
    bx_traffic  = 1;
    per_traffic = 1;
    repeat (500) @(negedge bx_clk);
    per_quiet(1);
    read_everything();
    per_quiet(0);

    random_accesses(RANDOM_OPS);
    totals_every_column();
    for (int i = 0; i < TOTALS; i++) total_atomic(i);
    totals_saturation();
    saturation();
    resets();
    scrubber_upsets();
    clear_upsets();
    random_accesses(RANDOM_OPS / 3);
    per_quiet(1);
    read_everything();

    $display("%0d accesses checked, %0d acknowledged", checks, acks);
    $display("%0d periphery cycles with a sorter and a framer loss together below saturation", loss_meetings);
    if (checks < RANDOM_OPS) fail("too few accesses");
    if (loss_meetings == 0) fail("no sorter and framer loss in one cycle");
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

endmodule

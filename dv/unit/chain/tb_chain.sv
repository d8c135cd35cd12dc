// =============================================================================
// tb_chain.sv : column bus and super-pixels to merge output
// =============================================================================

`timescale 1ps / 1ps

module tb_chain;

  import oq_pkg::*;

  localparam int BX_HALF  = 12_500;
  localparam int PER_HALF = 1_302;
  localparam int CROSSINGS = 6000;
  localparam int WATCHDOG = 20_000;
  localparam int N_STATIONS = 8;
  localparam int N_INPUTS = N_STATIONS * SP_PIXELS;
  localparam int LOST_W = $clog2(2 * N_INPUTS + 1);
  localparam int UPSET_W = $clog2(N_STATIONS + 2);
  localparam int SEND_LIMIT = 48;

  // ---------------------------------------------------------------------------
  // Clocks and design
  // ---------------------------------------------------------------------------

  logic bx_clk = 1'b0;
  logic per_clk = 1'b0;

  always #(BX_HALF) bx_clk = ~bx_clk;
  always #(PER_HALF) per_clk = ~per_clk;

  logic                        rst_n;
  int                          bx_cycle = 0;
  logic                        random_valid;
  oq_bus_packet_t              random_packet;
  oq_time_t                    crossing;
  logic                        bus_valid       [2];
  oq_bus_packet_t              bus_packet      [2];
  logic                        eoc_valid       [2];
  oq_record_t                  eoc_record      [2];
  logic                        eoc_ready       [2];
  logic                        overflow_packet [2];
  logic           [HITS_W-1:0] overflow_hits   [2];
  logic                        merge_valid;
  oq_record_t                  merge_record;
  logic                        merge_ready;
  oq_time_t                    now;

  for (genvar c = 0; c < 2; c++) begin : g_eoc
    /* verilator lint_off PINCONNECTEMPTY */
    oq_eoc #(
        .COLUMN(c)
    ) u_eoc (
        .i_bx_clk              (bx_clk),
        .i_bx_rst_n            (rst_n),
        .i_base                ('0),
        .i_bus_valid           (bus_valid[c]),
        .i_bus_packet          (bus_packet[c]),
        .o_hits_inc            (),
        .o_overflow_packets_inc(overflow_packet[c]),
        .o_overflow_hits_inc   (overflow_hits[c]),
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

  // ---------------------------------------------------------------------------
  // Column 1 from eight super-pixel stations
  // ---------------------------------------------------------------------------

  logic           [   N_INPUTS-1:0]                discriminator;
  logic           [   N_INPUTS-1:0][FINE_BITS-1:0] fine_time;
  logic           [  STATION_W-1:0] scrub_station;
  logic           [2*SP_PIXELS-1:0] cfg_rdata;
  logic                             column_valid;
  oq_bus_packet_t                   column_packet;
  logic           [     LOST_W-1:0] column_lost;
  logic           [    UPSET_W-1:0] column_upset;

  oq_column #(
      .N_STATIONS(N_STATIONS)
  ) u_column (
      .i_clk          (bx_clk),
      .i_rst_n        (rst_n),
      .i_crossing     (crossing),
      .i_discriminator(discriminator),
      .i_fine_time    (fine_time),
      .i_test_pulse   (1'b0),
      .i_cfg_we       (1'b0),
      .i_cfg_station  ('0),
      .i_cfg_data     ('0),
      .o_cfg_rdata    (cfg_rdata),
      .i_scrub_station(scrub_station),
      .o_bus_valid    (column_valid),
      .o_bus_packet   (column_packet),
      .o_lost_hits    (column_lost),
      .o_upset_inc    (column_upset)
  );

  assign bus_valid[0]  = random_valid;
  assign bus_packet[0] = random_packet;
  assign bus_valid[1]  = column_valid;
  assign bus_packet[1] = column_packet;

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
      if (g_eoc[0].u_eoc.take_packet) written[key] = 1;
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
      .i_write    (g_eoc[0].u_eoc.take_packet),
      .i_drop     (g_eoc[0].u_eoc.drop_packet),
      .i_overflow (overflow_packet[0]),
      .i_delivered(delivered_now),
      .i_new_watch(new_watch)
  );

  // ---------------------------------------------------------------------------
  // Scoreboard of column 1, one entry per accepted hit
  // ---------------------------------------------------------------------------

  logic                         hit_watching;
  logic                         hit_accept;
  logic [        STATION_W-1:0] hit_station;
  logic [$clog2(SP_PIXELS)-1:0] hit_pixel;
  oq_time_t                     hit_crossing;
  logic                         hit_on_bus;
  logic                         hit_at_eoc;
  logic                         hit_delivered;
  int                           hits_followed = 0;

  logic [N_STATIONS-1:0][SP_PIXELS-1:0] sp_hit;
  logic [N_STATIONS-1:0][SP_PIXELS-1:0] sp_busy_loss;
  logic [N_STATIONS-1:0][SP_PIXELS-1:0] sp_released;
  oq_time_t                             sp_crossing;
  oq_time_t [N_STATIONS-1:0]            sp_stamp;
  logic [LOST_W-1:0]                    shown_lost;

  logic [N_STATIONS-1:0][2:0] sp_held;

  for (genvar s = 0; s < N_STATIONS; s++) begin : g_view
    logic [SP_PIXELS-1:0] busy;
    logic [SP_PIXELS-1:0] filling;

    assign sp_hit[s]       = u_column.g_station[s].u_superpixel.hit;
    assign sp_busy_loss[s] = u_column.g_station[s].u_superpixel.lost;
    assign sp_released[s]  = u_column.g_station[s].u_superpixel.release_pixel;
    assign sp_stamp[s]     = u_column.g_station[s].u_superpixel.sample_crossing_r;

    // A slot or the waiting group holds the followed hit
    for (genvar i = 0; i < 2; i++) begin : g_slot
      assign sp_held[s][i] = u_column.g_station[s].u_superpixel.control.slot[i] inside {2'd1, 2'd2}
          && (u_column.g_station[s].u_superpixel.slot_crossing_r[i] == hit_crossing)
          && u_column.g_station[s].u_superpixel.slot_hitmap_r[i][hit_pixel];
    end
    assign sp_held[s][2] = u_column.g_station[s].u_superpixel.control.waiting
        && (u_column.g_station[s].u_superpixel.waiting_crossing_r == hit_crossing)
        && u_column.g_station[s].u_superpixel.waiting_hitmap_r[hit_pixel];

    // A pixel is busy exactly while a filling slot or the waiting group holds
    // it, which the loss count relies on
    for (genvar p = 0; p < SP_PIXELS; p++) begin : g_pixel
      assign busy[p] = (u_column.g_station[s].u_superpixel.g_pixel[p].u_pixel.state != '0);
    end

    always_comb begin
      filling = u_column.g_station[s].u_superpixel.control.waiting
              ? u_column.g_station[s].u_superpixel.waiting_hitmap_r : '0;
      for (int i = 0; i < 2; i++) begin
        if (u_column.g_station[s].u_superpixel.control.slot[i] == 2'd1) begin
          filling = filling | u_column.g_station[s].u_superpixel.slot_hitmap_r[i];
        end
      end
    end

    a_busy_held :
    assert property (@(posedge bx_clk) disable iff (!rst_n) busy == filling)
    else $error("tb_chain: station %0d busy pixels %h, held %h", s, $sampled(busy),
                $sampled(filling));

    // A counting pixel of a filling slot has counted longer than the slot has
    // waited, so no slot times out without an upset
    for (genvar i = 0; i < 2; i++) begin : g_timer
      for (genvar p = 0; p < SP_PIXELS; p++) begin : g_pixel
        a_slot_in_time :
        assert property (@(posedge bx_clk) disable iff (!rst_n)
          (u_column.g_station[s].u_superpixel.control.slot[i] == 2'd1)
          && u_column.g_station[s].u_superpixel.slot_hitmap_r[i][p]
          && (u_column.g_station[s].u_superpixel.g_pixel[p].u_pixel.state == 2'd1)
          |-> (u_column.g_station[s].u_superpixel.control.timer[i]
               < u_column.g_station[s].u_superpixel.g_pixel[p].u_pixel.tot_r))
        else $error("tb_chain: station %0d slot %0d waited longer than pixel %0d counted", s, i, p);
      end
    end
  end

  assign sp_crossing = u_column.g_station[0].u_superpixel.sample_crossing_r;

  // A rise on a busy pixel, or an accepted hit released with its lost group
  always_comb begin
    shown_lost = '0;
    for (int s = 0; s < N_STATIONS; s++) begin
      shown_lost = shown_lost + LOST_W'($countones(sp_busy_loss[s] | (sp_hit[s] & sp_released[s])));
    end
  end

  function automatic int hit_key(int station, int pixel, oq_time_t time_stamp);
    return (station << 20) | (pixel << 14) | int'(time_stamp);
  endfunction

  int accepted_hits[int];
  int group_lost[int];
  int sent_hits[int];
  int written_hits[int];
  int dropped_hits[int];
  int delivered_hits[int];
  int busy_lost = 0;
  int column_lost_total = 0;
  int overflow_hits_total = 0;

  // TDC value of each rising edge by hit key, and the hits checked against it
  int edge_fine[int];
  int fine_checked = 0;

  // Each hit against the TDC value of its edge, with the entries past the
  // hits zero
  task automatic check_hit_data(logic [STATION_W-1:0] station, oq_time_t time_stamp,
                                logic [HITMAP_W-1:0] hitmap, oq_hit_data_t hit_data,
                                string where);
    int entry;
    entry = 0;
    for (int p = 0; p < SP_PIXELS; p++) begin
      if (hitmap[p]) begin
        int key;
        key = hit_key(int'(station), p, time_stamp);
        if (!edge_fine.exists(key)) begin
          fail($sformatf("%s: hit %h has no rising edge", where, key));
        end else if (int'(hit_data[entry].fine) != edge_fine[key]) begin
          fail($sformatf("%s: hit %h fine time %0d, TDC %0d", where, key, hit_data[entry].fine,
                         edge_fine[key]));
        end
        fine_checked++;
        entry++;
      end
    end
    for (int k = entry; k < SP_PIXELS; k++) begin
      if (hit_data[k] != '0) fail($sformatf("%s: hit data entry %0d past the hits is set", where, k));
    end
  endtask

  always @(posedge bx_clk) begin
    if (rst_n) begin
      for (int s = 0; s < N_STATIONS; s++) begin
        for (int p = 0; p < SP_PIXELS; p++) begin
          if (sp_hit[s][p]) begin
            accepted_hits[hit_key(s, p, sp_crossing)] = 1;
            if (sp_released[s][p]) group_lost[hit_key(s, p, sp_crossing)] = 1;
          end
          if (sp_busy_loss[s][p]) busy_lost++;
        end
      end
      column_lost_total += int'(column_lost);

      if (column_valid) begin
        check_hit_data(column_packet.station, column_packet.crossing, column_packet.hitmap,
                       column_packet.hit_data, "column bus");
        for (int p = 0; p < SP_PIXELS; p++) begin
          if (column_packet.hitmap[p]) begin
            int key;
            key = hit_key(int'(column_packet.station), p, column_packet.crossing);
            if (!accepted_hits.exists(key) || group_lost.exists(key)) begin
              fail($sformatf("column sent hit %h that no pixel kept", key));
            end
            if (sent_hits.exists(key)) fail($sformatf("column sent hit %h twice", key));
            sent_hits[key] = 1;
          end
        end
      end

      if (g_eoc[1].u_eoc.bus_valid_r) begin
        oq_bus_packet_t packet;
        packet = g_eoc[1].u_eoc.bus_packet_r;
        for (int p = 0; p < SP_PIXELS; p++) begin
          if (packet.hitmap[p]) begin
            int key;
            key = hit_key(int'(packet.station), p, packet.crossing);
            if (g_eoc[1].u_eoc.take_packet) written_hits[key] = 1;
            if (g_eoc[1].u_eoc.drop_packet) dropped_hits[key] = 1;
          end
        end
        if (g_eoc[1].u_eoc.drop_packet) begin
          overflow_hits_total += int'(overflow_hits[1]);
          if (!overflow_packet[1] || (overflow_hits[1] != hit_count(packet.hitmap))) begin
            fail($sformatf("column 1 drop of crossing %0d not counted", packet.crossing));
          end
        end
      end
    end
  end

  always @(posedge per_clk) begin
    if (rst_n && merge_valid && merge_ready && merge_record.kind == REC_PACKET
        && merge_record.column == COL_W'(1)) begin
      check_hit_data(merge_record.station, merge_record.crossing, merge_record.hitmap,
                     merge_record.hit_data, "merge output");
      for (int p = 0; p < SP_PIXELS; p++) begin
        if (merge_record.hitmap[p]) begin
          int key;
          key = hit_key(int'(merge_record.station), p, merge_record.crossing);
          if (!written_hits.exists(key)) fail($sformatf("hit %h left without being written", key));
          if (delivered_hits.exists(key)) fail($sformatf("hit %h left the merge twice", key));
          delivered_hits[key] = 1;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Followed hit of column 1 for the assertions
  // ---------------------------------------------------------------------------


  assign hit_on_bus = hit_watching && column_valid && (column_packet.station == hit_station)
                   && (column_packet.crossing == hit_crossing) && column_packet.hitmap[hit_pixel];
  assign hit_at_eoc = hit_watching && g_eoc[1].u_eoc.bus_valid_r
                   && (g_eoc[1].u_eoc.bus_packet_r.station == hit_station)
                   && (g_eoc[1].u_eoc.bus_packet_r.crossing == hit_crossing)
                   && g_eoc[1].u_eoc.bus_packet_r.hitmap[hit_pixel];
  assign hit_delivered = hit_watching && merge_valid && merge_ready
                      && (merge_record.kind == REC_PACKET) && (merge_record.column == COL_W'(1))
                      && (merge_record.station == hit_station)
                      && (merge_record.crossing == hit_crossing) && merge_record.hitmap[hit_pixel];

  // Slots and waiting group of the followed station that hold the hit
  logic [2:0] hit_held;

  always_comb begin
    hit_held = '0;
    for (int s = 0; s < N_STATIONS; s++) begin
      if (hit_watching && (STATION_W'(s) == hit_station)) begin
        hit_held = sp_held[s];
      end
    end
  end

  chain_sp_sva #(
      .N_STATIONS(N_STATIONS),
      .TIME_W    (TIME_W),
      .LOST_W    (LOST_W),
      .HITS_W    (HITS_W),
      .SEND_LIMIT(SEND_LIMIT)
  ) u_sp_sva (
      .i_bx_clk       (bx_clk),
      .i_per_clk      (per_clk),
      .i_rst_n        (rst_n),
      .i_stamp        (sp_stamp),
      .i_column_lost  (column_lost),
      .i_shown_lost   (shown_lost),
      .i_accept       (hit_accept),
      .i_released     (sp_released[hit_station[$clog2(N_STATIONS)-1:0]][hit_pixel]),
      .i_held         (hit_held),
      .i_on_bus       (hit_on_bus),
      .i_at_eoc       (hit_at_eoc),
      .i_write        (g_eoc[1].u_eoc.take_packet),
      .i_drop         (g_eoc[1].u_eoc.drop_packet),
      .i_overflow     (overflow_packet[1]),
      .i_overflow_hits(overflow_hits[1]),
      .i_packet_hits  (hit_count(g_eoc[1].u_eoc.bus_packet_r.hitmap)),
      .i_delivered    (hit_delivered)
  );

  // Follow a new accepted hit, from a random station, whenever the last one
  // has a known fate
  initial begin
    int key;
    hit_watching = 1'b0;
    hit_accept   = 1'b0;
    hit_station  = '0;
    hit_pixel    = '0;
    hit_crossing = '0;
    wait (rst_n);
    forever begin
      @(posedge bx_clk);
      #2;
      hit_accept = 1'b0;
      key = hit_key(int'(hit_station), int'(hit_pixel), hit_crossing);
      if (!hit_watching || group_lost.exists(key) || dropped_hits.exists(key)
          || delivered_hits.exists(key)) begin
        int first;
        first = int'($urandom_range(N_STATIONS * SP_PIXELS - 1));
        for (int i = 0; i < N_STATIONS * SP_PIXELS; i++) begin
          int index;
          index = (first + i) % (N_STATIONS * SP_PIXELS);
          if (!hit_accept && sp_hit[index / SP_PIXELS][index % SP_PIXELS]) begin
            hit_accept   = 1'b1;
            hit_watching = 1'b1;
            hit_station  = STATION_W'(index / SP_PIXELS);
            hit_pixel    = ($clog2(SP_PIXELS))'(index % SP_PIXELS);
            hit_crossing = sp_crossing;
            hits_followed++;
          end
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Discriminators of column 1
  // ---------------------------------------------------------------------------

  // Each crossing a station starts a cluster with a chance of cluster_load
  // percent. Its pixels stay high for 1 to 20 crossings, so some saturate.
  // The TDC presents the value of an edge in the crossing after it and
  // random values in every other crossing.
  int cluster_load = 5;
  int high_left[N_INPUTS];
  bit driven_high[N_INPUTS];
  bit edge_pending[N_INPUTS];
  int edge_value[N_INPUTS];

  always @(posedge bx_clk) begin
    #1;
    scrub_station <= STATION_W'(bx_cycle % N_STATIONS);
    for (int s = 0; s < N_STATIONS; s++) begin
      logic [SP_PIXELS-1:0] cluster;
      cluster = '0;
      if (rst_n && (int'($urandom_range(99)) < cluster_load)) begin
        cluster = SP_PIXELS'($urandom) & SP_PIXELS'($urandom);
      end
      for (int p = 0; p < SP_PIXELS; p++) begin
        int index;
        index = s * SP_PIXELS + p;
        if (high_left[index] > 0) begin
          high_left[index]--;
        end else if (cluster[p]) begin
          high_left[index] = int'($urandom_range(20, 1));
        end
        discriminator[index] <= (high_left[index] > 0);

        fine_time[index] <= edge_pending[index] ? FINE_BITS'(edge_value[index])
                                                : FINE_BITS'($urandom);
        edge_pending[index] = (high_left[index] > 0) && !driven_high[index];
        driven_high[index]  = (high_left[index] > 0);
        if (edge_pending[index]) begin
          edge_value[index] = int'($urandom_range(15));
          edge_fine[hit_key(s, p, oq_time_t'(bx_cycle))] = edge_value[index];
        end else begin
          edge_fine.delete(hit_key(s, p, oq_time_t'(bx_cycle)));
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Stimulus
  // ---------------------------------------------------------------------------

  always @(posedge bx_clk) begin
    bx_cycle++;
    #1;
    now <= oq_time_t'(bx_cycle);
    crossing               <= oq_time_t'(bx_cycle);
    random_valid           <= rst_n && (int'($urandom_range(99)) < bus_load);
    random_packet          <= '0;
    random_packet.station  <= STATION_W'($urandom);
    random_packet.crossing <= oq_time_t'(bx_cycle);
    random_packet.hitmap   <= HITMAP_W'($urandom) | HITMAP_W'(1);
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
      if (random_valid && (!watching || dropped.exists(watched) || delivered.exists(watched))) begin
        new_watch = 1'b1;
        watching  = 1'b1;
        watched   = random_packet.crossing;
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
    random_valid  = 1'b0;
    random_packet = '0;
    crossing      = '0;
    repeat (4) @(posedge bx_clk);
    #1;
    rst_n = 1'b1;

    // Light load, then bursts with a slow merge output so that both ends of
    // column overflow, then light load again
    repeat (CROSSINGS / 3) @(posedge bx_clk);
    bus_load     = 90;
    ready_load   = 5;
    cluster_load = 40;
    repeat (CROSSINGS / 3) @(posedge bx_clk);
    bus_load     = 30;
    ready_load   = 90;
    cluster_load = 5;
    repeat (CROSSINGS / 3) @(posedge bx_clk);
    bus_load     = 0;
    cluster_load = 0;
    repeat (200) @(posedge bx_clk);

    foreach (written[key]) begin
      if (!delivered.exists(key)) fail($sformatf("written crossing %0d never left", key));
    end
    foreach (dropped[key]) begin
      if (delivered.exists(key)) fail($sformatf("dropped crossing %0d left the merge", key));
    end
    if (dropped.num() == 0) fail("no packet was dropped");
    $display("tb_chain: %0d written, %0d dropped, %0d delivered, %0d followed", written.num(),
             dropped.num(), delivered.num(), followed);

    // Every accepted hit of column 1 left the merge or was counted, once
    foreach (accepted_hits[key]) begin
      int fates;
      fates = int'(group_lost.exists(key)) + int'(dropped_hits.exists(key))
            + int'(delivered_hits.exists(key));
      if (fates != 1) fail($sformatf("hit %h has %0d fates", key, fates));
    end
    if (column_lost_total != busy_lost + group_lost.num()) begin
      fail($sformatf("column counted %0d lost hits, %0d busy and %0d in lost groups",
                     column_lost_total, busy_lost, group_lost.num()));
    end
    if (overflow_hits_total != dropped_hits.num()) begin
      fail($sformatf("overflow counted %0d hits, %0d dropped", overflow_hits_total,
                     dropped_hits.num()));
    end
    if (fine_checked == 0) fail("no fine time was checked");
    if (busy_lost == 0 || group_lost.num() == 0 || dropped_hits.num() == 0) begin
      fail("a loss kind of the super-pixel column never happened");
    end
    $display("tb_chain: column 1 accepted %0d hits, delivered %0d, lost %0d in groups and %0d on busy pixels, dropped %0d, %0d followed",
             accepted_hits.num(), delivered_hits.num(), group_lost.num(), busy_lost,
             dropped_hits.num(), hits_followed);
    $display("tb_chain: %0d fine times checked on the column bus and the merge output",
             fine_checked);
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

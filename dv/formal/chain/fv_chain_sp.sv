// =============================================================================
// fv_chain_sp.sv : formal harness from discriminators to merge output
// =============================================================================

// Column 0 is an eight-station column whose first N_ACTIVE stations see free
// discriminator inputs. It feeds its end of column and a two-input merge,
// whose other input is free. One pixel and one crossing are followed. With
// COLUMN_ONLY the end of column and the merge are left out, and the
// properties stop at the column bus.
module fv_chain_sp
  import oq_pkg::*;
#(
    parameter  int N_ACTIVE   = 2,
    localparam int N_STATIONS = 8,
    localparam int N_INPUTS   = N_STATIONS * SP_PIXELS,
    localparam int ACTIVE_W   = (N_ACTIVE > 1) ? $clog2(N_ACTIVE) : 1,
    localparam int PIXEL_W    = $clog2(SP_PIXELS),
    localparam int LOST_W     = $clog2(2 * N_INPUTS + 1),
    localparam int UPSET_W    = $clog2(N_STATIONS + 2)
) (
    input logic                                               i_clk,
    input oq_time_t                                           i_crossing,
    input logic       [N_ACTIVE*SP_PIXELS-1:0]                i_discriminator,
    input logic       [N_ACTIVE*SP_PIXELS-1:0][FINE_BITS-1:0] i_fine_time,
    input logic       [         STATION_W-1:0]                i_scrub_station,
    input logic                                               i_other_valid,
    input oq_record_t                                         i_other_record,
    input oq_time_t                                           i_now,
    input logic       [       AGE_LIMIT_W-1:0]                i_age_limit,
    input logic                                               i_ready
);

  // ---------------------------------------------------------------------------
  // Clocks and reset
  // ---------------------------------------------------------------------------

  // Formal harness only: the reset counter relies on its initial value. Both
  // domains run on i_clk and are in reset for the first two cycles.
  localparam int RESET_CYCLES = 2;

  logic       bx_clk;
  logic       per_clk;
  logic [1:0] reset_r = '0;
  logic       rst_n;

  assign bx_clk  = i_clk;
  assign per_clk = i_clk;

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      reset_r <= reset_r + 2'd1;
    end
  end

  assign rst_n = (reset_r == 2'(RESET_CYCLES));

  // ---------------------------------------------------------------------------
  // Followed pixel and crossing
  // ---------------------------------------------------------------------------

  // Formal harness only: these registers have no initial value and never
  // change, so the solver picks them once for the whole trace
  logic     [ACTIVE_W-1:0] watch_station_r;
  logic     [ PIXEL_W-1:0] watch_pixel_r;
  oq_time_t                watch_crossing_r;

  always_ff @(posedge i_clk) begin
    watch_station_r  <= watch_station_r;
    watch_pixel_r    <= watch_pixel_r;
    watch_crossing_r <= watch_crossing_r;
  end

  // With FREE_CROSSING the crossing time is free, except that the followed
  // crossing is stamped in one bx cycle only, as the real counter repeats a
  // value only after 2^14 crossings, far beyond the life of a hit. Without it
  // a counter from zero gives the time.
  oq_time_t crossing;

`ifdef FREE_CROSSING
  assign crossing = i_crossing;
`else
  // Formal harness only: the counter relies on its initial value
  oq_time_t crossing_r = '0;

  always_ff @(posedge bx_clk) begin
    crossing_r <= crossing_r + 1'b1;
  end

  assign crossing = crossing_r;
`endif

  logic stamped;
  logic stamped_r;

  assign stamped = rst_n && (u_column.g_station[0].u_superpixel.sample_crossing_r == watch_crossing_r);

  always_comb begin
    assume (int'(watch_station_r) < N_ACTIVE);
    assume (int'(i_scrub_station) < N_STATIONS);
    if (stamped || stamped_r) begin
      assume (crossing != watch_crossing_r);
    end
  end

  // ---------------------------------------------------------------------------
  // Column 0
  // ---------------------------------------------------------------------------

  logic           [   N_INPUTS-1:0]                discriminator;
  logic           [   N_INPUTS-1:0][FINE_BITS-1:0] fine_time;
  logic           [2*SP_PIXELS-1:0]                cfg_rdata;
  logic                                            column_valid;
  oq_bus_packet_t                                  column_packet;
  logic           [     LOST_W-1:0]                column_lost;
  logic           [    UPSET_W-1:0]                column_upset;

  assign discriminator = {{(N_INPUTS - N_ACTIVE * SP_PIXELS) {1'b0}}, i_discriminator};
  assign fine_time = {{((N_INPUTS - N_ACTIVE * SP_PIXELS) * FINE_BITS) {1'b0}}, i_fine_time};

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
      .i_scrub_station(i_scrub_station),
      .o_bus_valid    (column_valid),
      .o_bus_packet   (column_packet),
      .o_lost_hits    (column_lost),
      .o_upset_inc    (column_upset)
  );

  // ---------------------------------------------------------------------------
  // Pixel view
  // ---------------------------------------------------------------------------

  logic [N_STATIONS-1:0][SP_PIXELS-1:0] hit;
  logic [N_STATIONS-1:0][SP_PIXELS-1:0] busy_loss;
  logic [N_STATIONS-1:0][SP_PIXELS-1:0] released;

  for (genvar s = 0; s < N_STATIONS; s++) begin : g_view
    assign hit[s]       = u_column.g_station[s].u_superpixel.hit;
    assign busy_loss[s] = u_column.g_station[s].u_superpixel.lost;
    assign released[s]  = u_column.g_station[s].u_superpixel.release_pixel;
  end

  // Losses the pixels show: a rise on a busy pixel, or an accepted hit whose
  // group is released in its own crossing
  logic [LOST_W-1:0] shown_lost;

  always_comb begin
    shown_lost = '0;
    for (int s = 0; s < N_STATIONS; s++) begin
      shown_lost = shown_lost + LOST_W'($countones(busy_loss[s] | (hit[s] & released[s])));
    end
  end

  // ---------------------------------------------------------------------------
  // Followed hit up to the column bus
  // ---------------------------------------------------------------------------

  // The followed pixel need not be hit in its crossing, so a packet that
  // carries a hit nobody accepted is caught as well
  logic accepted_r;
  logic lost_r;
  logic sent_r;
  logic sent_twice_r;
  logic on_bus;

  // The fine time of the followed hit is the value on its port at the edge
  // that accepts it. The harness drives no test pulse, so every hit has a
  // discriminator edge.
  logic [FINE_BITS-1:0] watch_fine_r;
  logic [FINE_BITS-1:0] bus_fine;

  function automatic logic [PIXEL_W-1:0] entry_of(logic [HITMAP_W-1:0] hitmap,
                                                  logic [PIXEL_W-1:0] pixel);
    logic [PIXEL_W-1:0] entry;
    entry = '0;
    for (int p = 0; p < SP_PIXELS; p++) begin
      if ((PIXEL_W'(p) < pixel) && hitmap[p]) begin
        entry = entry + PIXEL_W'(1);
      end
    end
    return entry;
  endfunction

  assign bus_fine = column_packet.hit_data[entry_of(column_packet.hitmap, watch_pixel_r)].fine;

  assign on_bus = stamped_r && column_valid
               && (column_packet.station == STATION_W'(watch_station_r))
               && (column_packet.crossing == watch_crossing_r)
               && column_packet.hitmap[watch_pixel_r];

  always_ff @(posedge bx_clk) begin
    if (!rst_n) begin
      stamped_r    <= 1'b0;
      accepted_r   <= 1'b0;
      lost_r       <= 1'b0;
      sent_r       <= 1'b0;
      sent_twice_r <= 1'b0;
      watch_fine_r <= '0;
    end else begin
      if (stamped && !stamped_r) begin
        stamped_r <= 1'b1;
        watch_fine_r <= fine_time[int'(watch_station_r)*SP_PIXELS+int'(watch_pixel_r)];
        accepted_r <= hit[watch_station_r][watch_pixel_r];
        lost_r <= hit[watch_station_r][watch_pixel_r] && released[watch_station_r][watch_pixel_r];
      end
      sent_r       <= sent_r || on_bus;
      sent_twice_r <= sent_twice_r || (on_bus && sent_r);
    end
  end

`ifdef LOSS_COUNT
  // A pixel is busy exactly while a filling slot or the waiting group of its
  // super-pixel holds it, so no done pixel is left to be released as an
  // orphan. These invariants make the loss count provable by induction.
  logic [N_STATIONS-1:0][SP_PIXELS-1:0] busy;
  logic [N_STATIONS-1:0][SP_PIXELS-1:0] in_slot0;
  logic [N_STATIONS-1:0][SP_PIXELS-1:0] in_slot1;
  logic [N_STATIONS-1:0][SP_PIXELS-1:0] in_waiting;
  logic [N_STATIONS-1:0]                state_legal;
  logic [N_STATIONS-1:0]                counted;
  logic [N_STATIONS-1:0]                in_time;

  // A counting pixel has counted one crossing at least, and one of a filling
  // slot at least as long as the slot has waited, so the slot never times out
  // before the pixel is done
  for (genvar s = 0; s < N_STATIONS; s++) begin : g_busy
    logic [SP_PIXELS-1:0] legal;
    logic [SP_PIXELS-1:0] counting;
    logic [SP_PIXELS-1:0] started;
    logic [1:0][SP_PIXELS-1:0] young;

    for (genvar p = 0; p < SP_PIXELS; p++) begin : g_pixel
      assign busy[s][p] = (u_column.g_station[s].u_superpixel.g_pixel[p].u_pixel.state != '0);
      assign legal[p] = (u_column.g_station[s].u_superpixel.g_pixel[p].u_pixel.state != '1);
      assign counting[p] = (u_column.g_station[s].u_superpixel.g_pixel[p].u_pixel.state == 2'd1);
      assign started[p]  = !counting[p]
          || (u_column.g_station[s].u_superpixel.g_pixel[p].u_pixel.tot_r != '0);
      for (genvar i = 0; i < 2; i++) begin : g_slot
        assign young[i][p] = !counting[p] || !u_column.g_station[s].u_superpixel.slot_hitmap_r[i][p]
            || (u_column.g_station[s].u_superpixel.control.timer[i]
                < u_column.g_station[s].u_superpixel.g_pixel[p].u_pixel.tot_r);
      end
    end

    assign state_legal[s] = &legal;
    assign counted[s] = &started;
    assign in_time[s] = ((u_column.g_station[s].u_superpixel.control.slot[0] != 2'd1) || (&young[0]))
        && ((u_column.g_station[s].u_superpixel.control.slot[1] != 2'd1) || (&young[1]));
    assign in_slot0[s] = (u_column.g_station[s].u_superpixel.control.slot[0] == 2'd1)
        ? u_column.g_station[s].u_superpixel.slot_hitmap_r[0] : '0;
    assign in_slot1[s] = (u_column.g_station[s].u_superpixel.control.slot[1] == 2'd1)
        ? u_column.g_station[s].u_superpixel.slot_hitmap_r[1] : '0;
    assign in_waiting[s] = u_column.g_station[s].u_superpixel.control.waiting
        ? u_column.g_station[s].u_superpixel.waiting_hitmap_r : '0;
  end

  always_comb begin
    if (rst_n) begin
      // Every loss the pixels show is in the column's loss count, and nothing
      // else is
      assert (column_lost == shown_lost);

      for (int s = 0; s < N_STATIONS; s++) begin
        assert (state_legal[s]);
        assert (counted[s]);
        assert (in_time[s]);
        assert (busy[s] == (in_slot0[s] | in_slot1[s] | in_waiting[s]));
        assert ((in_slot0[s] & in_slot1[s]) == '0);
        assert ((in_slot0[s] & in_waiting[s]) == '0);
        assert ((in_slot1[s] & in_waiting[s]) == '0);
      end
    end
  end
`endif

  always_comb begin
    if (rst_n) begin
      // Sent on the column bus at most once, and only an accepted hit that
      // its super-pixel kept
      assert (!sent_twice_r);
      assert (!on_bus || (accepted_r && !lost_r));
      assert (!on_bus || (bus_fine == watch_fine_r));
    end
  end

`ifdef INVARIANTS
  // ---------------------------------------------------------------------------
  // Where the followed hit is held in its super-pixel
  // ---------------------------------------------------------------------------

  // A slot or the waiting group holds the followed hit when it carries the
  // followed crossing with the followed pixel in its hitmap. These
  // invariants make the properties above provable by induction, and they
  // are left out of the bounded proofs, which do not need them.
  logic [N_ACTIVE-1:0][          2:0]                held_at;
  logic [N_ACTIVE-1:0]                               stamping;

  // Fine time of the followed pixel in each station and in each slot's hit
  // data, where a held hit keeps it
  logic [N_ACTIVE-1:0][FINE_BITS-1:0]                pixel_fine;
  logic [N_ACTIVE-1:0][          1:0][FINE_BITS-1:0] slot_fine;
  logic [N_ACTIVE-1:0][          1:0]                slot_packed;

  for (genvar s = 0; s < N_ACTIVE; s++) begin : g_held
    for (genvar i = 0; i < 2; i++) begin : g_slot
      assign held_at[s][i] = (u_column.g_station[s].u_superpixel.control.slot[i] inside {2'd1, 2'd2})
          && (u_column.g_station[s].u_superpixel.slot_crossing_r[i] == watch_crossing_r)
          && u_column.g_station[s].u_superpixel.slot_hitmap_r[i][watch_pixel_r];
    end
    assign held_at[s][2] = u_column.g_station[s].u_superpixel.control.waiting
        && (u_column.g_station[s].u_superpixel.waiting_crossing_r == watch_crossing_r)
        && u_column.g_station[s].u_superpixel.waiting_hitmap_r[watch_pixel_r];
    assign stamping[s] = (u_column.g_station[s].u_superpixel.sample_crossing_r == watch_crossing_r);
    assign pixel_fine[s] = u_column.g_station[s].u_superpixel.pixel_fine[watch_pixel_r];
    for (genvar i = 0; i < 2; i++) begin : g_slot_fine
      assign slot_fine[s][i] = u_column.g_station[s].u_superpixel.slot_hit_data_r[i][entry_of(
          u_column.g_station[s].u_superpixel.slot_hitmap_r[i], watch_pixel_r
      )].fine;
      assign slot_packed[s][i] = (u_column.g_station[s].u_superpixel.control.slot[i] == 2'd2);
    end
  end

  logic [2:0] held;

  assign held = held_at[watch_station_r];

  always_comb begin
    if (rst_n) begin
      // Held in one place at most, and only while it is still to be sent
      assert ($countones(held) <= 1);
      assert ((held == '0) || (stamped_r && accepted_r && !lost_r && !sent_r));

      // Every station stamps the same crossing, and the followed one once
      for (int s = 0; s < N_ACTIVE; s++) begin
        assert (stamping[s] == stamping[0]);
      end
      assert (!(stamped_r && stamping[0]));
      assert (!sent_r || stamped_r);
      assert (!accepted_r || stamped_r);
      assert (!lost_r || accepted_r);
      assert (!sent_twice_r || sent_r);

      // A held hit keeps its fine time in its pixel until its slot is
      // packed, and in the slot's hit data after that
      for (int i = 0; i < 2; i++) begin
        if (held[i] && slot_packed[watch_station_r][i]) begin
          assert (slot_fine[watch_station_r][i] == watch_fine_r);
        end
        if (held[i] && !slot_packed[watch_station_r][i]) begin
          assert (pixel_fine[watch_station_r] == watch_fine_r);
        end
      end
      if (held[2]) begin
        assert (pixel_fine[watch_station_r] == watch_fine_r);
      end
    end
  end
`endif

`ifndef COLUMN_ONLY
  // ---------------------------------------------------------------------------
  // End of column and merge
  // ---------------------------------------------------------------------------

  // The second merge input is a free record stream of column 1
  logic                    eoc_valid       [2];
  oq_record_t              eoc_record      [2];
  logic                    eoc_ready       [2];
  logic                    overflow_packet;
  logic       [HITS_W-1:0] overflow_hits;
  logic                    merge_valid;
  oq_record_t              merge_record;

  always_comb begin
    assume (i_other_record.column == COL_W'(1));
  end

  assign eoc_valid[1]  = i_other_valid;
  assign eoc_record[1] = i_other_record;

  /* verilator lint_off PINCONNECTEMPTY */
  oq_eoc #(
      .COLUMN(0)
  ) u_eoc (
      .i_bx_clk              (bx_clk),
      .i_bx_rst_n            (rst_n),
      .i_base                ('0),
      .i_bus_valid           (column_valid),
      .i_bus_packet          (column_packet),
      .o_hits_inc            (),
      .o_overflow_packets_inc(overflow_packet),
      .o_overflow_hits_inc   (overflow_hits),
      .o_upset               (),
      .i_per_clk             (per_clk),
      .i_per_rst_n           (rst_n),
      .o_valid               (eoc_valid[0]),
      .o_record              (eoc_record[0]),
      .i_ready               (eoc_ready[0]),
      .o_rd_upset            ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // The state that the end of column keeps through a bx reset is cleared only
  // once the periphery reset has crossed to the bx clock, later than the two
  // reset cycles here, so its reset synchronizers start as after a long
  // power-up reset.
  always_comb begin
    if (reset_r == '0) begin
      assume (!u_eoc.per_rst_bx_n && !u_eoc.u_fifo.g_keep_session.rd_rst_wr_n);
    end
  end

  oq_merge #(
      .N_INPUTS(2)
  ) u_merge (
      .i_clk      (per_clk),
      .i_rst_n    (rst_n),
      .i_now      (i_now),
      .i_age_limit(i_age_limit),
      .i_valid    (eoc_valid),
      .i_record   (eoc_record),
      .o_ready    (eoc_ready),
      .o_valid    (merge_valid),
      .o_record   (merge_record),
      .i_ready    (i_ready)
  );

  // ---------------------------------------------------------------------------
  // Followed hit from the column bus to the merge output
  // ---------------------------------------------------------------------------

  logic written_r;
  logic dropped_r;
  logic delivered_r;
  logic delivered_twice_r;
  logic at_eoc;
  logic delivered;

  assign at_eoc = stamped_r && u_eoc.bus_valid_r
               && (u_eoc.bus_packet_r.station == STATION_W'(watch_station_r))
               && (u_eoc.bus_packet_r.crossing == watch_crossing_r)
               && u_eoc.bus_packet_r.hitmap[watch_pixel_r];

  assign delivered = stamped_r && merge_valid && i_ready && (merge_record.kind == REC_PACKET)
                  && (merge_record.column == COL_W'(0))
                  && (merge_record.station == STATION_W'(watch_station_r))
                  && (merge_record.crossing == watch_crossing_r)
                  && merge_record.hitmap[watch_pixel_r];

  always_ff @(posedge bx_clk) begin
    if (!rst_n) begin
      written_r <= 1'b0;
      dropped_r <= 1'b0;
    end else begin
      written_r <= written_r || (at_eoc && u_eoc.take_packet);
      dropped_r <= dropped_r || (at_eoc && u_eoc.drop_packet);
    end
  end

  always_ff @(posedge per_clk) begin
    if (!rst_n) begin
      delivered_r       <= 1'b0;
      delivered_twice_r <= 1'b0;
    end else begin
      delivered_r       <= delivered_r || delivered;
      delivered_twice_r <= delivered_twice_r || (delivered && delivered_r);
    end
  end

  always_comb begin
    if (rst_n) begin
      // Exactly one fate at the end of column, and a drop is counted with
      // its hits
      assert (!at_eoc || (u_eoc.take_packet != u_eoc.drop_packet));
      assert (!(at_eoc && u_eoc.drop_packet) || overflow_packet);
      assert (!(at_eoc && u_eoc.drop_packet) || (overflow_hits == hit_count(
          u_eoc.bus_packet_r.hitmap
      )));
      assert (!(written_r && dropped_r));

      // Leaves the merge at most once, only if written, never if counted
      assert (!delivered_twice_r);
      assert (!delivered || (written_r && accepted_r));
      assert (!delivered || (merge_record.hit_data[entry_of(
          merge_record.hitmap, watch_pixel_r
      )].fine == watch_fine_r));
      assert (!(delivered && (dropped_r || lost_r)));
    end
  end

  // Reachability checks, expected to fail: the followed hit can be delivered
  // and dropped at the end of column
`ifdef REACH_DELIVERED
  always_comb begin
    if (rst_n) begin
      reach_delivered : assert (!delivered);
    end
  end
`endif

`ifdef REACH_DROPPED
  always_comb begin
    if (rst_n) begin
      reach_dropped : assert (!dropped_r);
    end
  end
`endif
`endif

  // Reachability check, expected to fail: the followed hit can be lost at its
  // super-pixel
`ifdef REACH_LOST
  always_comb begin
    if (rst_n) begin
      reach_lost : assert (!lost_r);
    end
  end
`endif

endmodule

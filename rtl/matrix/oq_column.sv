// =============================================================================
// oq_column.sv : super-pixel column with token ring and scrub port
// =============================================================================

module oq_column #(
    parameter  int N_STATIONS = oq_pkg::N_STATIONS,
    localparam int SP_PIXELS  = oq_pkg::SP_PIXELS,
    localparam int FINE_BITS  = oq_pkg::FINE_BITS,
    localparam int STATION_W  = oq_pkg::STATION_W,
    localparam int POS_W      = $clog2(N_STATIONS),
    localparam int LOST_W     = $clog2(2 * N_STATIONS * SP_PIXELS + 1),
    localparam int UPSET_W    = $clog2(N_STATIONS + 2)
) (
    input  logic                                                        i_clk,
    input  logic                                                        i_rst_n,
    input  oq_pkg::oq_time_t                                            i_crossing,
    input  logic                   [          N_STATIONS*SP_PIXELS-1:0] i_discriminator,
    input  logic                   [N_STATIONS*SP_PIXELS*FINE_BITS-1:0] i_fine_time,
    input  logic                                                        i_test_pulse,
    input  logic                                                        i_cfg_we,
    input  logic                   [                     STATION_W-1:0] i_cfg_station,
    input  logic                   [                   2*SP_PIXELS-1:0] i_cfg_data,
    output logic                   [                   2*SP_PIXELS-1:0] o_cfg_rdata,
    input  logic                   [                     STATION_W-1:0] i_scrub_station,
    output logic                                                        o_bus_valid,
    output oq_pkg::oq_bus_packet_t                                      o_bus_packet,
    output logic                   [                        LOST_W-1:0] o_lost_hits,
    output logic                   [                       UPSET_W-1:0] o_upset_inc
);

  import oq_pkg::HITS_W;
  import oq_pkg::HITMAP_W;
  import oq_pkg::TOT_BITS;
  import oq_pkg::oq_bus_packet_t;

  localparam int PACKET_W = $bits(oq_bus_packet_t);

  // ---------------------------------------------------------------------------
  // Stations
  // ---------------------------------------------------------------------------

  logic           [N_STATIONS-1:0]                  request;
  logic           [N_STATIONS-1:0]                  grant;
  logic           [N_STATIONS-1:0]                  station_cfg_we;
  logic           [N_STATIONS-1:0][2*SP_PIXELS-1:0] station_cfg_wdata;
  logic           [N_STATIONS-1:0][2*SP_PIXELS-1:0] station_cfg_rdata;
  logic           [N_STATIONS-1:0]                  station_cfg_mismatch;
  logic           [N_STATIONS-1:0]                  station_state_mismatch;
  oq_bus_packet_t [N_STATIONS-1:0]                  station_packet;
  logic           [N_STATIONS-1:0][       HITS_W:0] station_lost;

  for (genvar s = 0; s < N_STATIONS; s++) begin : g_station
    oq_superpixel u_superpixel (
        .i_clk           (i_clk),
        .i_rst_n         (i_rst_n),
        .i_crossing      (i_crossing),
        .i_discriminator (i_discriminator[s*SP_PIXELS+:SP_PIXELS]),
        .i_fine_time     (i_fine_time[s*SP_PIXELS*FINE_BITS+:SP_PIXELS*FINE_BITS]),
        .i_test_pulse    (i_test_pulse),
        .i_cfg_we        (station_cfg_we[s]),
        .i_cfg_data      (station_cfg_wdata[s]),
        .o_cfg_data      (station_cfg_rdata[s]),
        .o_cfg_mismatch  (station_cfg_mismatch[s]),
        .o_state_mismatch(station_state_mismatch[s]),
        .o_request       (request[s]),
        .i_grant         (grant[s]),
        .o_packet        (station_packet[s]),
        .o_lost_hits     (station_lost[s])
    );
  end

  // ---------------------------------------------------------------------------
  // Token ring
  // ---------------------------------------------------------------------------

  logic             bus_valid;
  logic [POS_W-1:0] bus_station;
  logic             token_mismatch;

  oq_token_ring #(
      .N_STATIONS(N_STATIONS)
  ) u_token_ring (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_request (request),
      .o_grant   (grant),
      .o_valid   (bus_valid),
      .o_station (bus_station),
      .o_mismatch(token_mismatch)
  );

  // ---------------------------------------------------------------------------
  // Column bus
  // ---------------------------------------------------------------------------

  always_comb begin
    logic [PACKET_W-1:0] bus;

    bus = '0;
    for (int s = 0; s < N_STATIONS; s++) begin
      bus = bus | (station_packet[s] & {PACKET_W{grant[s]}});
    end

    o_bus_packet         = oq_bus_packet_t'(bus);
    o_bus_packet.station = STATION_W'(bus_station);
  end

  assign o_bus_valid = bus_valid;

  // ---------------------------------------------------------------------------
  // Losses
  // ---------------------------------------------------------------------------

  always_comb begin
    o_lost_hits = '0;
    for (int s = 0; s < N_STATIONS; s++) begin
      o_lost_hits = o_lost_hits + LOST_W'(station_lost[s]);
    end
  end

  // ---------------------------------------------------------------------------
  // Configuration writes and scrub
  // ---------------------------------------------------------------------------

  // A bus write of a station rewrites all of its copies, so the scrub of that
  // station gives way to it
  always_comb begin
    for (int s = 0; s < N_STATIONS; s++) begin
      if (i_cfg_we && (i_cfg_station == STATION_W'(s))) begin
        station_cfg_we[s]    = 1'b1;
        station_cfg_wdata[s] = i_cfg_data;
      end else begin
        station_cfg_we[s]    = (i_scrub_station == STATION_W'(s));
        station_cfg_wdata[s] = station_cfg_rdata[s];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Readback and upsets
  // ---------------------------------------------------------------------------

  always_comb begin
    o_cfg_rdata = '0;
    for (int s = 0; s < N_STATIONS; s++) begin
      if (i_cfg_station == STATION_W'(s)) begin
        o_cfg_rdata = station_cfg_rdata[s];
      end
    end
  end

  // Configuration copies count when they are rewritten, state copies in the
  // cycle they disagree, and each station adds at most one
  logic [N_STATIONS-1:0] station_upset;

  assign station_upset = station_state_mismatch | (station_cfg_mismatch & station_cfg_we);

  assign o_upset_inc   = UPSET_W'($countones(station_upset)) + UPSET_W'(token_mismatch);

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  // First-edge guard
  logic past_valid;

  oq_assert_start u_assert_start (
      .i_clk       (i_clk),
      .o_past_valid(past_valid)
  );

  initial begin
    assert (N_STATIONS <= (1 << STATION_W))
    else $fatal(1, "oq_column: %0d stations do not fit the station field", N_STATIONS);
  end

  a_one_grant :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n) || !i_rst_n || !$sampled(past_valid)) (|request) |-> $onehot(grant))
  else $error("oq_column: %0d grants with requests %h", $countones(grant), request);

  a_no_idle_grant :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n) || !i_rst_n || !$sampled(past_valid))
    !(|request) |-> (grant == '0) && !o_bus_valid)
  else $error("oq_column: grant without request");

  for (genvar s = 0; s < N_STATIONS; s++) begin : g_service
    a_service :
    assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n) || !i_rst_n || !$sampled(past_valid))
      (request[s] && !grant[s]) [* N_STATIONS - 1] |=> grant[s])
    else $error("oq_column: station %0d not served within %0d crossings", s, N_STATIONS);
  end

  a_bus_station :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n) || !i_rst_n || !$sampled(past_valid))
    o_bus_valid |-> grant[o_bus_packet.station[POS_W-1:0]])
  else $error("oq_column: bus station %0d is not the granted one", o_bus_packet.station);

  a_scrub_in_range :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n) || !i_rst_n || !$sampled(past_valid)) int'(i_scrub_station) < N_STATIONS)
  else $error("oq_column: scrub station %0d out of range", i_scrub_station);

  a_one_rewrite_per_source :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n) || !i_rst_n || !$sampled(past_valid)) $countones(station_cfg_we) <= 2)
  else $error("oq_column: %0d stations rewritten in one cycle", $countones(station_cfg_we));

  // Station checks
  localparam int N_SLOTS = 2;

  logic [N_STATIONS-1:0][ HITMAP_W-1:0]                packet_hitmap;
  logic [N_STATIONS-1:0][  N_SLOTS-1:0]                slot_free;
  logic [N_STATIONS-1:0][  N_SLOTS-1:0]                slot_filling;
  logic [N_STATIONS-1:0][  N_SLOTS-1:0]                slot_ready;
  logic [N_STATIONS-1:0][  N_SLOTS-1:0][HITMAP_W-1:0]  slot_hitmap;
  logic [N_STATIONS-1:0]                               waiting;
  logic [N_STATIONS-1:0][ HITMAP_W-1:0]                waiting_hitmap;
  logic [N_STATIONS-1:0][SP_PIXELS-1:0]                orphan;
  logic [N_STATIONS-1:0][SP_PIXELS-1:0]                hit;
  logic [N_STATIONS-1:0][SP_PIXELS-1:0]                lost;
  logic [N_STATIONS-1:0][SP_PIXELS-1:0]                done;
  logic [N_STATIONS-1:0][SP_PIXELS-1:0]                release_pixel;
  logic [N_STATIONS-1:0][SP_PIXELS-1:0][ TOT_BITS-1:0] tot;
  logic [N_STATIONS-1:0][SP_PIXELS-1:0][FINE_BITS-1:0] fine;
  logic [N_STATIONS-1:0][SP_PIXELS-1:0]                busy;
  logic [N_STATIONS-1:0][SP_PIXELS-1:0]                state_legal;

  for (genvar s = 0; s < N_STATIONS; s++) begin : g_probe
    assign packet_hitmap[s]  = station_packet[s].hitmap;
    assign slot_free[s]      = g_station[s].u_superpixel.slot_free;
    assign slot_filling[s]   = g_station[s].u_superpixel.slot_filling;
    assign slot_ready[s]     = g_station[s].u_superpixel.slot_ready;
    assign slot_hitmap[s]    = g_station[s].u_superpixel.slot_hitmap_r;
    assign waiting[s]        = g_station[s].u_superpixel.control.waiting;
    assign waiting_hitmap[s] = g_station[s].u_superpixel.waiting_hitmap_r;
    assign orphan[s]         = g_station[s].u_superpixel.orphan;
    assign hit[s]            = g_station[s].u_superpixel.hit;
    assign lost[s]           = g_station[s].u_superpixel.lost;
    assign done[s]           = g_station[s].u_superpixel.done;
    assign release_pixel[s]  = g_station[s].u_superpixel.release_pixel;
    assign tot[s]            = g_station[s].u_superpixel.pixel_tot;
    assign fine[s]           = g_station[s].u_superpixel.pixel_fine;
    for (genvar p = 0; p < SP_PIXELS; p++) begin : g_pixel
      assign state_legal[s][p] = g_station[s].u_superpixel.g_pixel[p].u_pixel.state_legal;
      assign busy[s][p]        = g_station[s].u_superpixel.g_pixel[p].u_pixel.busy;
    end
  end

  oq_station_checks #(
      .N_STATIONS(N_STATIONS),
      .N_SLOTS   (N_SLOTS)
  ) u_station_checks (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_request       (request),
      .i_grant         (grant),
      .i_packet_hitmap (packet_hitmap),
      .i_slot_free     (slot_free),
      .i_slot_filling  (slot_filling),
      .i_slot_ready    (slot_ready),
      .i_slot_hitmap   (slot_hitmap),
      .i_waiting       (waiting),
      .i_waiting_hitmap(waiting_hitmap),
      .i_orphan        (orphan),
      .i_hit           (hit),
      .i_lost          (lost),
      .i_done          (done),
      .i_release       (release_pixel),
      .i_tot           (tot),
      .i_fine          (fine),
      .i_busy          (busy),
      .i_state_legal   (state_legal)
  );
`endif

endmodule

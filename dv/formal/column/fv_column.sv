// =============================================================================
// fv_column.sv : formal harness of the eight-station column
// =============================================================================

module fv_column
  import oq_pkg::*;
#(
    localparam int N_STATIONS = 8,
    localparam int N_INPUTS   = N_STATIONS * SP_PIXELS,
    localparam int LOST_W     = $clog2(2 * N_INPUTS + 1),
    localparam int UPSET_W    = $clog2(N_STATIONS + 2),
    localparam int WAIT_W     = $clog2(N_STATIONS) + 1
) (
    input logic                                      i_clk,
    input logic                                      i_rst_n,
    input oq_time_t                                  i_crossing,
    input logic     [   N_INPUTS-1:0]                i_discriminator,
    input logic     [   N_INPUTS-1:0][FINE_BITS-1:0] i_fine_time,
    input logic                                      i_test_pulse,
    input logic                                      i_cfg_we,
    input logic     [  STATION_W-1:0]                i_cfg_station,
    input logic     [2*SP_PIXELS-1:0]                i_cfg_data,
    input logic     [  STATION_W-1:0]                i_scrub_station,
    input logic     [ N_STATIONS-1:0]                i_free_request
);

  logic           [2*SP_PIXELS-1:0] cfg_rdata;
  logic                             bus_valid;
  oq_bus_packet_t                   bus_packet;
  logic           [     LOST_W-1:0] lost_hits;
  logic           [    UPSET_W-1:0] upset_inc;

  oq_column #(
      .N_STATIONS(N_STATIONS)
  ) dut (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_crossing     (i_crossing),
      .i_discriminator(i_discriminator),
      .i_fine_time    (i_fine_time),
      .i_test_pulse   (i_test_pulse),
      .i_cfg_we       (i_cfg_we),
      .i_cfg_station  (i_cfg_station),
      .i_cfg_data     (i_cfg_data),
      .o_cfg_rdata    (cfg_rdata),
      .i_scrub_station(i_scrub_station),
      .o_bus_valid    (bus_valid),
      .o_bus_packet   (bus_packet),
      .o_lost_hits    (lost_hits),
      .o_upset_inc    (upset_inc)
  );

  // The same ring alone, with requests that follow no super-pixel rule
  fv_token_ring #(
      .N_STATIONS(N_STATIONS)
  ) u_free_ring (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_request(i_free_request)
  );

  // ---------------------------------------------------------------------------
  // Reset in the first cycle
  // ---------------------------------------------------------------------------

  // Formal harness only: the first-cycle flag relies on its initial value
  logic first_r = 1'b1;

  always_ff @(posedge i_clk) begin
    first_r <= 1'b0;
  end

  always_comb begin
    if (first_r) begin
      assume (!i_rst_n);
    end
    assume (int'(i_scrub_station) < N_STATIONS);
  end

  // ---------------------------------------------------------------------------
  // Crossings each station has requested without a grant
  // ---------------------------------------------------------------------------

  logic [N_STATIONS-1:0][WAIT_W-1:0] waited_r;

  always_ff @(posedge i_clk) begin
    for (int s = 0; s < N_STATIONS; s++) begin
      if (!i_rst_n || !dut.request[s] || dut.grant[s]) begin
        waited_r[s] <= '0;
      end else begin
        waited_r[s] <= waited_r[s] + WAIT_W'(1);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------

  always_comb begin
    if (!first_r && i_rst_n) begin
      assert ((dut.request == '0) || ($countones(dut.grant) == 1));
      assert ((dut.request != '0) || (dut.grant == '0));
      assert ((dut.grant & ~dut.request) == '0);
      assert (bus_valid == (dut.request != '0));
      assert (!bus_valid || dut.grant[bus_packet.station[$clog2(N_STATIONS)-1:0]]);
    end
  end

  // A station that keeps requesting is granted within N_STATIONS crossings
  always_comb begin
    if (!first_r) begin
      for (int s = 0; s < N_STATIONS; s++) begin
        assert (waited_r[s] < WAIT_W'(N_STATIONS));
      end
    end
  end

endmodule

// =============================================================================
// oq_seu_scrubber.sv : configuration scrub position
// =============================================================================

module oq_seu_scrubber #(
    parameter  int N_STATIONS = oq_pkg::N_STATIONS,
    localparam int STATION_W  = oq_pkg::STATION_W
) (
    input  logic                 i_clk,
    input  logic                 i_rst_n,
    output logic [STATION_W-1:0] o_station,
    output logic                 o_mismatch
);

  localparam logic [STATION_W-1:0] LAST = STATION_W'(N_STATIONS - 1);

  logic [STATION_W-1:0] station;
  logic [STATION_W-1:0] station_nxt;

  assign station_nxt = (station >= LAST) ? '0 : station + STATION_W'(1);

  oq_tmr_reg #(
      .WIDTH       (STATION_W),
      .RESET_VALUE ('0),
      .SELF_CORRECT(1'b1)
  ) u_station (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_load    (1'b1),
      .i_d       (station_nxt),
      .o_value   (station),
      .o_mismatch(o_mismatch)
  );

  assign o_station = station;

`ifndef SYNTHESIS
  // First-edge guard
  logic past_valid;

  oq_assert_start u_assert_start (
      .i_clk       (i_clk),
      .o_past_valid(past_valid)
  );

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

  initial begin
    assert (N_STATIONS >= 2 && N_STATIONS <= (1 << STATION_W))
    else $fatal(1, "oq_seu_scrubber: %0d stations do not fit %0d bits", N_STATIONS, STATION_W);
  end

  a_in_range :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n) || !i_rst_n || !$sampled(past_valid)) int'(station) < N_STATIONS)
  else $error("oq_seu_scrubber: position %0d out of range", station);

  a_walk :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n) || !i_rst_n || !$sampled(past_valid)) !o_mismatch |=> station == $past(
      station_nxt
  ))
  else $error("oq_seu_scrubber: position skipped a station");
`endif

endmodule

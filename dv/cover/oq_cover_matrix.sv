// =============================================================================
// oq_cover_matrix.sv : cover groups of the super-pixel and column
// =============================================================================

module oq_cover_superpixel
  import oq_pkg::*;
(
  input logic i_clk,
  input logic i_rst_n,
  input logic i_full,
  input logic i_wait_new,
  input logic i_lose_new,
  input logic i_pixel_lost
);

  // A group that finds both slots taken waits, or is lost when a group
  // already waits. A busy pixel hit again loses its hit.
  covergroup cg_superpixel_full @(posedge i_clk);
    option.per_instance = 0;
    group_waits : coverpoint i_wait_new iff (i_rst_n) {
      bins slots_full = {1'b1};
    }
    group_lost : coverpoint i_lose_new iff (i_rst_n) {
      bins slots_and_waiting_full = {1'b1};
    }
    pixel_hit_again : coverpoint i_pixel_lost iff (i_rst_n && i_full) {
      bins slots_full = {1'b1};
    }
  endgroup

  cg_superpixel_full superpixel_full = new;

endmodule

module oq_cover_fine_time
  import oq_pkg::*;
(
  input logic                                i_clk,
  input logic                                i_rst_n,
  input logic [SP_PIXELS-1:0]                i_discriminator,
  input logic [SP_PIXELS-1:0][FINE_BITS-1:0] i_fine_time,
  input logic                                i_test_pulse,
  input logic [2*SP_PIXELS-1:0]              i_cfg_data,
  input logic [SP_PIXELS-1:0]                i_hit,
  input logic [SP_PIXELS-1:0]                i_release,
  input logic [SP_PIXELS-1:0]                i_lost,
  input logic [SP_PIXELS-1:0][FINE_BITS-1:0] i_pixel_fine
);

  // Discriminator and enabled test pulse of the crossing that a hit rises in
  logic [SP_PIXELS-1:0] discriminator_r;
  logic [SP_PIXELS-1:0] pulse_r;
  logic [SP_PIXELS-1:0] accept;
  logic [SP_PIXELS-1:0] offered_other;

  always_ff @(posedge i_clk) begin
    for (int p = 0; p < SP_PIXELS; p++) begin
      discriminator_r[p] <= i_discriminator[p];
      pulse_r[p]         <= i_test_pulse && i_cfg_data[2*p+1];
    end
  end

  always_comb begin
    for (int p = 0; p < SP_PIXELS; p++) begin
      accept[p]        = i_hit[p] && !i_release[p];
      offered_other[p] = i_lost[p] && (i_fine_time[p] != i_pixel_fine[p]);
    end
  end

  // A hit of the test pulse alone takes 0, one whose discriminator rises with
  // the pulse takes the TDC value, and a lost edge on a busy pixel meets a
  // TDC value other than the one held
  covergroup cg_superpixel_fine_time @(posedge i_clk);
    option.per_instance = 0;
    pulse_only : coverpoint (|(accept & ~discriminator_r)) iff (i_rst_n) {
      bins taken_zero = {1'b1};
    }
    edge_with_pulse : coverpoint (|(accept & discriminator_r & pulse_r)) iff (i_rst_n) {
      bins taken_value = {1'b1};
    }
    busy_edge : coverpoint (|offered_other) iff (i_rst_n) {
      bins held = {1'b1};
    }
  endgroup

  cg_superpixel_fine_time superpixel_fine_time = new;

endmodule

module oq_cover_column #(
  parameter int N_STATIONS = oq_pkg::N_STATIONS
) (
  input logic                  i_clk,
  input logic                  i_rst_n,
  input logic [N_STATIONS-1:0] i_request
);

  covergroup cg_column_requests @(posedge i_clk);
    option.per_instance = 0;
    all_stations : coverpoint (&i_request) iff (i_rst_n) {
      bins requesting = {1'b1};
    }
  endgroup

  cg_column_requests column_requests = new;

endmodule

bind oq_superpixel oq_cover_superpixel u_cover (
  .i_clk       (i_clk),
  .i_rst_n     (i_rst_n),
  .i_full      (!(|slot_free)),
  .i_wait_new  (wait_new),
  .i_lose_new  (lose_new),
  .i_pixel_lost(|lost)
);

bind oq_superpixel oq_cover_fine_time u_cover_fine_time (
  .i_clk          (i_clk),
  .i_rst_n        (i_rst_n),
  .i_discriminator(i_discriminator),
  .i_fine_time    (i_fine_time),
  .i_test_pulse   (i_test_pulse),
  .i_cfg_data     (o_cfg_data),
  .i_hit          (hit),
  .i_release      (release_pixel),
  .i_lost         (lost),
  .i_pixel_fine   (pixel_fine)
);

bind oq_column oq_cover_column #(
  .N_STATIONS(N_STATIONS)
) u_cover (
  .i_clk    (i_clk),
  .i_rst_n  (i_rst_n),
  .i_request(request)
);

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

bind oq_column oq_cover_column #(
  .N_STATIONS(N_STATIONS)
) u_cover (
  .i_clk    (i_clk),
  .i_rst_n  (i_rst_n),
  .i_request(request)
);

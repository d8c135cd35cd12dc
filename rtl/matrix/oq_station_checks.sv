// =============================================================================
// oq_station_checks.sv : super-pixel and pixel assertions of a column
// =============================================================================

// Each property covers every station and pixel of the column in one vector
// expression. Written inside the super-pixel and the pixel, they gave every
// station its own copy of the code and of the sampled values in the Verilator
// model, which could then not share one super-pixel function.
module oq_station_checks #(
    parameter  int N_STATIONS   = oq_pkg::N_STATIONS,
    parameter  int N_SLOTS      = 2,
    parameter  int SLOT_TIMEOUT = oq_pkg::TOT_MAX + 4,
    localparam int SP_PIXELS    = oq_pkg::SP_PIXELS,
    localparam int HITMAP_W     = oq_pkg::HITMAP_W,
    localparam int TOT_BITS     = oq_pkg::TOT_BITS,
    localparam int FINE_BITS    = oq_pkg::FINE_BITS
) (
    input logic                                                i_clk,
    input logic                                                i_rst_n,
    input logic [N_STATIONS-1:0]                               i_request,
    input logic [N_STATIONS-1:0]                               i_grant,
    input logic [N_STATIONS-1:0][ HITMAP_W-1:0]                i_packet_hitmap,
    input logic [N_STATIONS-1:0][  N_SLOTS-1:0]                i_slot_free,
    input logic [N_STATIONS-1:0][  N_SLOTS-1:0]                i_slot_filling,
    input logic [N_STATIONS-1:0][  N_SLOTS-1:0]                i_slot_ready,
    input logic [N_STATIONS-1:0][  N_SLOTS-1:0][ HITMAP_W-1:0] i_slot_hitmap,
    input logic [N_STATIONS-1:0]                               i_waiting,
    input logic [N_STATIONS-1:0][ HITMAP_W-1:0]                i_waiting_hitmap,
    input logic [N_STATIONS-1:0][SP_PIXELS-1:0]                i_orphan,
    input logic [N_STATIONS-1:0][SP_PIXELS-1:0]                i_hit,
    input logic [N_STATIONS-1:0][SP_PIXELS-1:0]                i_lost,
    input logic [N_STATIONS-1:0][SP_PIXELS-1:0]                i_done,
    input logic [N_STATIONS-1:0][SP_PIXELS-1:0]                i_release,
    input logic [N_STATIONS-1:0][SP_PIXELS-1:0][ TOT_BITS-1:0] i_tot,
    input logic [N_STATIONS-1:0][SP_PIXELS-1:0][FINE_BITS-1:0] i_fine,
    input logic [N_STATIONS-1:0][SP_PIXELS-1:0]                i_busy,
    input logic [N_STATIONS-1:0][SP_PIXELS-1:0]                i_state_legal
);

`ifndef SYNTHESIS
  // First-edge guard
  logic past_valid;

  oq_assert_start u_assert_start (
      .i_clk       (i_clk),
      .o_past_valid(past_valid)
  );

  // ---------------------------------------------------------------------------
  // Per-station and per-pixel terms
  // ---------------------------------------------------------------------------

  logic [N_STATIONS-1:0]                                packet_empty;
  logic [N_STATIONS-1:0][  N_SLOTS-1:0]                 slot_empty;
  logic [N_STATIONS-1:0][  N_SLOTS-1:0]                 slot_in_waiting;
  logic [N_STATIONS-1:0][  N_SLOTS-1:0]                 waiting_now;
  logic [N_STATIONS-1:0]                                both_filling;
  logic [N_STATIONS-1:0]                                slots_overlap;
  logic [N_STATIONS-1:0][SP_PIXELS-1:0]                 tot_zero;
  logic [N_STATIONS-1:0][SP_PIXELS-1:0]                 hold;
  logic [N_STATIONS-1:0][SP_PIXELS-1:0][ TOT_BITS-1:0] hold_tot;
  logic [N_STATIONS-1:0][SP_PIXELS-1:0][FINE_BITS-1:0] busy_fine;

  always_comb begin
    for (int s = 0; s < N_STATIONS; s++) begin
      packet_empty[s]  = (i_packet_hitmap[s] == '0);
      both_filling[s]  = i_slot_filling[s][0] && i_slot_filling[s][1];
      slots_overlap[s] = ((i_slot_hitmap[s][0] & i_slot_hitmap[s][1]) != '0);
      for (int i = 0; i < N_SLOTS; i++) begin
        slot_empty[s][i]      = (i_slot_hitmap[s][i] == '0);
        slot_in_waiting[s][i] = ((i_slot_hitmap[s][i] & i_waiting_hitmap[s]) != '0);
        waiting_now[s][i]     = i_waiting[s];
      end
      for (int p = 0; p < SP_PIXELS; p++) begin
        tot_zero[s][p]  = (i_tot[s][p] == '0);
        hold[s][p]      = i_done[s][p] && !i_release[s][p];
        hold_tot[s][p]  = {TOT_BITS{hold[s][p]}};
        busy_fine[s][p] = {FINE_BITS{i_busy[s][p]}};
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Super-pixels
  // ---------------------------------------------------------------------------

  a_grant_needs_request :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n) || !i_rst_n || !$sampled(past_valid)) (i_grant & ~i_request) == '0)
  else $error("oq_superpixel: grant without request, grants %h", $sampled(i_grant));

  a_request_held :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n) || !i_rst_n || !$sampled(past_valid)) (i_request & ~i_grant) != '0 |=> ($past(
      i_request & ~i_grant
  ) & ~i_request) == '0)
  else $error("oq_superpixel: request dropped before grant, requests %h", $sampled(i_request));

  a_packet_has_hits :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n) || !i_rst_n || !$sampled(past_valid)) (i_grant & packet_empty) == '0)
  else $error("oq_superpixel: granted packet with empty hitmap, grants %h", $sampled(i_grant));

  a_slot_legal :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n) || !i_rst_n || !$sampled(past_valid))
    (i_slot_free | i_slot_filling | i_slot_ready) == '1)
  else $error("oq_superpixel: illegal slot state");

  a_slot_hitmap :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n) || !i_rst_n || !$sampled(past_valid)) (i_slot_ready & slot_empty) == '0)
  else $error("oq_superpixel: ready slot with empty hitmap, empty %h", $sampled(slot_empty));

  // The repetition counts per slot, so each slot keeps a property of its own
  for (genvar s = 0; s < N_STATIONS; s++) begin : g_station
    for (genvar i = 0; i < N_SLOTS; i++) begin : g_slot
      a_slot_frees :
      assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n) || !i_rst_n || !$sampled(past_valid))
        i_slot_filling[s][i] [* SLOT_TIMEOUT + 1] |=> !i_slot_filling[s][i])
      else $error("oq_superpixel: station %0d slot %0d filling too long", s, i);
    end
  end

  a_slot_waiting_disjoint :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n) || !i_rst_n || !$sampled(past_valid))
    (i_slot_filling & waiting_now & slot_in_waiting) == '0)
  else $error("oq_superpixel: pixel in a slot and in the waiting group");

  a_orphan_released :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n) || !i_rst_n || !$sampled(past_valid)) i_orphan != '0 |=> (i_done & $past(
      i_orphan
  )) == '0)
  else $error("oq_superpixel: orphan pixel still done after its release");

  a_slots_disjoint :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n) || !i_rst_n || !$sampled(past_valid)) (both_filling & slots_overlap) == '0)
  else $error("oq_superpixel: pixel in both slots, overlaps %h", $sampled(slots_overlap));

  // ---------------------------------------------------------------------------
  // Pixels
  // ---------------------------------------------------------------------------

  a_release_when_done_or_hit :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n) || !i_rst_n || !$sampled(past_valid)) (i_release & ~(i_done | i_hit)) == '0)
  else $error("oq_pixel: release while neither done nor hit");

  a_hit_or_lost :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n) || !i_rst_n || !$sampled(past_valid)) (i_hit & i_lost) == '0)
  else $error("oq_pixel: hit and lost together, lost %h", $sampled(i_lost));

  a_done_holds :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n) || !i_rst_n || !$sampled(past_valid)) hold != '0 |=> ($past(
      hold
  ) & ~i_done) == '0 && (($past(
      i_tot
  ) ^ i_tot) & $past(
      hold_tot
  )) == '0)
  else $error("oq_pixel: done dropped or ToT changed before release");

  // A busy pixel keeps its fine time. Only the edge that accepts a hit loads
  // it, and the pixel is idle before that edge.
  a_fine_holds :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n) || !i_rst_n || !$sampled(past_valid)) i_busy != '0 |=> (($past(
      i_fine
  ) ^ i_fine) & $past(
      busy_fine
  )) == '0)
  else $error("oq_pixel: fine time changed while busy");

  // A pixel is done only after an edge at which it was busy, so its fine time
  // was taken before the packer can read it
  a_done_after_accept :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n) || !i_rst_n || !$sampled(past_valid)) i_done != '0 |-> (i_done & ~$past(
      i_busy
  )) == '0)
  else $error("oq_pixel: done without a busy cycle before, done %h", $sampled(i_done));

  a_tot_nonzero :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n) || !i_rst_n || !$sampled(past_valid)) (i_done & tot_zero) == '0)
  else $error("oq_pixel: done with zero ToT, zero %h", $sampled(tot_zero));

  a_state_legal :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n) || !i_rst_n || !$sampled(past_valid)) i_state_legal == '1)
  else $error("oq_pixel: illegal state, legal %h", $sampled(i_state_legal));
`endif

endmodule

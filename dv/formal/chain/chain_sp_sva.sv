// =============================================================================
// chain_sp_sva.sv : followed-hit properties as concurrent assertions
// =============================================================================

// The properties of the proof from the discriminators to the merge output,
// written again for the simulator. The testbench follows one accepted hit at
// a time and drives the events of that hit.
module chain_sp_sva #(
    parameter int N_STATIONS = 8,
    parameter int TIME_W     = 14,
    parameter int LOST_W     = 8,
    parameter int HITS_W     = 5,
    parameter int SEND_LIMIT = 48
) (
    input logic                              i_bx_clk,
    input logic                              i_per_clk,
    input logic                              i_rst_n,
    input logic [N_STATIONS-1:0][TIME_W-1:0] i_stamp,
    input logic [    LOST_W-1:0]             i_column_lost,
    input logic [    LOST_W-1:0]             i_shown_lost,
    input logic                              i_accept,
    input logic                              i_released,
    input logic [           2:0]             i_held,
    input logic                              i_on_bus,
    input logic                              i_at_eoc,
    input logic                              i_write,
    input logic                              i_drop,
    input logic                              i_overflow,
    input logic [    HITS_W-1:0]             i_overflow_hits,
    input logic [    HITS_W-1:0]             i_packet_hits,
    input logic                              i_delivered
);

  logic lost_r;
  logic sent_r;
  logic written_r;
  logic dropped_r;
  logic delivered_r;

  // Fate of the followed hit in the bx domain, cleared when a new one is taken
  always_ff @(posedge i_bx_clk) begin
    if (!i_rst_n) begin
      lost_r    <= 1'b0;
      sent_r    <= 1'b0;
      written_r <= 1'b0;
      dropped_r <= 1'b0;
    end else if (i_accept) begin
      lost_r    <= i_released;
      sent_r    <= 1'b0;
      written_r <= 1'b0;
      dropped_r <= 1'b0;
    end else begin
      sent_r    <= sent_r || i_on_bus;
      written_r <= written_r || (i_at_eoc && i_write);
      dropped_r <= dropped_r || (i_at_eoc && i_drop);
    end
  end

  // Crossing of the followed hit, which the stations stamp in one bx cycle
  logic              following_r;
  logic [TIME_W-1:0] stamp_r;

  always_ff @(posedge i_bx_clk) begin
    if (!i_rst_n) begin
      following_r <= 1'b0;
      stamp_r     <= '0;
    end else if (i_accept) begin
      following_r <= 1'b1;
      stamp_r     <= i_stamp[0];
    end
  end

  // A new hit is taken only after the last one left or was counted, so a
  // periphery cycle that sees the accept clears the delivered flag in time
  logic accept_seen_r;

  always_ff @(posedge i_per_clk) begin
    if (!i_rst_n) begin
      delivered_r   <= 1'b0;
      accept_seen_r <= 1'b0;
    end else begin
      accept_seen_r <= i_accept;
      if (i_accept && !accept_seen_r) begin
        delivered_r <= 1'b0;
      end else if (i_delivered) begin
        delivered_r <= 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Super-pixel and column
  // ---------------------------------------------------------------------------

  a_one_stamp :
  assert property (@(posedge i_bx_clk) disable iff (!i_rst_n) i_stamp == {N_STATIONS{i_stamp[0]}})
  else $error("chain_sp_sva: stations stamp different crossings");

  a_stamped_once :
  assert property (@(posedge i_bx_clk) disable iff (!i_rst_n)
    following_r && !i_accept |-> i_stamp[0] != stamp_r)
  else $error("chain_sp_sva: crossing %0d of the followed hit stamped again", stamp_r);

  a_loss_counted :
  assert property (@(posedge i_bx_clk) disable iff (!i_rst_n) i_column_lost == i_shown_lost)
  else
    $error(
        "chain_sp_sva: column counted %0d lost hits, pixels show %0d",
        $sampled(
            i_column_lost
        ),
        $sampled(
            i_shown_lost
        )
    );

  a_sent_once :
  assert property (@(posedge i_bx_clk) disable iff (!i_rst_n) i_on_bus |-> !sent_r)
  else $error("chain_sp_sva: followed hit sent on the column bus twice");

  a_sent_only_kept :
  assert property (@(posedge i_bx_clk) disable iff (!i_rst_n) i_on_bus |-> !lost_r)
  else $error("chain_sp_sva: followed hit sent after its group was lost");

  a_held_once :
  assert property (@(posedge i_bx_clk) disable iff (!i_rst_n) $countones(i_held) <= 1)
  else $error("chain_sp_sva: followed hit held in more than one slot or group");

  a_held_until_sent :
  assert property (@(posedge i_bx_clk) disable iff (!i_rst_n) (i_held != '0) |-> !lost_r && !sent_r)
  else $error("chain_sp_sva: followed hit still held after it was sent or lost");

  a_sent_in_time :
  assert property (@(posedge i_bx_clk) disable iff (!i_rst_n)
    i_accept && !i_released |-> ##[1:SEND_LIMIT] i_on_bus)
  else $error("chain_sp_sva: followed hit not sent within %0d crossings", SEND_LIMIT);

  // ---------------------------------------------------------------------------
  // End of column
  // ---------------------------------------------------------------------------

  a_one_fate :
  assert property (@(posedge i_bx_clk) disable iff (!i_rst_n) i_at_eoc |-> i_write != i_drop)
  else $error("chain_sp_sva: followed hit neither or both written and dropped");

  a_drop_counted :
  assert property (@(posedge i_bx_clk) disable iff (!i_rst_n)
    i_at_eoc && i_drop |-> i_overflow && (i_overflow_hits == i_packet_hits))
  else $error("chain_sp_sva: followed hit dropped without its overflow counts");

  a_written_once :
  assert property (@(posedge i_bx_clk) disable iff (!i_rst_n) i_at_eoc |-> !written_r && !dropped_r)
  else $error("chain_sp_sva: followed hit reached the end of column twice");

  // ---------------------------------------------------------------------------
  // Merge output
  // ---------------------------------------------------------------------------

  a_leaves_once :
  assert property (@(posedge i_per_clk) disable iff (!i_rst_n) i_delivered |-> !delivered_r)
  else $error("chain_sp_sva: followed hit left the merge twice");

  a_only_written_leaves :
  assert property (@(posedge i_per_clk) disable iff (!i_rst_n) i_delivered |-> written_r)
  else $error("chain_sp_sva: followed hit left the merge without being written");

  a_counted_stays :
  assert property (@(posedge i_per_clk) disable iff (!i_rst_n)
    i_delivered |-> !dropped_r && !lost_r)
  else $error("chain_sp_sva: followed hit left the merge after a loss count");

endmodule

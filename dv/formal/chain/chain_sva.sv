// =============================================================================
// chain_sva.sv : followed-packet properties as concurrent assertions
// =============================================================================

// The properties of the chain proof, written again for the simulator. The
// testbench follows one packet of column 0 at a time and drives the events of
// that packet.
module chain_sva (
    input logic i_bx_clk,
    input logic i_per_clk,
    input logic i_rst_n,
    input logic i_at_eoc,
    input logic i_write,
    input logic i_drop,
    input logic i_overflow,
    input logic i_delivered,
    input logic i_new_watch
);

  logic written_r;
  logic dropped_r;
  logic delivered_r;

  // Fate at the end of column, in the bx domain
  always_ff @(posedge i_bx_clk) begin
    if (!i_rst_n || i_new_watch) begin
      written_r <= 1'b0;
      dropped_r <= 1'b0;
    end else begin
      written_r <= written_r || (i_at_eoc && i_write);
      dropped_r <= dropped_r || (i_at_eoc && i_drop);
    end
  end

  always_ff @(posedge i_per_clk) begin
    if (!i_rst_n || i_new_watch) begin
      delivered_r <= 1'b0;
    end else if (i_delivered) begin
      delivered_r <= 1'b1;
    end
  end

  a_one_fate :
  assert property (@(posedge i_bx_clk) disable iff (!i_rst_n) i_at_eoc |-> i_write != i_drop)
  else $error("chain_sva: followed packet neither or both written and dropped");

  a_one_arrival :
  assert property (@(posedge i_bx_clk) disable iff (!i_rst_n) i_at_eoc |-> !written_r && !dropped_r)
  else $error("chain_sva: followed packet reached the end of column twice");

  a_drop_counted :
  assert property (@(posedge i_bx_clk) disable iff (!i_rst_n) i_at_eoc && i_drop |-> i_overflow)
  else $error("chain_sva: followed packet dropped without an overflow count");

  a_leaves_once :
  assert property (@(posedge i_per_clk) disable iff (!i_rst_n) i_delivered |-> !delivered_r)
  else $error("chain_sva: followed packet left the merge twice");

  a_only_written_leaves :
  assert property (@(posedge i_per_clk) disable iff (!i_rst_n) i_delivered |-> written_r)
  else $error("chain_sva: followed packet left the merge without being written");

  a_dropped_stays :
  assert property (@(posedge i_per_clk) disable iff (!i_rst_n) i_delivered |-> !dropped_r)
  else $error("chain_sva: followed packet left the merge after an overflow count");

endmodule

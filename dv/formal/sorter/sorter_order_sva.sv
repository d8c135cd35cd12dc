// =============================================================================
// sorter_order_sva.sv : sorted-output properties as concurrent assertions
// =============================================================================

// The properties of the order proof, written again for the simulator. The
// testbench connects it to the sorter's output and side-band.
module sorter_order_sva
  import oq_pkg::*;
(
    input logic       i_clk,
    input logic       i_rst_n,
    input logic       i_valid,
    input oq_sorted_t i_data,
    input logic       i_ready,
    input oq_time_t   i_released,
    input logic       i_released_valid,
    input logic       i_released_restart
);

  function automatic logic after(oq_time_t later, oq_time_t earlier);
    oq_time_t difference;
    difference = later - earlier;
    return (difference != '0) && !difference[TIME_W-1];
  endfunction

  logic     transfer;
  logic     sorted;
  logic     in_crossing_r;
  logic     have_previous_r;
  oq_time_t previous_r;

  assign transfer = i_valid && i_ready;
  assign sorted   = (i_data.record.kind == REC_PACKET) && !i_data.late;

  // A restart starts a new time base, after which order is checked afresh
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      in_crossing_r   <= 1'b0;
      have_previous_r <= 1'b0;
    end else if (transfer && sorted) begin
      in_crossing_r   <= !i_data.crossing_end;
      have_previous_r <= 1'b1;
      previous_r      <= i_data.record.crossing;
    end else if (i_released_restart) begin
      have_previous_r <= 1'b0;
    end
  end

  a_behind_released :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      transfer && sorted |-> i_released_valid && after(
      i_data.record.crossing, i_released
  ))
  else
    $error(
        "sorter_order_sva: crossing %0d at released-through %0d", i_data.record.crossing, i_released
    );

  a_one_crossing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      transfer && sorted && in_crossing_r |->
      !i_data.crossing_start && (i_data.record.crossing == previous_r))
  else $error("sorter_order_sva: crossing %0d interrupted", previous_r);

  a_crossing_start :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      transfer && sorted && !in_crossing_r |-> i_data.crossing_start)
  else $error("sorter_order_sva: crossing without a start mark");

  a_ascending :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      transfer && sorted && !in_crossing_r && have_previous_r |->
      after(
      i_data.record.crossing, previous_r
  ))
  else
    $error("sorter_order_sva: crossing %0d after crossing %0d", i_data.record.crossing, previous_r);

  a_alone_between :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      transfer && !sorted |->
      !in_crossing_r && i_data.crossing_start && i_data.crossing_end)
  else $error("sorter_order_sva: gap or late record inside a crossing");

endmodule

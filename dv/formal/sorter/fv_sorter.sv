// =============================================================================
// fv_sorter.sv : formal harness of sorted sorter output
// =============================================================================

module fv_sorter
  import oq_pkg::*;
#(
    parameter int SORT_WINDOW = 16,
    parameter int STORE_DEPTH = 16
) (
    input logic       i_clk,
    input logic       i_rst_n,
    input oq_time_t   i_now,
    input logic       i_now_valid,
    input logic       i_trigger_mode,
    input logic       i_valid,
    input oq_record_t i_record,
    input logic       i_ready
);

  logic                         ready;
  logic                         valid;
  oq_sorted_t                   data;
  oq_time_t                     released;
  logic                         released_valid;
  logic                         released_restart;
  logic                         late_inc;
  logic       [      COL_W-1:0] late_column;
  logic       [            1:0] upset_inc;
  logic                         loss_inc;
  logic       [GAP_COUNT_W-1:0] loss_packets;
  logic       [GAP_COUNT_W-1:0] loss_hits;
  logic                         stall;

  oq_sorter #(
      .SORT_WINDOW(SORT_WINDOW),
      .STORE_DEPTH(STORE_DEPTH)
  ) dut (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_ram_rst_n       (i_rst_n),
      .i_now             (i_now),
      .i_now_valid       (i_now_valid),
      .i_restart         (1'b0),
      .i_trigger_mode    (i_trigger_mode),
      .i_valid           (i_valid),
      .i_record          (i_record),
      .o_ready           (ready),
      .o_valid           (valid),
      .o_data            (data),
      .i_ready           (i_ready),
      .o_released        (released),
      .o_released_valid  (released_valid),
      .o_released_restart(released_restart),
      .o_late_inc        (late_inc),
      .o_late_column     (late_column),
      .o_upset_inc       (upset_inc),
      .o_loss_inc        (loss_inc),
      .o_loss_packets    (loss_packets),
      .o_loss_hits       (loss_hits),
      .o_stall           (stall)
  );

  // ---------------------------------------------------------------------------
  // Environment
  // ---------------------------------------------------------------------------

  // Formal harness only: the first-cycle flag relies on its initial value
  logic     first_r = 1'b1;
  oq_time_t now_r;
  logic     now_valid_r;

  always_ff @(posedge i_clk) begin
    first_r     <= 1'b0;
    now_r       <= i_now;
    now_valid_r <= i_now_valid;
  end

  // Now starts anywhere, the 14-bit wrap included, and steps by at most one
  // crossing per cycle once known
  always_comb begin
    if (first_r) begin
      assume (!i_rst_n);
    end
    if (!first_r && now_valid_r) begin
      assume (i_now_valid);
      assume ((i_now == now_r) || (i_now == now_r + 14'd1));
    end
  end

  // ---------------------------------------------------------------------------
  // Order of the output
  // ---------------------------------------------------------------------------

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

  assign transfer = i_rst_n && valid && i_ready;
  assign sorted   = (data.record.kind == REC_PACKET) && !data.late;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      in_crossing_r   <= 1'b0;
      have_previous_r <= 1'b0;
    end else if (transfer && sorted) begin
      in_crossing_r   <= !data.crossing_end;
      have_previous_r <= 1'b1;
      previous_r      <= data.record.crossing;
    end
  end

`ifdef FV_REACH
  // Reach check: two crossings leave in turn across the wrap of the time
  // within the depth
  always_comb begin
    reach_wrap :
    assert (!(transfer && sorted && !in_crossing_r && have_previous_r
              && (data.record.crossing < previous_r)));
  end
`else
  always_comb begin
    if (transfer && sorted) begin
      // Released-through never reaches a crossing still to come
      assert (released_valid && after(data.record.crossing, released));

      if (in_crossing_r) begin
        assert (!data.crossing_start && (data.record.crossing == previous_r));
      end else begin
        assert (data.crossing_start);
        if (have_previous_r) begin
          assert (after(data.record.crossing, previous_r));
        end
      end
    end

    // Gap and late records stand alone between crossings
    if (transfer && !sorted) begin
      assert (!in_crossing_r && data.crossing_start && data.crossing_end);
    end
  end
`endif

endmodule

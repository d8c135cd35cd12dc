// =============================================================================
// fv_trigger.sv : formal harness of exact trigger matching
// =============================================================================

// The crossing records, the released crossing and the sorted records are
// built here from a few free inputs, so that the solver only chooses what
// matters to matching: triggers, the crossings of the records, the steps of
// the released crossing, the latency, the window and the backpressure. The
// hit data of a packet is free as well, and the watched record must leave
// with all of it.
module fv_trigger
  import oq_pkg::*;
#(
    parameter int       DEPTH      = 4,
    parameter int       PENDING    = 2,
    parameter oq_time_t FIRST_TIME = 14'h3FF8,
    parameter int       BURST      = 5,
    parameter int       STALL      = 5,
    parameter int       LEAVE_STEP = 22
) (
    input logic               i_clk,
    input logic               i_rst_n,
    input logic         [1:0] i_latency,
    input logic         [1:0] i_window,
    input logic               i_trigger,
    input logic               i_valid,
    input logic               i_gap,
    input logic         [3:0] i_back,
    input oq_hit_data_t       i_hit_data,
    input logic         [3:0] i_lag,
    input logic               i_release_step,
    input logic               i_ready,
    input logic         [2:0] i_watch_record,
    input logic         [1:0] i_watch_trigger
);

  localparam int COUNT_W = $clog2(PENDING + 1);

  // ---------------------------------------------------------------------------
  // Environment state
  // ---------------------------------------------------------------------------

  // Formal harness only: the first-cycle flag and the step count rely on
  // their initial values
  logic                   first_r = 1'b1;
  logic     [        4:0] step_r = '0;
  logic                   now_valid_r;
  oq_time_t               now_r;
  logic                   released_valid_r;
  oq_time_t               released_r;
  logic                   held_r;
  oq_time_t               held_crossing_r;
  logic                   held_gap_r;
  oq_hit_data_t           held_hit_data_r;
  logic                   last_valid_r;
  oq_time_t               last_r;
  logic     [       15:0] in_count_r;
  logic     [EVENT_W-1:0] trigger_count_r;
  logic     [        1:0] latency_r;
  logic     [        1:0] window_r;
  logic     [        2:0] watch_record_r;
  logic     [        1:0] watch_trigger_r;

  // The overlap run fixes a window of two crossings at a latency of two, takes
  // no gap record and no backpressure, and watches the second trigger, so that
  // a record copied into two events is reached within its depth
  logic                   gap;
  logic                   out_ready;
  logic     [        1:0] latency;
  logic     [        1:0] window;
  logic     [        1:0] watch_trigger;

`ifdef FV_OVERLAP
  assign gap           = 1'b0;
  assign out_ready     = 1'b1;
  assign latency       = 2'd2;
  assign window        = 2'd2;
  assign watch_trigger = 2'd1;
`else
  assign gap           = i_gap;
  assign out_ready     = i_ready;
  assign latency       = latency_r;
  assign window        = window_r;
  assign watch_trigger = watch_trigger_r;
`endif

  // The burst run takes triggers and records only in its first BURST steps,
  // and backpressure only in its first STALL steps, and then drains, so that
  // every event of the burst leaves within the depth. The released crossing
  // trails the newest crossing record by 1 to 4 crossings throughout, which
  // bounds the drain.
  logic                   burst;
  logic                   stall_open;
  logic     [        3:0] lag;

`ifdef FV_BURST
  assign burst      = step_r < 5'(BURST);
  assign stall_open = step_r < 5'(STALL);
  assign lag        = {2'b00, i_lag[1:0]};
`else
  assign burst      = 1'b1;
  assign stall_open = 1'b1;
  assign lag        = i_lag;
`endif

  // ---------------------------------------------------------------------------
  // Inputs of the matcher
  // ---------------------------------------------------------------------------

  logic       xing_valid;
  oq_xing_t   xing;
  oq_time_t   released;
  logic       released_valid;
  oq_sorted_t data;
  logic       ready;

  assign xing_valid = !first_r;

  always_comb begin
    xing              = '0;
    xing.crossing     = now_valid_r ? now_r + 1'b1 : FIRST_TIME;
    xing.label        = xing.crossing;
    xing.event_number = trigger_count_r;
    xing.trigger      = i_trigger;
  end

  // The released crossing starts up to 16 crossings behind the first now
  // and steps by at most one crossing per cycle
  assign released_valid = now_valid_r;
  assign released       = released_valid_r ? released_r + oq_time_t'(i_release_step)
                                           : now_r - 1'b1 - oq_time_t'(lag);

  always_comb begin
    data                 = '0;
    data.record.kind     = gap ? REC_GAP : REC_PACKET;
    data.record.crossing = now_r - 1'b1 - oq_time_t'(i_back);
    data.record.hitmap   = HITMAP_W'(!gap && (in_count_r == 16'(watch_record_r)));
    data.record.hit_data = gap ? '0 : i_hit_data;
    data.crossing_start  = 1'b1;
    data.crossing_end    = 1'b1;
  end

  logic                   valid;
  oq_out_t                out;
  oq_time_t               out_released;
  logic                   out_released_valid;
  logic                   out_released_restart;
  logic                   accepted_inc;
  logic     [COUNT_W-1:0] refused_inc;
  logic                   unmatched_inc;
  logic     [  COL_W-1:0] unmatched_column;
  logic                   truncated_inc;
  logic                   upset;

  // The loss queue only holds back loss counts, which feed nothing back into
  // the stream, so it is left out as in every build with a sort window of at
  // least the largest latency
  oq_trigger #(
      .DEPTH       (DEPTH),
      .PENDING     (PENDING),
      .READ_LATENCY(2),
      .LOSS_DEPTH  (0)
  ) dut (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_ram_rst_n       (i_rst_n),
      .i_trigger_mode    (1'b1),
      .i_latency         (LATENCY_W'(latency)),
      .i_window          (WINDOW_W'(window)),
      .i_xing_valid      (xing_valid),
      .i_xing            (xing),
      .i_valid           (i_valid),
      .i_data            (data),
      .o_ready           (ready),
      .i_released        (released),
      .i_released_valid  (released_valid),
      .i_released_restart(1'b0),
      .o_valid           (valid),
      .o_data            (out),
      .i_ready           (out_ready),
      .o_released        (out_released),
      .o_released_valid  (out_released_valid),
      .o_released_restart(out_released_restart),
      .o_accepted_inc    (accepted_inc),
      .o_refused_inc     (refused_inc),
      .o_unmatched_inc   (unmatched_inc),
      .o_unmatched_column(unmatched_column),
      .o_truncated_inc   (truncated_inc),
      .o_upset           (upset)
  );

  trigger_match_sva u_check (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_latency      (LATENCY_W'(latency)),
      .i_window       (WINDOW_W'(window)),
      .i_xing_valid   (xing_valid),
      .i_xing         (xing),
      .i_accepted     (accepted_inc),
      .i_in_valid     (i_valid),
      .i_in_data      (data),
      .i_in_ready     (ready),
      .i_valid        (valid),
      .i_data         (out),
      .i_ready        (out_ready),
      .i_full_wait    (dut.write_waiting),
      .i_floor_load   (dut.floor_load),
      .i_floor_valid  (released_valid),
      .i_floor        (released),
      .i_watch_record (16'(watch_record_r)),
      .i_watch_trigger(16'(watch_trigger))
  );

  // ---------------------------------------------------------------------------
  // Environment
  // ---------------------------------------------------------------------------

  function automatic logic precedes(oq_time_t later, oq_time_t earlier);
    oq_time_t difference;
    difference = later - earlier;
    return difference[TIME_W-1];
  endfunction

  // Step count, saturating
  always_ff @(posedge i_clk) begin
    if (step_r != '1) begin
      step_r <= step_r + 1'b1;
    end
  end

  // Latency 1 to 3, window 1 to 3 and the watched record and trigger are
  // chosen in the first cycle and held
  always_ff @(posedge i_clk) begin
    first_r <= 1'b0;
    if (first_r) begin
      latency_r       <= i_latency;
      window_r        <= i_window;
      watch_record_r  <= i_watch_record;
      watch_trigger_r <= i_watch_trigger;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      now_valid_r      <= 1'b0;
      now_r            <= '0;
      released_valid_r <= 1'b0;
      released_r       <= '0;
      held_r           <= 1'b0;
      held_crossing_r  <= '0;
      held_gap_r       <= 1'b0;
      held_hit_data_r  <= '0;
      last_valid_r     <= 1'b0;
      last_r           <= '0;
      in_count_r       <= '0;
      trigger_count_r  <= '0;
    end else begin
      if (xing_valid) begin
        now_valid_r <= 1'b1;
        now_r       <= xing.crossing;
        if (i_trigger) begin
          trigger_count_r <= trigger_count_r + 1'b1;
        end
      end
      released_valid_r <= released_valid;
      released_r       <= released;
      held_r           <= i_valid && !ready;
      held_crossing_r  <= data.record.crossing;
      held_gap_r       <= gap;
      held_hit_data_r  <= data.record.hit_data;
      if (i_valid && ready) begin
        in_count_r <= in_count_r + 1'b1;
        if (!gap) begin
          last_valid_r <= 1'b1;
          last_r       <= data.record.crossing;
        end
      end
    end
  end

  always_comb begin
    if (first_r) begin
      assume (!i_rst_n);
      assume (i_latency != '0);
      assume (i_window != '0);
    end else begin
      assume (i_rst_n);
    end

    if (i_rst_n && released_valid) begin
      assume (precedes(released, now_r));
    end

    // Records of past crossings in ascending order, each after the released
    // crossing, held stable under backpressure
    if (i_valid) begin
      assume (i_rst_n && now_valid_r);
      assume (precedes(released, data.record.crossing));
      if (last_valid_r && !gap) begin
        assume (!precedes(data.record.crossing, last_r));
      end
    end
    if (held_r) begin
      assume (i_valid && (data.record.crossing == held_crossing_r) && (gap == held_gap_r)
              && (data.record.hit_data == held_hit_data_r));
    end

    // Drain after the burst
`ifdef FV_BURST
    assume (i_release_step);
`endif
    if (!burst) begin
      assume (!i_trigger);
      if (!held_r) begin
        assume (!i_valid);
      end
    end
    if (!stall_open) begin
      assume (i_ready);
    end
  end

  // ---------------------------------------------------------------------------
  // Drain bound
  // ---------------------------------------------------------------------------

  // Every trigger accepted in the burst has sent its whole event by
  // LEAVE_STEP, so the proof follows each of them to its end
`ifdef FV_BURST
`ifndef FV_REACH
  always_comb begin
    if (i_rst_n && (step_r >= 5'(LEAVE_STEP))) begin
      drained :
      assert (u_check.event_count_r == u_check.accepted_count_r && !u_check.in_event_r);
    end
  end
`endif
`endif

endmodule

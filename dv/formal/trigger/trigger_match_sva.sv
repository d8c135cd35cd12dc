// =============================================================================
// trigger_match_sva.sv : exact trigger matching properties
// =============================================================================

// One record and one accepted trigger are watched, chosen by their index in
// the input stream and among accepted triggers. The watched record must differ
// from every other record of its window. With FORMAL defined the properties
// are immediate assertions for the proof, and otherwise concurrent assertions
// that a testbench binds to oq_trigger. The latency and window must stay
// constant while the properties are checked, and no trigger may be dropped by
// a bx reset, so that events and accepted triggers stay in step.
module trigger_match_sva
  import oq_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input logic     [LATENCY_W-1:0] i_latency,
    input logic     [ WINDOW_W-1:0] i_window,
    input logic                     i_xing_valid,
    input oq_xing_t                 i_xing,
    input logic                     i_accepted,

    input logic       i_in_valid,
    input oq_sorted_t i_in_data,
    input logic       i_in_ready,

    input logic    i_valid,
    input oq_out_t i_data,
    input logic    i_ready,

    // Buffer full with a record waiting, and the crossings never held
    input logic     i_full_wait,
    input logic     i_floor_load,
    input logic     i_floor_valid,
    input oq_time_t i_floor,

    input logic [15:0] i_watch_record,
    input logic [15:0] i_watch_trigger
);

  function automatic logic precedes(oq_time_t later, oq_time_t earlier);
    oq_time_t difference;
    difference = later - earlier;
    return difference[TIME_W-1];
  endfunction

  // ---------------------------------------------------------------------------
  // Register values in use
  // ---------------------------------------------------------------------------

  oq_time_t latency;
  oq_time_t width;

  assign latency = (i_latency == '0) ? oq_time_t'(1)
                 : (int'(i_latency) > TRIG_LATENCY_MAX) ? oq_time_t'(TRIG_LATENCY_MAX)
                 : oq_time_t'(i_latency);
  assign width   = (i_window == '0) ? oq_time_t'(1)
                 : (int'(i_window) > TRIG_WINDOW_MAX) ? oq_time_t'(TRIG_WINDOW_MAX)
                 : oq_time_t'(i_window);

  // ---------------------------------------------------------------------------
  // Watched record
  // ---------------------------------------------------------------------------

  logic              in_transfer;
  logic       [15:0] in_count_r;
  logic              record_seen_r;
  oq_record_t        record_r;

  assign in_transfer = i_in_valid && i_in_ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      in_count_r    <= '0;
      record_seen_r <= 1'b0;
      record_r      <= '0;
    end else if (in_transfer) begin
      in_count_r <= in_count_r + 1'b1;
      if ((in_count_r == i_watch_record) && (i_in_data.record.kind == REC_PACKET)
          && !i_in_data.late) begin
        record_seen_r <= 1'b1;
        record_r      <= i_in_data.record;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Watched trigger
  // ---------------------------------------------------------------------------

  logic                   trigger_taken;
  logic     [       15:0] accepted_count_r;
  logic                   trigger_seen_r;
  oq_time_t               trigger_crossing_r;
  logic     [EVENT_W-1:0] trigger_number_r;

  assign trigger_taken = i_accepted && (accepted_count_r == i_watch_trigger);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      accepted_count_r   <= '0;
      trigger_seen_r     <= 1'b0;
      trigger_crossing_r <= '0;
      trigger_number_r   <= '0;
    end else if (i_accepted) begin
      accepted_count_r <= accepted_count_r + 1'b1;
      if (trigger_taken) begin
        trigger_seen_r     <= 1'b1;
        trigger_crossing_r <= i_xing.crossing;
        trigger_number_r   <= i_xing.event_number;
      end
    end
  end

  oq_time_t window_start;
  oq_time_t record_offset;
  logic     record_in_window;

  assign window_start     = trigger_crossing_r - latency;
  assign record_offset    = record_r.crossing - window_start;
  assign record_in_window = record_offset < width;

  // ---------------------------------------------------------------------------
  // Output events
  // ---------------------------------------------------------------------------

  logic                          out_transfer;
  logic                          out_start;
  logic                          out_record;
  logic                          out_end;
  logic                          in_event_r;
  logic           [        15:0] event_count_r;
  oq_event_head_t                head_r;
  logic                          offset_valid_r;
  logic           [OFFSET_W-1:0] offset_r;
  logic           [         1:0] copies_r;
  logic                          full_seen_r;
  logic                          floor_valid_r;
  oq_time_t                      floor_r;
  logic                          first_valid_r;
  oq_time_t                      first_r;

  assign out_transfer = i_valid && i_ready;
  assign out_start    = out_transfer && (i_data.kind == OUT_EVENT_START);
  assign out_record   = out_transfer && (i_data.kind == OUT_RECORD);
  assign out_end      = out_transfer && (i_data.kind == OUT_EVENT_END);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      in_event_r     <= 1'b0;
      event_count_r  <= '0;
      head_r         <= '0;
      offset_valid_r <= 1'b0;
      offset_r       <= '0;
      copies_r       <= '0;
      full_seen_r    <= 1'b0;
      floor_valid_r  <= 1'b0;
      floor_r        <= '0;
      first_valid_r  <= 1'b0;
      first_r        <= '0;
    end else begin
      if (out_start) begin
        in_event_r     <= 1'b1;
        head_r         <= i_data.head;
        offset_valid_r <= 1'b0;
        copies_r       <= '0;
      end
      if (out_record && in_event_r) begin
        offset_valid_r <= 1'b1;
        offset_r       <= i_data.offset;
        if (record_seen_r && (i_data.sorted.record == record_r) && (copies_r != '1)) begin
          copies_r <= copies_r + 1'b1;
        end
      end
      if (out_end) begin
        in_event_r    <= 1'b0;
        event_count_r <= event_count_r + 1'b1;
      end
      if (i_full_wait) begin
        full_seen_r <= 1'b1;
      end
      if (i_floor_load) begin
        floor_valid_r <= i_floor_valid;
        floor_r       <= i_floor;
      end
      if (i_xing_valid && !first_valid_r) begin
        first_valid_r <= 1'b1;
        first_r       <= i_xing.crossing;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Checks
  // ---------------------------------------------------------------------------

  logic     watched_event;
  oq_time_t event_start_crossing;
  logic     record_placed;
  logic     start_marked;
  logic     copies_exact;
  logic     truncation_allowed;

  assign watched_event = trigger_seen_r && (event_count_r == i_watch_trigger);
  assign event_start_crossing = i_data.head.trigger_crossing - latency;

  // A record inside an event lies at its offset in the event's window
  assign record_placed = (i_data.sorted.record.kind == REC_PACKET) && !i_data.sorted.late
                      && (oq_time_t'(i_data.offset) < width)
                      && (i_data.sorted.record.crossing
                          == head_r.trigger_crossing - latency + oq_time_t'(i_data.offset));

  // The first record of every offset is marked, and offsets only grow
  assign start_marked = offset_valid_r
      ? ((i_data.offset >= offset_r) && (i_data.sorted.crossing_start == (i_data.offset != offset_r)))
      : i_data.sorted.crossing_start;

  // The watched record is in the watched event exactly when the window holds it
  assign copies_exact = head_r.truncated ? (copies_r <= 2'(record_in_window))
                      : (copies_r == 2'(record_in_window));

  // Truncation only after a full buffer, or for a window reaching crossings
  // that were never held or that precede the first crossing record after
  // the reset
  assign truncation_allowed = full_seen_r || (floor_valid_r && !precedes(
      floor_r, event_start_crossing
  )) || (first_valid_r && precedes(
      event_start_crossing, first_r
  ));

`ifdef FV_REACH
  // Reach check: the watched record leaves in the watched event within the
  // depth, and with FV_REACH_SECOND after it has left in an earlier event
  logic copied_before_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      copied_before_r <= 1'b0;
    end else if (out_end && (copies_r != '0)) begin
      copied_before_r <= 1'b1;
    end
  end

  always_comb begin
    if (i_rst_n) begin
`ifdef FV_REACH_SECOND
      reach_second_event :
      assert (!(out_end && watched_event && record_seen_r && record_in_window && (copies_r == 2'd1)
                && copied_before_r));
`else
      reach_event :
      assert (!(out_end && watched_event && record_seen_r && record_in_window && (copies_r == 2'd1)));
`endif
    end
  end
`elsif FORMAL
  always_comb begin
    if (i_rst_n) begin
      if (out_start) begin
        assert (!in_event_r);
        if (watched_event) begin
          assert (i_data.head.trigger_crossing == trigger_crossing_r);
          assert (i_data.head.event_number == trigger_number_r);
        end
        if (i_data.head.truncated) begin
          assert (truncation_allowed);
        end
      end
      if (out_record && in_event_r) begin
        assert (record_placed);
        assert (start_marked);
      end
      if (out_end) begin
        assert (in_event_r);
        assert (i_data.head == head_r);
        if (watched_event && record_seen_r) begin
          assert (copies_exact);
        end
      end
    end
  end
`else
  a_start_outside_event :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) out_start |-> !in_event_r)
  else $error("trigger_match_sva: event start inside an event");

  a_events_in_trigger_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    out_start && watched_event
    |-> i_data.head.trigger_crossing == trigger_crossing_r
        && i_data.head.event_number == trigger_number_r)
  else
    $error(
        "trigger_match_sva: event %0d is not the one of trigger %0d at crossing %0d",
        event_count_r,
        i_watch_trigger,
        trigger_crossing_r
    );

  a_truncated_for_cause :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    out_start && i_data.head.truncated |-> truncation_allowed)
  else $error("trigger_match_sva: event truncated with no full buffer and a held window");

  a_record_in_window :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    out_record && in_event_r |-> record_placed)
  else
    $error(
        "trigger_match_sva: record of crossing %0d at offset %0d of trigger %0d",
        i_data.sorted.record.crossing,
        i_data.offset,
        head_r.trigger_crossing
    );

  a_offsets_marked :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    out_record && in_event_r |-> start_marked)
  else $error("trigger_match_sva: crossing start mark or offset order wrong");

  a_end_inside_event :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    out_end |-> in_event_r && i_data.head == head_r)
  else $error("trigger_match_sva: event end outside its event");

  a_watched_record_exact :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    out_end && watched_event && record_seen_r |-> copies_exact)
  else
    $error(
        "trigger_match_sva: record of crossing %0d sent %0d times in the event of trigger %0d",
        record_r.crossing,
        copies_r,
        trigger_crossing_r
    );
`endif

endmodule

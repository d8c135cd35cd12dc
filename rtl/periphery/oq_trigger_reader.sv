// =============================================================================
// oq_trigger_reader.sv : event reader over the latency buffer
// =============================================================================

module oq_trigger_reader
  import oq_pkg::*;
#(
    parameter  int DEPTH        = TRIG_DEPTH,
    parameter  int READ_LATENCY = 2,
    localparam int ADDR_W       = $clog2(DEPTH),
    localparam int PTR_W        = ADDR_W + 1,
    localparam int BASE_W       = 2,
    localparam int ENTRY_W      = BASE_W + RECORD_W
) (
    input logic i_clk,
    input logic i_rst_n,

    // Time and register values in use
    input oq_time_t                 i_now,
    input logic     [LATENCY_W-1:0] i_latency,
    input logic                     i_drain,
    input logic     [   BASE_W-1:0] i_base,
    input logic                     i_restart,
    input logic                     i_floor_load,
    input logic                     i_floor_valid,
    input oq_time_t                 i_floor,
    input logic                     i_first_valid,
    input oq_time_t                 i_first,

    // Completion
    input logic     i_released_ok,
    input oq_time_t i_released,
    input logic     i_input_valid,
    input oq_time_t i_input_crossing,
    input logic     i_class_valid,
    input oq_time_t i_class_crossing,

    // Buffer
    input  logic [  PTR_W-1:0] i_write_pointer,
    input  logic               i_write,
    input  logic               i_write_bank,
    input  logic               i_write_waiting,
    output logic [  PTR_W-1:0] o_free_pointer,
    output logic               o_read,
    output logic [ ADDR_W-1:0] o_read_address,
    input  logic [ENTRY_W-1:0] i_read_data,

    // Gap and late records
    input  logic       i_bypass_push,
    input  oq_sorted_t i_bypass_data,
    output logic       o_bypass_room,

    // Trigger queue
    input  logic                 i_head_valid,
    input  oq_event_head_t       i_head,
    input  oq_time_t             i_head_start,
    input  logic           [3:0] i_head_width,
    input  logic                 i_head_lost,
    input  logic                 i_next_valid,
    input  oq_time_t             i_next_start,
    output logic                 o_in_event,
    output logic                 o_serve_done,
    output logic                 o_retire,

    output logic    o_valid,
    output oq_out_t o_data,
    input  logic    i_ready,

    input  logic             i_count_busy,
    output logic             o_drop_inc,
    output logic [COL_W-1:0] o_drop_column,
    output oq_time_t         o_drop_crossing,
    output logic             o_drop_in_head,
    output logic             o_drop_old,
    output logic             o_truncated_inc,
    output logic             o_idle,
    output logic             o_mismatch
);

  localparam int PREFETCH = READ_LATENCY + 2;
  localparam int PF_W = $clog2(PREFETCH);
  localparam int PF_CNT_W = $clog2(PREFETCH + 1);
  localparam int BYPASS = 4;
  localparam int BP_W = $clog2(BYPASS);
  localparam int BP_CNT_W = $clog2(BYPASS + 1);

  // Kept crossings older than this are forgotten, well beyond any window
  localparam int FORGET_AGE_BIT = 12;

  typedef logic [PTR_W-1:0] pointer_t;

  typedef struct packed {
    logic [BASE_W-1:0] base;
    oq_record_t        record;
  } entry_t;

  function automatic logic precedes(oq_time_t later, oq_time_t earlier);
    oq_time_t difference;
    difference = later - earlier;
    return difference[TIME_W-1];
  endfunction

  function automatic logic forgotten(oq_time_t now, oq_time_t crossing);
    oq_time_t age;
    age = now - crossing;
    return !age[TIME_W-1] && (age[TIME_W-2:FORGET_AGE_BIT] != '0);
  endfunction

  // ---------------------------------------------------------------------------
  // Control state, triplicated
  // ---------------------------------------------------------------------------

  typedef struct packed {
    logic                    in_event;
    logic                    settle;
    pointer_t                read;
    pointer_t                decide;
    pointer_t                free;
    pointer_t                mark;
    logic                    mark_open;
    logic                    mark_moved;
    logic [READ_LATENCY-1:0] inflight;
    logic [PF_W-1:0]         pf_head;
    logic [PF_CNT_W-1:0]     pf_count;
    logic [BP_W-1:0]         bp_head;
    logic [BP_CNT_W-1:0]     bp_count;
    logic                    out_valid;
    logic                    last_valid;
    logic                    freed_valid;
    logic                    end_valid;
  } state_t;

  state_t state_r;
  state_t state_nxt;

  oq_tmr_reg #(
      .WIDTH       ($bits(state_t)),
      .RESET_VALUE ('0),
      .SELF_CORRECT(1'b1)
  ) u_state (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_load    (1'b1),
      .i_d       (state_nxt),
      .o_value   (state_r),
      .o_mismatch(o_mismatch)
  );

  // ---------------------------------------------------------------------------
  // Data registers
  // ---------------------------------------------------------------------------

  entry_t                      pf_r            [PREFETCH];
  oq_sorted_t                  bp_r            [  BYPASS];
  oq_out_t                     out_r;
  oq_event_head_t              event_head_r;
  logic           [BASE_W-1:0] event_base_r;
  oq_time_t                    last_crossing_r;
  oq_time_t                    mark_crossing_r;
  oq_time_t                    freed_r;
  oq_time_t                    end_r;
  logic           [BASE_W-1:0] end_base_r;

  // ---------------------------------------------------------------------------
  // Entry under decision
  // ---------------------------------------------------------------------------

  entry_t                      entry;
  oq_time_t                    crossing;
  logic                        have_entry;
  logic                        no_entry;
  logic                        old_entry;
  logic                        foreign_entry;
  logic                        old_event;
  logic                        final_entry;
  logic                        matched;
  logic [OFFSET_W-1:0]         offset;
  oq_time_t                    head_end;
  logic                        before_start;
  logic                        after_end;
  logic                        complete;

  assign entry      = pf_r[state_r.pf_head];
  assign crossing   = entry.record.crossing;
  assign have_entry = state_r.pf_count != '0;
  assign no_entry   = state_r.decide == i_write_pointer;
  assign old_entry  = entry.base != i_base;

  // An event that a bx reset left running ends at the first record of the
  // new time base, whose crossings cannot be placed in the old window. An
  // event that ends with the restart flag is old as well, because the next
  // trigger is dropped.
  assign foreign_entry = entry.base != event_base_r;
  assign old_event     = (event_base_r != i_base) || i_restart;

  // The comparisons that steer the decision are made for every prefetched
  // entry and the head entry's results are picked after them, because the
  // voted head pointer and its select would otherwise stand ahead of the
  // subtractors on the path into the output register. Records sent before a
  // bx reset and read again for a dropped trigger are still matched, so the
  // end of the last event keeps its time base.
  logic [PREFETCH-1:0] final_slot;
  logic [PREFETCH-1:0] matched_slot;
  logic [PREFETCH-1:0] before_slot;
  logic [PREFETCH-1:0] after_slot;

  always_comb begin
    for (int slot = 0; slot < PREFETCH; slot++) begin
      oq_time_t age;
      oq_time_t slot_offset;
      age                = i_now - pf_r[slot].record.crossing;
      slot_offset        = pf_r[slot].record.crossing - i_head_start;
      final_slot[slot]   = !age[TIME_W-1] && (age >= oq_time_t'(i_latency));
      matched_slot[slot] = state_r.end_valid && (pf_r[slot].base == end_base_r)
                        && !precedes(end_r, pf_r[slot].record.crossing);
      before_slot[slot]  = slot_offset[TIME_W-1];
      after_slot[slot]   = !slot_offset[TIME_W-1] && (slot_offset >= oq_time_t'(i_head_width));
    end
  end

  assign final_entry  = final_slot[state_r.pf_head];
  assign matched      = matched_slot[state_r.pf_head];
  assign before_start = before_slot[state_r.pf_head];
  assign after_end    = after_slot[state_r.pf_head];
  assign offset       = OFFSET_W'(crossing - i_head_start);
  assign head_end     = i_head_start + oq_time_t'(i_head_width) - 1'b1;

  // Every record of the window has been written once the sorter has released
  // its end and no record up to its end waits at the buffer input
  assign complete = i_released_ok && !precedes(
      i_released, head_end
  ) && !(i_input_valid && !precedes(
      head_end, i_input_crossing
  )) && !(i_class_valid && !precedes(
      head_end, i_class_crossing
  ));

  // ---------------------------------------------------------------------------
  // Decision
  // ---------------------------------------------------------------------------

  logic out_free;
  logic start_ok;
  logic emit_bypass;
  logic free_entry;
  logic count_entry;
  logic truncate;
  logic start_event;
  logic emit_record;
  logic end_event;
  logic pop;

  assign out_free = !state_r.out_valid || i_ready;
  assign start_ok = out_free && !i_restart;

  always_comb begin
    logic discard;
    emit_bypass = 1'b0;
    free_entry  = 1'b0;
    count_entry = 1'b0;
    truncate    = 1'b0;
    start_event = 1'b0;
    emit_record = 1'b0;
    end_event   = 1'b0;
    discard     = old_entry || (i_head_valid ? before_start : (final_entry || i_drain));

    if (!state_r.in_event) begin
      if (state_r.bp_count != '0) begin
        emit_bypass = out_free;
      end else if (state_r.settle) begin
        // Queue head registers follow the served trigger
      end else if (have_entry) begin
        if (discard) begin
          free_entry  = matched || !i_count_busy;
          count_entry = free_entry && !matched;
        end else if (i_head_valid && (after_end || complete)) begin
          start_event = start_ok;
        end else if (i_head_valid && i_write_waiting) begin
          truncate = 1'b1;
        end
      end else if (no_entry && i_head_valid && complete) begin
        start_event = start_ok;
      end
    end else begin
      if (have_entry && !after_end && !foreign_entry) begin
        emit_record = out_free;
      end else if (have_entry || no_entry) begin
        end_event = out_free;
      end
    end
  end

  assign pop = free_entry || truncate || emit_record;

  // ---------------------------------------------------------------------------
  // Reads
  // ---------------------------------------------------------------------------

  logic                rewind;
  logic                read_issue;
  logic                read_return;
  logic [PF_CNT_W-1:0] inflight_count;

  always_comb begin
    inflight_count = '0;
    for (int stage = 0; stage < READ_LATENCY; stage++) begin
      inflight_count += PF_CNT_W'(state_r.inflight[stage]);
    end
  end

  assign rewind = end_event;
  assign read_issue  = !rewind && (state_r.read != i_write_pointer)
                    && ((state_r.pf_count + inflight_count) < PF_CNT_W'(PREFETCH))
                    && !(i_write && (i_write_bank == state_r.read[0]));
  assign read_return = state_r.inflight[READ_LATENCY-1] && !rewind;

  assign o_read = read_issue;
  assign o_read_address = state_r.read[ADDR_W-1:0];

  // A read that returns during a rewind is written all the same, into the
  // slot past the last held entry, and the rewind then empties the queue. The
  // write enable thus stays off the decision path.
  always_ff @(posedge i_clk) begin
    if (state_r.inflight[READ_LATENCY-1]) begin
      pf_r[PF_W'(state_r.pf_head+PF_W'(state_r.pf_count))] <= entry_t'(i_read_data);
    end
  end

  // ---------------------------------------------------------------------------
  // Gap and late records
  // ---------------------------------------------------------------------------

  assign o_bypass_room = state_r.bp_count != BP_CNT_W'(BYPASS);

  always_ff @(posedge i_clk) begin
    if (i_bypass_push) begin
      bp_r[BP_W'(state_r.bp_head+BP_W'(state_r.bp_count))] <= i_bypass_data;
    end
  end

  // ---------------------------------------------------------------------------
  // Event head and output
  // ---------------------------------------------------------------------------

  oq_event_head_t start_head;

  always_comb begin
    start_head = i_head;
    start_head.truncated = i_head_lost || (state_r.freed_valid && !precedes(freed_r, i_head_start))
                        || (i_first_valid && precedes(i_head_start, i_first));
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      out_r <= '0;
    end else if (emit_bypass) begin
      out_r        <= '0;
      out_r.kind   <= OUT_RECORD;
      out_r.sorted <= bp_r[state_r.bp_head];
    end else if (start_event) begin
      out_r      <= '0;
      out_r.kind <= OUT_EVENT_START;
      out_r.head <= start_head;
    end else if (emit_record) begin
      out_r                       <= '0;
      out_r.kind                  <= OUT_RECORD;
      out_r.sorted.record         <= entry.record;
      out_r.sorted.crossing_start <= !state_r.last_valid || (crossing != last_crossing_r);
      out_r.offset                <= offset;
      out_r.head                  <= event_head_r;
    end else if (end_event) begin
      out_r      <= '0;
      out_r.kind <= OUT_EVENT_END;
      out_r.head <= event_head_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (start_event) begin
      event_head_r <= start_head;
      event_base_r <= i_base;
    end
    if (emit_record) begin
      last_crossing_r <= crossing;
    end
  end

  assign o_valid = state_r.out_valid;
  assign o_data  = out_r;

  // ---------------------------------------------------------------------------
  // Mark for the next window
  // ---------------------------------------------------------------------------

  // Records ahead of the next window are freed when the event ends, and the
  // read restarts at the first one that the next window can hold. An event of
  // an earlier time base has no successor, so it frees all it read.
  logic mark_step;

  assign mark_step = emit_record && state_r.mark_open
                  && (old_event || (i_next_valid && precedes(
      crossing, i_next_start
  )));

  always_ff @(posedge i_clk) begin
    if (mark_step) begin
      mark_crossing_r <= crossing;
    end
  end

  // ---------------------------------------------------------------------------
  // Kept crossings
  // ---------------------------------------------------------------------------

  always_ff @(posedge i_clk) begin
    if (i_floor_load) begin
      freed_r <= i_floor;
    end else if ((free_entry && !old_entry) || truncate) begin
      freed_r <= crossing;
    end else if (end_event && state_r.mark_moved && !old_event) begin
      freed_r <= mark_crossing_r;
    end
    if (end_event && !old_event && (!state_r.end_valid || precedes(end_r, head_end))) begin
      end_r      <= head_end;
      end_base_r <= i_base;
    end
  end

  // ---------------------------------------------------------------------------
  // Next state
  // ---------------------------------------------------------------------------

  always_comb begin
    state_nxt = state_r;

    // Pointers and prefetch queue
    if (read_issue) begin
      state_nxt.read = state_r.read + 1'b1;
    end
    state_nxt.inflight = {state_r.inflight[READ_LATENCY-2:0], read_issue};
    if (pop) begin
      state_nxt.decide  = state_r.decide + 1'b1;
      state_nxt.pf_head = state_r.pf_head + 1'b1;
    end
    state_nxt.pf_count = state_r.pf_count + PF_CNT_W'(read_return) - PF_CNT_W'(pop);
    if (free_entry || truncate) begin
      state_nxt.free = state_r.free + 1'b1;
    end

    // Events
    state_nxt.settle = end_event;
    if (start_event) begin
      state_nxt.in_event   = 1'b1;
      state_nxt.mark       = state_r.decide;
      state_nxt.mark_open  = 1'b1;
      state_nxt.mark_moved = 1'b0;
      state_nxt.last_valid = 1'b0;
    end
    if (emit_record) begin
      state_nxt.last_valid = 1'b1;
    end
    if (mark_step) begin
      state_nxt.mark       = state_r.decide + 1'b1;
      state_nxt.mark_moved = 1'b1;
    end else if (emit_record) begin
      state_nxt.mark_open = 1'b0;
    end
    // The mark of an event that a bx reset left running can lie behind
    // records the event has sent, and no later window can hold them, so
    // every record it read is freed
    if (end_event) begin
      state_nxt.in_event = 1'b0;
      state_nxt.read     = old_event ? state_r.decide : state_r.mark;
      state_nxt.decide   = old_event ? state_r.decide : state_r.mark;
      state_nxt.free     = old_event ? state_r.decide : state_r.mark;
      state_nxt.inflight = '0;
      state_nxt.pf_count = '0;
    end

    // Gap queue
    state_nxt.bp_head  = state_r.bp_head + BP_W'(emit_bypass);
    state_nxt.bp_count = state_r.bp_count + BP_CNT_W'(i_bypass_push) - BP_CNT_W'(emit_bypass);

    // Output register
    if (emit_bypass || start_event || emit_record || end_event) begin
      state_nxt.out_valid = 1'b1;
    end else if (i_ready) begin
      state_nxt.out_valid = 1'b0;
    end

    // Kept crossings
    if (i_floor_load) begin
      state_nxt.freed_valid = i_floor_valid;
    end else if ((free_entry && !old_entry) || truncate
                 || (end_event && state_r.mark_moved && !old_event)) begin
      state_nxt.freed_valid = 1'b1;
    end else if (forgotten(i_now, freed_r)) begin
      state_nxt.freed_valid = 1'b0;
    end
    if (i_floor_load) begin
      state_nxt.end_valid = 1'b0;
    end else if (end_event && !old_event) begin
      state_nxt.end_valid = 1'b1;
    end else if ((end_base_r == i_base) && forgotten(i_now, end_r)) begin
      state_nxt.end_valid = 1'b0;
    end
  end

  assign o_free_pointer = state_r.free;
  assign o_in_event = state_r.in_event;
  assign o_serve_done = end_event;
  assign o_retire = state_r.out_valid && i_ready && (out_r.kind == OUT_EVENT_END);

  // An entry freed unsent is counted. One freed from the head's window, or
  // one that a later window covers, is a truncation loss, which the matcher
  // tells from an unmatched record after this.
  assign o_drop_inc = count_entry || (truncate && !matched);
  assign o_drop_column = entry.record.column;
  assign o_drop_crossing = crossing;
  assign o_drop_in_head = truncate;
  assign o_drop_old = old_entry;
  assign o_truncated_inc = start_event && start_head.truncated;

  assign o_idle = !state_r.in_event && (state_r.pf_count == '0) && (state_r.inflight == '0)
               && (state_r.bp_count == '0) && !state_r.out_valid
               && (state_r.free == i_write_pointer);

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  logic past_valid;

  oq_assert_start u_assert_start (
    .i_clk       (i_clk),
    .o_past_valid(past_valid)
  );

  a_read_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !$sampled(past_valid))
    state_r.read == state_r.decide + pointer_t'(state_r.pf_count) + pointer_t'(inflight_count))
  else $error("oq_trigger_reader: read pointer out of step with the prefetch queue");

  a_free_behind :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !$sampled(past_valid))
    pointer_t'(state_r.decide - state_r.free) <= pointer_t'(i_write_pointer - state_r.free))
  else $error("oq_trigger_reader: decision pointer beyond the written entries");

  a_skip_frees :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !$sampled(past_valid))
    !state_r.in_event |-> state_r.free == state_r.decide)
  else $error("oq_trigger_reader: entries held behind the reader between events");

  a_buffer_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !$sampled(past_valid))
    pointer_t'(i_write_pointer - state_r.free) <= pointer_t'(DEPTH))
  else $error("oq_trigger_reader: more than %0d entries held", DEPTH);

  a_prefetch_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !$sampled(past_valid))
    (state_r.pf_count + inflight_count) <= PF_CNT_W'(PREFETCH))
  else $error("oq_trigger_reader: prefetch queue overrun");

  a_bypass_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !$sampled(past_valid))
    i_bypass_push |-> o_bypass_room)
  else $error("oq_trigger_reader: gap queue overrun");

  a_event_records_in_window :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !$sampled(past_valid))
    emit_record |-> !before_start && !after_end)
  else $error("oq_trigger_reader: record of crossing %0d outside its window", crossing);

  a_event_has_trigger :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !$sampled(past_valid))
    state_r.in_event |-> i_head_valid)
  else $error("oq_trigger_reader: event with no trigger");

  a_output_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !$sampled(past_valid))
    i_rst_n && o_valid && !i_ready |=> o_valid && $stable(
      o_data
  ))
  else $error("oq_trigger_reader: output changed under backpressure");

  a_truncate_needed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !$sampled(past_valid))
    truncate |-> !complete && !before_start && !after_end)
  else $error("oq_trigger_reader: entry freed from a complete window");
`endif

endmodule

// =============================================================================
// oq_trigger_queue.sv : pending triggers and their windows
// =============================================================================

module oq_trigger_queue
  import oq_pkg::*;
#(
    parameter  int PENDING = TRIG_PENDING,
    localparam int INDEX_W = $clog2(PENDING),
    localparam int PTR_W   = INDEX_W + 1,
    localparam int COUNT_W = $clog2(PENDING + 1)
) (
    input logic i_clk,
    input logic i_rst_n,

    // Crossing records
    input logic                     i_enable,
    input logic                     i_xing_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    // BCR, ECR and the restart flag are read by the matcher around the queue
    input oq_xing_t                 i_xing,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                     i_restart,
    input logic     [LATENCY_W-1:0] i_latency,
    input logic     [          3:0] i_window,
    input logic                     i_lost_valid,
    input oq_time_t                 i_lost,
    input logic                     i_discard,

    // Coverage of the record at the buffer input
    input  oq_time_t i_check_crossing,
    output logic     o_covered,

    // Coverage of a freed entry by the windows not yet served
    input  oq_time_t i_drop_crossing,
    output logic     o_drop_covered,

    // Event being served and the one after it
    input  logic                 i_in_event,
    input  logic                 i_serve_done,
    output logic                 o_head_valid,
    output oq_event_head_t       o_head,
    output oq_time_t             o_head_start,
    output logic           [3:0] o_head_width,
    output logic                 o_head_lost,
    output logic                 o_next_valid,
    output oq_time_t             o_next_start,

    // Oldest pending trigger
    input  logic     i_retire,
    output logic     o_pending_valid,
    output oq_time_t o_pending_crossing,

    // Restarts waiting for the events of their old time base
    input  logic i_restart_release,
    input  logic i_restart_flush,
    output logic o_restart_waiting,
    output logic o_restart_held,

    output logic               o_accepted_inc,
    output logic [COUNT_W-1:0] o_refused_inc,
    output logic               o_mismatch
);

  // ---------------------------------------------------------------------------
  // Entries
  // ---------------------------------------------------------------------------

  typedef struct packed {
    logic [EVENT_W-1:0]   event_number;
    oq_time_t             trigger_crossing;
    oq_label_t            label;
    oq_base_t             base;
    logic [REFUSED_W-1:0] refused;
    oq_time_t             start;
    logic [3:0]           width;
  } entry_t;

  typedef logic [PTR_W-1:0] pointer_t;

  // Restarts waiting at once, as many as the framer's label queue holds
  localparam int RESTARTS = BCR_QUEUE_DEPTH;
  localparam int RESTART_COUNT_W = $clog2(RESTARTS + 1);
  localparam int RESTART_INDEX_W = $clog2(RESTARTS);

  typedef logic [RESTART_COUNT_W-1:0] restart_count_t;

  entry_t entry_r[PENDING];

  // ---------------------------------------------------------------------------
  // Control state, triplicated
  // ---------------------------------------------------------------------------

  typedef struct packed {
    pointer_t                tail;
    pointer_t                serve;
    pointer_t                retire;
    pointer_t [RESTARTS-1:0] old_end;
    restart_count_t          old_count;
    logic [REFUSED_W-1:0]    refused;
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
  // Enqueue, refusal and drops
  // ---------------------------------------------------------------------------

  typedef logic [INDEX_W-1:0] index_t;

  pointer_t                 keep_end;
  pointer_t                 tail;
  logic     [  COUNT_W-1:0] dropped;
  logic                     trigger;
  logic                     accept;
  logic                     refuse;
  logic     [REFUSED_W-1:0] refused_total;
  entry_t                   new_entry;
  oq_time_t                 new_start;

  // A bx reset drops every trigger whose event start has not left
  assign keep_end = state_r.serve + pointer_t'(i_in_event);
  assign tail     = i_restart ? keep_end : state_r.tail;
  assign dropped  = i_restart ? COUNT_W'(state_r.tail - keep_end) : '0;

  assign trigger  = i_xing_valid && i_enable && i_xing.trigger;
  assign accept   = trigger && (COUNT_W'(tail - state_r.retire) != COUNT_W'(PENDING));
  assign refuse   = trigger && !accept;

  always_comb begin
    logic [REFUSED_W:0] sum;
    sum           = {1'b0, state_r.refused} + (REFUSED_W + 1)'(dropped);
    refused_total = sum[REFUSED_W] ? '1 : sum[REFUSED_W-1:0];
  end

  assign new_start = i_xing.crossing - oq_time_t'(i_latency);

  always_comb begin
    new_entry.event_number     = i_xing.event_number;
    new_entry.trigger_crossing = i_xing.crossing;
    new_entry.label            = i_xing.label;
    new_entry.base             = i_xing.base;
    new_entry.refused          = refused_total;
    new_entry.start            = new_start;
    new_entry.width            = i_window;
  end

  always_ff @(posedge i_clk) begin
    if (accept) begin
      entry_r[tail[INDEX_W-1:0]] <= new_entry;
    end
  end

  // Restarts kept after a release, and the place of a new one
  restart_count_t                       restarts_kept;
  logic           [RESTART_INDEX_W-1:0] restart_place;

  assign restarts_kept = state_r.old_count - restart_count_t'(i_restart_release);
  assign restart_place = RESTART_INDEX_W'(restarts_kept);

  always_comb begin
    state_nxt = state_r;

    state_nxt.tail = tail + pointer_t'(accept);
    if (accept) begin
      state_nxt.refused = '0;
    end else if (refuse && (refused_total != '1)) begin
      state_nxt.refused = refused_total + 1'b1;
    end else begin
      state_nxt.refused = refused_total;
    end

    if (i_serve_done) begin
      state_nxt.serve = state_r.serve + 1'b1;
    end
    if (i_retire) begin
      state_nxt.retire = state_r.retire + 1'b1;
    end

    // End of the events of each old time base, one per restart not yet
    // released, oldest first
    if (i_restart_release) begin
      for (int index = 0; index < RESTARTS - 1; index++) begin
        state_nxt.old_end[index] = state_r.old_end[index+1];
      end
    end
    if (i_restart) begin
      state_nxt.old_end[restart_place] = keep_end;
    end
    if (i_restart_flush) begin
      state_nxt.old_count = '0;
    end else begin
      state_nxt.old_count = restarts_kept + restart_count_t'(i_restart);
    end
  end

  assign o_accepted_inc = accept;
  assign o_refused_inc  = dropped + COUNT_W'(refuse);

  // ---------------------------------------------------------------------------
  // Lost flags
  // ---------------------------------------------------------------------------

  // Crossing at or after the window start, in one carry-save step and one
  // adder
  function automatic logic not_before(oq_time_t crossing, oq_time_t trigger_crossing,
                                      oq_time_t latency);
    oq_time_t sum;
    oq_time_t carry;
    oq_time_t difference;
    sum        = crossing ^ ~trigger_crossing ^ latency;
    carry      = ((crossing & ~trigger_crossing) | (crossing & latency)
                  | (~trigger_crossing & latency)) << 1;
    difference = sum + carry + 1'b1;
    return !difference[TIME_W-1];
  endfunction

  // A trigger taken after the input discarded crossings of its window, which
  // happens only when the latency was raised, is marked lost. The record
  // discarded in this cycle is the newest loss. Both candidates are compared
  // with the window start in the cycle of the trigger and registered with the
  // late discard decision, and the flag is written one cycle after the entry.
  // The head takes it from these registers in that cycle.
  logic [PENDING-1:0] entry_lost_r;
  logic               mark_r;
  index_t             mark_index_r;
  logic               mark_discard_r;
  logic               mark_held_lost_r;
  logic               mark_discard_lost_r;
  logic               mark_lost;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      mark_r <= 1'b0;
    end else begin
      mark_r <= accept;
    end
  end

  always_ff @(posedge i_clk) begin
    mark_index_r        <= tail[INDEX_W-1:0];
    mark_discard_r      <= i_discard;
    mark_held_lost_r    <= i_lost_valid
                           && not_before(i_lost, i_xing.crossing, oq_time_t'(i_latency));
    mark_discard_lost_r <= not_before(i_check_crossing, i_xing.crossing, oq_time_t'(i_latency));
    if (mark_r) begin
      entry_lost_r[mark_index_r] <= mark_lost;
    end
  end

  assign mark_lost = mark_discard_r ? mark_discard_lost_r : mark_held_lost_r;

  // ---------------------------------------------------------------------------
  // Coverage
  // ---------------------------------------------------------------------------

  // Entry queued between the pointer and the tail
  function automatic logic queued_from(logic [INDEX_W-1:0] index, pointer_t first, pointer_t last);
    logic [INDEX_W-1:0] position;
    position = index - first[INDEX_W-1:0];
    return PTR_W'(position) < PTR_W'(last - first);
  endfunction

  // Window of the entry holds the crossing
  function automatic logic window_holds(oq_time_t start, logic [3:0] width, oq_time_t crossing);
    oq_time_t offset;
    offset = crossing - start;
    return (offset[TIME_W-1:4] == '0) && (offset[3:0] < width);
  endfunction

  // Every held entry is compared in parallel. Entries already served can no
  // longer match, because their windows end before the released crossing.
  // A freed entry that a window still to be served covers was lost to that
  // window's truncation. Only a raised latency puts such a window behind the
  // head's.
  logic [PENDING-1:0] covers;
  logic [PENDING-1:0] drop_covers;

  always_comb begin
    for (int index = 0; index < PENDING; index++) begin
      covers[index] = queued_from(INDEX_W'(index), state_r.retire, state_r.tail)
                   && window_holds(entry_r[index].start, entry_r[index].width, i_check_crossing);
      drop_covers[index] = queued_from(INDEX_W'(index), state_r.serve, state_r.tail)
                        && window_holds(entry_r[index].start, entry_r[index].width,
                                        i_drop_crossing);
    end
  end

  assign o_covered      = covers != '0;
  assign o_drop_covered = drop_covers != '0;

  // ---------------------------------------------------------------------------
  // Head, next and oldest entries
  // ---------------------------------------------------------------------------

  // The head and the start of the next window are registered for the reader,
  // with the entry being written forwarded, so that no queue mux lies on the
  // reader's decision path. They follow a new serve pointer one cycle late,
  // and the reader waits that cycle after every event.
  function automatic entry_t entry_at(index_t index);
    if (accept && (tail[INDEX_W-1:0] == index)) begin
      return new_entry;
    end
    return entry_r[index];
  endfunction

  index_t   serve_index;
  index_t   next_index;
  entry_t   head_r;
  logic     head_new_r;
  logic     head_lost_r;
  oq_time_t next_start_r;

  assign serve_index = state_r.serve[INDEX_W-1:0];
  assign next_index  = serve_index + 1'b1;

  always_ff @(posedge i_clk) begin
    head_r <= entry_at(serve_index);
    next_start_r <= (accept && (tail[INDEX_W-1:0] == next_index)) ? new_start
                  : entry_r[next_index].start;
  end

  // Lost flag of the head, still in the mark registers for an entry written
  // in the cycle before
  always_ff @(posedge i_clk) begin
    head_new_r  <= accept && (tail[INDEX_W-1:0] == serve_index);
    head_lost_r <= (mark_r && (mark_index_r == serve_index)) ? mark_lost
                 : entry_lost_r[serve_index];
  end

  assign o_head_valid = state_r.serve != state_r.tail;
  assign o_next_valid = PTR_W'(state_r.tail - state_r.serve) > PTR_W'(1);

  always_comb begin
    o_head                  = '0;
    o_head.event_number     = head_r.event_number;
    o_head.trigger_crossing = head_r.trigger_crossing;
    o_head.label            = head_r.label;
    o_head.base             = head_r.base;
    o_head.refused          = head_r.refused;
  end

  assign o_head_start       = head_r.start;
  assign o_head_width       = head_r.width;
  assign o_head_lost        = head_new_r ? mark_lost : head_lost_r;
  assign o_next_start       = next_start_r;

  assign o_pending_valid    = state_r.retire != state_r.tail;
  assign o_pending_crossing = entry_r[state_r.retire[INDEX_W-1:0]].trigger_crossing;
  assign o_restart_waiting  = state_r.old_count != '0;
  assign o_restart_held     = o_restart_waiting && (state_r.retire != state_r.old_end[0]);

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  initial begin
    assert ((PENDING & (PENDING - 1)) == 0 && PENDING >= 2)
    else $fatal(1, "oq_trigger_queue: PENDING must be a power of two of at least 2");
  end

  logic past_valid;

  oq_assert_start u_assert_start (
    .i_clk       (i_clk),
    .o_past_valid(past_valid)
  );

  a_pending_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !$sampled(past_valid))
    PTR_W'(state_r.tail - state_r.retire) <= PTR_W'(PENDING))
  else $error("oq_trigger_queue: more than %0d triggers pending", PENDING);

  a_serve_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !$sampled(past_valid))
    PTR_W'(state_r.serve - state_r.retire) <= PTR_W'(state_r.tail - state_r.retire))
  else $error("oq_trigger_queue: served trigger beyond the tail");

  a_serve_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !$sampled(past_valid))
    i_serve_done |-> o_head_valid)
  else $error("oq_trigger_queue: event ended with no trigger pending");

  a_retire_served :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !$sampled(past_valid))
    i_retire |-> state_r.retire != state_r.serve)
  else $error("oq_trigger_queue: event retired before it was served");

  a_restart_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !$sampled(past_valid))
    i_restart && !i_restart_flush |-> (state_r.old_count - restart_count_t'(i_restart_release))
                                      < restart_count_t'(RESTARTS))
  else $error("oq_trigger_queue: more than %0d restarts waiting", RESTARTS);

  a_restart_release_waiting :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !$sampled(past_valid))
    i_restart_release |-> o_restart_waiting && !o_restart_held)
  else $error("oq_trigger_queue: restart released before the events of its time base");

  // The retire pointer never passes the end of the oldest waiting time base
  a_restart_end_ahead :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !$sampled(past_valid))
    o_restart_waiting |-> PTR_W'(state_r.old_end[0] - state_r.retire)
                          <= PTR_W'(state_r.tail - state_r.retire))
  else $error("oq_trigger_queue: events retired past a waiting restart");

  a_accept_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !$sampled(past_valid))
    accept |-> PTR_W'(tail - state_r.retire) < PTR_W'(PENDING))
  else $error("oq_trigger_queue: trigger accepted into a full queue");
`endif

endmodule

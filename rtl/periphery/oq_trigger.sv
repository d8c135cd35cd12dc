// =============================================================================
// oq_trigger.sv : latency buffer and trigger matcher
// =============================================================================

module oq_trigger
  import oq_pkg::*;
#(
    parameter  int DEPTH        = TRIG_DEPTH,
    parameter  int PENDING      = TRIG_PENDING,
    parameter  int READ_LATENCY = 2,
    parameter  int LOSS_DEPTH   = (SORT_WINDOW >= TRIG_LATENCY_MAX) ? 0 : DEPTH,
    localparam int COUNT_W      = $clog2(PENDING + 1)
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_ram_rst_n,

    // Register values
    input logic                 i_trigger_mode,
    input logic [LATENCY_W-1:0] i_latency,
    input logic [ WINDOW_W-1:0] i_window,

    // Crossing records
    input logic     i_xing_valid,
    input oq_xing_t i_xing,

    // Sorted stream
    input  logic       i_valid,
    input  oq_sorted_t i_data,
    output logic       o_ready,
    input  oq_time_t   i_released,
    input  logic       i_released_valid,
    input  logic       i_released_restart,

    // Matcher output
    output logic     o_valid,
    output oq_out_t  o_data,
    input  logic     i_ready,
    output oq_time_t o_released,
    output logic     o_released_valid,
    output logic     o_released_restart,

    // Count increments
    output logic               o_accepted_inc,
    output logic [COUNT_W-1:0] o_refused_inc,
    output logic               o_unmatched_inc,
    output logic [  COL_W-1:0] o_unmatched_column,
    output logic               o_truncated_inc,
    output logic               o_truncated_packets_inc,
    output logic               o_upset
);

  localparam int ADDR_W = $clog2(DEPTH);
  localparam int PTR_W = ADDR_W + 1;
  localparam int BASE_W = 2;
  localparam int ENTRY_W = BASE_W + RECORD_W;

  // Kept crossings older than this are forgotten, well beyond any window
  localparam int FORGET_AGE_BIT = 12;

  // The first record after a periphery reset is kept as long as the framer
  // keeps its boundary. An event still waiting then has a trigger crossing
  // that the framer can no longer label, so it never leaves unmarked.
  localparam int FIRST_FORGET_AGE = 6144;

  typedef logic [PTR_W-1:0] pointer_t;

  typedef enum logic [1:0] {
    MODE_PASS    = 2'd0,
    MODE_TRIGGER = 2'd1,
    MODE_DRAIN   = 2'd2
  } mode_e;

  typedef enum logic [1:0] {
    ACTION_BUFFER  = 2'd0,
    ACTION_BYPASS  = 2'd1,
    ACTION_DISCARD = 2'd2
  } action_e;

  // ---------------------------------------------------------------------------
  // Control state, triplicated
  // ---------------------------------------------------------------------------

  typedef struct packed {
    mode_e             mode;
    logic              in_crossing;
    logic              now_valid;
    logic [BASE_W-1:0] xing_base;
    logic [BASE_W-1:0] record_base;
    logic              sorter_behind;
    logic              input_valid;
    logic              class_valid;
    action_e           class_action;
    pointer_t          write;
    logic              lost_valid;
    logic              released_valid;
    logic              cover_show;
    logic              first_valid;
  } state_t;

  state_t state_r;
  state_t state_nxt;

  logic   state_mismatch;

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
      .o_mismatch(state_mismatch)
  );

  logic trigger_path;
  logic reader_open;

  assign trigger_path = state_r.mode != MODE_PASS;

  // Nothing leaves the reader while the cover release is shown
  assign reader_open  = trigger_path && !state_r.cover_show;

  // ---------------------------------------------------------------------------
  // Register values in use
  // ---------------------------------------------------------------------------

  logic [LATENCY_W-1:0] latency;
  logic [          3:0] width;

  assign latency = (i_latency == '0) ? LATENCY_W'(TRIG_LATENCY_MIN)
                 : (int'(i_latency) > TRIG_LATENCY_MAX) ? LATENCY_W'(TRIG_LATENCY_MAX)
                 : i_latency;
  assign width   = (i_window == '0) ? 4'd1
                 : (int'(i_window) > TRIG_WINDOW_MAX) ? 4'(TRIG_WINDOW_MAX)
                 : 4'(i_window);

  // ---------------------------------------------------------------------------
  // Time base
  // ---------------------------------------------------------------------------

  oq_time_t now_r;
  logic     restart;
  logic     rebase;

  // The first record after a periphery reset starts the time base, so only
  // a later restart flag is a bx reset
  assign restart = i_xing_valid && i_xing.restart && state_r.now_valid;
  assign rebase  = i_released_valid && i_released_restart;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      now_r <= '0;
    end else if (i_xing_valid) begin
      now_r <= i_xing.crossing;
    end
  end

  // Crossings before the first record after a periphery reset were lost to
  // it, and the framer drops them outside events for the same reason
  oq_time_t first_r;

  always_ff @(posedge i_clk) begin
    if (i_xing_valid && !state_r.now_valid) begin
      first_r <= i_xing.crossing;
    end
  end

  // ---------------------------------------------------------------------------
  // Input and pass-through
  // ---------------------------------------------------------------------------

  logic pass_open;
  logic to_trigger;
  logic input_open;
  logic input_take;
  logic input_move;
  logic class_move;
  logic pending_any;
  logic transfer;

  // Trigger mode starts at a boundary between crossings, with one cycle in
  // which nothing passes so that the released crossing is settled. It waits
  // from the crossing record of a bx reset until the sorter has drained the
  // old time base, because the sorter's restart would otherwise be hidden
  // from the framer.
  assign to_trigger = (state_r.mode == MODE_PASS) && i_trigger_mode && !state_r.in_crossing
                   && !state_r.sorter_behind && !restart;
  assign pass_open = (state_r.mode == MODE_PASS) && !to_trigger;

  // Leaving trigger mode stops the input at a crossing boundary once every
  // pending event is sent and the sorter has restarted for every bx reset
  // taken. Old records are discarded until then, because the framer has
  // already seen the matcher's restart and cannot label them.
  assign input_open = trigger_path
                   && !((state_r.mode == MODE_DRAIN) && !pending_any && !state_r.in_crossing
                        && !state_r.sorter_behind);
  assign input_move = state_r.input_valid && (!state_r.class_valid || class_move);
  assign input_take = input_open && (!state_r.input_valid || input_move);

  assign o_ready = pass_open ? i_ready : input_take;
  assign transfer = i_valid && o_ready;

  oq_sorted_t              input_r;
  logic       [BASE_W-1:0] input_base_r;

  always_ff @(posedge i_clk) begin
    if (input_take) begin
      input_r      <= i_data;
      input_base_r <= state_r.record_base;
    end
  end

  // ---------------------------------------------------------------------------
  // Classification
  // ---------------------------------------------------------------------------

  logic     covered;
  logic     input_final;
  logic     input_bypass;
  logic     input_old;
  action_e  action;
  logic     class_discard;
  oq_time_t lost_r;

  always_comb begin
    oq_time_t age;
    age         = now_r - input_r.record.crossing;
    input_final = !age[TIME_W-1] && (age >= oq_time_t'(latency));
  end

  assign input_bypass = (input_r.record.kind == REC_GAP) || input_r.late;
  assign input_old    = input_base_r != state_r.xing_base;

  always_comb begin
    if (input_bypass) begin
      action = ACTION_BYPASS;
    end else if (input_old) begin
      action = ACTION_DISCARD;
    end else if (covered || (!input_final && (state_r.mode == MODE_TRIGGER))) begin
      action = ACTION_BUFFER;
    end else begin
      action = ACTION_DISCARD;
    end
  end

  // Newest crossing discarded at the input, for triggers taken later
  assign class_discard = input_move && (action == ACTION_DISCARD) && !input_old;

  always_ff @(posedge i_clk) begin
    if (class_discard) begin
      lost_r <= input_r.record.crossing;
    end
  end

  oq_sorted_t              class_r;
  logic       [BASE_W-1:0] class_base_r;
  logic                    class_old;

  always_ff @(posedge i_clk) begin
    if (input_move) begin
      class_r      <= input_r;
      class_base_r <= input_base_r;
    end
  end

  assign class_old = class_base_r != state_r.xing_base;

  // ---------------------------------------------------------------------------
  // Buffer write
  // ---------------------------------------------------------------------------

  pointer_t               free_pointer;
  logic                   full;
  logic                   write;
  logic                   write_waiting;
  logic                   bypass_room;
  logic                   bypass_push;
  logic                   class_count;
  logic                   read;
  logic     [ ADDR_W-1:0] read_address;
  logic     [ENTRY_W-1:0] read_data;

  // Full when the pointers differ in the wrap bit alone, which needs no
  // subtractor on the way to the input's ready
  assign full          = state_r.write == (free_pointer ^ pointer_t'(DEPTH));
  assign write         = state_r.class_valid && (state_r.class_action == ACTION_BUFFER) && !full;
  assign write_waiting = state_r.class_valid && (state_r.class_action == ACTION_BUFFER) && full;
  assign bypass_push   = state_r.class_valid && (state_r.class_action == ACTION_BYPASS)
                         && bypass_room;
  assign class_count   = state_r.class_valid && (state_r.class_action == ACTION_DISCARD);
  assign class_move    = write || bypass_push || class_count;

  oq_trigger_buffer #(
      .WIDTH       (ENTRY_W),
      .DEPTH       (DEPTH),
      .READ_LATENCY(READ_LATENCY)
  ) u_buffer (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_ram_rst_n    (i_ram_rst_n),
      .i_write        (write),
      .i_write_address(state_r.write[ADDR_W-1:0]),
      .i_write_data   ({class_base_r, class_r.record}),
      .i_read         (read),
      .i_read_address (read_address),
      .o_read_data    (read_data)
  );

  // ---------------------------------------------------------------------------
  // Trigger queue
  // ---------------------------------------------------------------------------

  logic                 in_event;
  logic                 serve_done;
  logic                 retire;
  logic                 head_valid;
  oq_event_head_t       head;
  oq_time_t             head_start;
  logic           [3:0] head_width;
  logic                 head_lost;
  logic                 next_valid;
  oq_time_t             next_start;
  oq_time_t             pending_crossing;
  logic                 restart_waiting;
  logic                 restart_held;
  logic                 restart_out;
  oq_time_t             drop_crossing_r;
  logic                 drop_covered;

  logic                 queue_mismatch;

  oq_trigger_queue #(
      .PENDING(PENDING)
  ) u_queue (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_enable          (state_r.mode == MODE_TRIGGER),
      .i_xing_valid      (i_xing_valid),
      .i_xing            (i_xing),
      .i_restart         (restart),
      .i_latency         (latency),
      .i_window          (width),
      .i_lost_valid      (state_r.lost_valid),
      .i_lost            (lost_r),
      .i_discard         (class_discard),
      .i_check_crossing  (input_r.record.crossing),
      .o_covered         (covered),
      .i_drop_crossing   (drop_crossing_r),
      .o_drop_covered    (drop_covered),
      .i_in_event        (in_event),
      .i_serve_done      (serve_done),
      .o_head_valid      (head_valid),
      .o_head            (head),
      .o_head_start      (head_start),
      .o_head_width      (head_width),
      .o_head_lost       (head_lost),
      .o_next_valid      (next_valid),
      .o_next_start      (next_start),
      .i_retire          (retire),
      .o_pending_valid   (pending_any),
      .o_pending_crossing(pending_crossing),
      .i_restart_release (restart_out),
      .i_restart_flush   (state_r.mode == MODE_PASS),
      .o_restart_waiting (restart_waiting),
      .o_restart_held    (restart_held),
      .o_accepted_inc    (o_accepted_inc),
      .o_refused_inc     (o_refused_inc),
      .o_mismatch        (queue_mismatch)
  );

  // ---------------------------------------------------------------------------
  // Event reader
  // ---------------------------------------------------------------------------

  logic                reader_valid;
  oq_out_t             reader_data;
  logic                reader_drop;
  logic    [COL_W-1:0] reader_column;
  oq_time_t            reader_crossing;
  logic                reader_in_head;
  logic                reader_old;
  logic                reader_idle;
  logic                reader_mismatch;
  logic                floor_load;

  // Crossings up to the sorter's released one were never held, so windows
  // that reach them are truncated
  assign floor_load = to_trigger || rebase;

  oq_trigger_reader #(
      .DEPTH       (DEPTH),
      .READ_LATENCY(READ_LATENCY)
  ) u_reader (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_now             (now_r),
      .i_latency         (latency),
      .i_drain           (state_r.mode != MODE_TRIGGER),
      .i_base            (state_r.xing_base),
      .i_restart         (restart),
      .i_floor_load      (floor_load),
      .i_floor_valid     (i_released_valid),
      .i_floor           (i_released),
      .i_first_valid     (state_r.first_valid),
      .i_first           (first_r),
      .i_released_ok     (i_released_valid && (state_r.record_base == state_r.xing_base)),
      .i_released        (i_released),
      .i_input_valid     (state_r.input_valid),
      .i_input_crossing  (input_r.record.crossing),
      .i_class_valid     (state_r.class_valid),
      .i_class_crossing  (class_r.record.crossing),
      .i_write_pointer   (state_r.write),
      .i_write           (write),
      .i_write_bank      (state_r.write[0]),
      .i_write_waiting   (write_waiting),
      .o_free_pointer    (free_pointer),
      .o_read            (read),
      .o_read_address    (read_address),
      .i_read_data       (read_data),
      .i_bypass_push     (bypass_push),
      .i_bypass_data     (class_r),
      .o_bypass_room     (bypass_room),
      .i_head_valid      (head_valid),
      .i_head            (head),
      .i_head_start      (head_start),
      .i_head_width      (head_width),
      .i_head_lost       (head_lost),
      .i_next_valid      (next_valid),
      .i_next_start      (next_start),
      .o_in_event        (in_event),
      .o_serve_done      (serve_done),
      .o_retire          (retire),
      .o_valid           (reader_valid),
      .o_data            (reader_data),
      .i_ready           (i_ready && reader_open),
      .i_count_busy      (class_count),
      .o_drop_inc        (reader_drop),
      .o_drop_column     (reader_column),
      .o_drop_crossing   (reader_crossing),
      .o_drop_in_head    (reader_in_head),
      .o_drop_old        (reader_old),
      .o_truncated_inc   (o_truncated_inc),
      .o_idle            (reader_idle),
      .o_mismatch        (reader_mismatch)
  );

  // ---------------------------------------------------------------------------
  // Output
  // ---------------------------------------------------------------------------

  oq_out_t pass_data;

  always_comb begin
    pass_data        = '0;
    pass_data.kind   = OUT_RECORD;
    pass_data.sorted = i_data;
  end

  assign o_valid = pass_open ? i_valid : reader_valid && !state_r.cover_show;
  assign o_data  = pass_open ? pass_data : reader_data;

  // In trigger mode the released crossing counts triggers: every event of a
  // trigger up to it has left
  oq_time_t trigger_released;
  oq_time_t cover_crossing_r;

  // An event that ends while a restart waits is covered by a release of its
  // own trigger crossing for one cycle, with the output held. The framer
  // cannot label the restart release, so without it the IDLE blocks of the
  // lane would stay behind the last event of the old time base.
  always_ff @(posedge i_clk) begin
    if (retire) begin
      cover_crossing_r <= pending_crossing;
    end
  end

  assign trigger_released = state_r.cover_show ? cover_crossing_r
                          : pending_any ? pending_crossing - 1'b1 : now_r;

  // Each restart waits for the events of its own old time base, so that
  // restarts taken close together leave one by one and in order
  assign restart_out = trigger_path && restart_waiting && !restart_held && !state_r.cover_show;

  assign o_released = trigger_path ? trigger_released : i_released;
  assign o_released_valid = trigger_path ? state_r.released_valid : i_released_valid;
  assign o_released_restart = trigger_path ? restart_out : i_released_restart;

  // ---------------------------------------------------------------------------
  // Loss counts
  // ---------------------------------------------------------------------------

  // A record discarded at the input or freed unsent is looked up against the
  // windows still to be served in the next cycle, off the reader's decision
  // path, and counted in the cycle after that
  logic             drop_r;
  logic [COL_W-1:0] drop_column_r;
  logic             drop_in_head_r;
  logic             drop_check_r;
  logic             drop_young_r;
  logic             drop_lost;
  logic             drop_now;
  logic             hold;
  logic             hold_full;
  logic             held_pop;
  logic             held_truncated;
  logic [COL_W-1:0] held_column;
  logic             loss_upset;

  // A record younger than the largest latency may still fall in the window of
  // a trigger taken after a raised latency, so its count is held back (see
  // Loss queue below)
  function automatic logic young(oq_time_t now, oq_time_t crossing);
    oq_time_t age;
    age = now - crossing;
    return age[TIME_W-1] || (age < oq_time_t'(TRIG_LATENCY_MAX));
  endfunction

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      drop_r                  <= 1'b0;
      drop_in_head_r          <= 1'b0;
      drop_check_r            <= 1'b0;
      drop_young_r            <= 1'b0;
      o_unmatched_inc         <= 1'b0;
      o_truncated_packets_inc <= 1'b0;
    end else begin
      drop_r                  <= class_count || reader_drop;
      drop_in_head_r          <= reader_drop && reader_in_head;
      drop_check_r            <= reader_drop && !reader_in_head && !reader_old;
      drop_young_r            <= class_count ? !class_old && young(now_r, class_r.record.crossing)
                                             : !reader_old && young(now_r, reader_crossing);
      o_unmatched_inc         <= (drop_now && !drop_lost) || (held_pop && !held_truncated);
      o_truncated_packets_inc <= (drop_now && drop_lost) || (held_pop && held_truncated);
    end
  end

  always_ff @(posedge i_clk) begin
    drop_column_r      <= class_count ? class_r.record.column : reader_column;
    drop_crossing_r    <= class_count ? class_r.record.crossing : reader_crossing;
    o_unmatched_column <= held_pop ? held_column : drop_column_r;
  end

  assign drop_lost = drop_in_head_r || (drop_check_r && drop_covered);
  assign hold      = drop_r && drop_young_r && !hold_full;
  assign drop_now  = drop_r && !hold;

  // ---------------------------------------------------------------------------
  // Loss queue
  // ---------------------------------------------------------------------------

  // A young record waits here until no later trigger can select it, and is
  // then counted as a truncation loss if an accepted window holds it. Builds
  // whose sort window is at least the largest latency need no queue, because
  // every record reaches the matcher that old. A full queue counts at once.
  if (LOSS_DEPTH > 0) begin : g_loss_queue
    oq_base_t drop_base_r;
    logic     loss_mismatch;

    always_ff @(posedge i_clk) begin
      drop_base_r <= state_r.xing_base;
    end

    oq_trigger_defer #(
        .DEPTH       (LOSS_DEPTH),
        .READ_LATENCY(READ_LATENCY)
    ) u_defer (
        .i_clk          (i_clk),
        .i_rst_n        (i_rst_n),
        .i_ram_rst_n    (i_ram_rst_n),
        .i_xing_valid   (i_xing_valid),
        .i_crossing     (i_xing.crossing),
        .i_restart      (restart),
        .i_accept       (o_accepted_inc),
        .i_latency      (latency),
        .i_window       (width),
        .i_now          (now_r),
        .i_base         (state_r.xing_base),
        .i_flush        (state_r.mode == MODE_PASS),
        .i_push         (hold),
        .i_push_base    (drop_base_r),
        .i_push_lost    (drop_lost),
        .i_push_column  (drop_column_r),
        .i_push_crossing(drop_crossing_r),
        .o_full         (hold_full),
        .i_pop_ready    (!drop_now),
        .o_pop          (held_pop),
        .o_pop_truncated(held_truncated),
        .o_pop_column   (held_column),
        .o_mismatch     (loss_mismatch)
    );

    assign loss_upset = loss_mismatch;
  end else begin : g_no_loss_queue
    assign hold_full      = 1'b1;
    assign held_pop       = 1'b0;
    assign held_truncated = 1'b0;
    assign held_column    = '0;
    assign loss_upset     = 1'b0;
  end

  // ---------------------------------------------------------------------------
  // Next state
  // ---------------------------------------------------------------------------

  always_comb begin
    state_nxt = state_r;

    // Mode
    case (state_r.mode)
      MODE_PASS: begin
        if (to_trigger) begin
          state_nxt.mode = MODE_TRIGGER;
        end
      end
      MODE_TRIGGER: begin
        if (!i_trigger_mode) begin
          state_nxt.mode = MODE_DRAIN;
        end
      end
      default: begin
        if (i_trigger_mode) begin
          state_nxt.mode = MODE_TRIGGER;
        end else if (!input_open && !state_r.input_valid && !state_r.class_valid
                     && reader_idle && !restart_waiting) begin
          // A restart still waiting would be lost in triggerless mode,
          // because the sorter's own restart was taken before
          state_nxt.mode = MODE_PASS;
        end
      end
    endcase

    if (transfer) begin
      if (i_data.crossing_end) begin
        state_nxt.in_crossing = 1'b0;
      end else if (i_data.crossing_start) begin
        state_nxt.in_crossing = 1'b1;
      end
    end

    // Time bases of the crossing records and of the sorted stream
    if (i_xing_valid) begin
      state_nxt.now_valid = 1'b1;
    end
    if (restart) begin
      state_nxt.xing_base = state_r.xing_base + 1'b1;
    end
    if (rebase) begin
      state_nxt.record_base = state_r.record_base + 1'b1;
    end

    // Sorted stream still in an older time base, compared ahead of use
    state_nxt.sorter_behind = state_nxt.xing_base != state_nxt.record_base;

    // First crossing record after a periphery reset, until a bx reset
    if (i_xing_valid && !state_r.now_valid) begin
      state_nxt.first_valid = 1'b1;
    end else if (restart) begin
      state_nxt.first_valid = 1'b0;
    end else begin
      oq_time_t first_age;
      first_age = now_r - first_r;
      if (!first_age[TIME_W-1] && (first_age >= oq_time_t'(FIRST_FORGET_AGE))) begin
        state_nxt.first_valid = 1'b0;
      end
    end

    // Input pipeline
    if (input_take) begin
      state_nxt.input_valid = i_valid;
    end else if (input_move) begin
      state_nxt.input_valid = 1'b0;
    end
    if (input_move) begin
      state_nxt.class_valid  = 1'b1;
      state_nxt.class_action = action;
    end else if (class_move) begin
      state_nxt.class_valid = 1'b0;
    end
    if (write) begin
      state_nxt.write = state_r.write + 1'b1;
    end

    if (class_discard) begin
      state_nxt.lost_valid = 1'b1;
    end else if (floor_load || restart) begin
      state_nxt.lost_valid = 1'b0;
    end else begin
      oq_time_t lost_age;
      lost_age = now_r - lost_r;
      if (!lost_age[TIME_W-1] && (lost_age[TIME_W-2:FORGET_AGE_BIT] != '0)) begin
        state_nxt.lost_valid = 1'b0;
      end
    end

    // Released crossing of trigger mode
    if (!trigger_path) begin
      state_nxt.released_valid = 1'b0;
      state_nxt.cover_show     = 1'b0;
    end else begin
      if (i_xing_valid) begin
        state_nxt.released_valid = 1'b1;
      end
      state_nxt.cover_show = retire && (restart || restart_waiting);
    end
  end

  // ---------------------------------------------------------------------------
  // Upsets
  // ---------------------------------------------------------------------------

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_upset <= 1'b0;
    end else begin
      o_upset <= state_mismatch || queue_mismatch || reader_mismatch || loss_upset;
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  initial begin
    assert (DEPTH >= 4 && (DEPTH & (DEPTH - 1)) == 0)
    else $fatal(1, "oq_trigger: DEPTH must be a power of two of at least 4");
  end

  logic past_valid;

  oq_assert_start u_assert_start (
    .i_clk       (i_clk),
    .o_past_valid(past_valid)
  );

  a_pass_no_latency :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !$sampled(past_valid))
    pass_open |-> o_valid == i_valid && o_ready == i_ready && o_data.sorted == i_data)
  else $error("oq_trigger: triggerless records not passed in the same cycle");

  a_pass_empty :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !$sampled(past_valid))
    state_r.mode == MODE_PASS |-> !state_r.input_valid && !state_r.class_valid && reader_idle)
  else $error("oq_trigger: records held in triggerless mode");

  a_mode_at_boundary :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !$sampled(past_valid))
    state_r.mode != state_nxt.mode && (state_r.mode == MODE_PASS || state_nxt.mode == MODE_PASS)
    |-> !state_r.in_crossing && !transfer)
  else $error("oq_trigger: mode changed inside a crossing");

  a_input_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !$sampled(past_valid))
    i_rst_n && state_r.class_valid && !class_move |=> state_r.class_valid && $stable(
      class_r
  ))
  else $error("oq_trigger: held record changed");

  a_buffer_not_overrun :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !$sampled(past_valid))
    write |-> pointer_t'(state_r.write - free_pointer) < pointer_t'(DEPTH))
  else $error("oq_trigger: write into a full buffer");

  a_one_drop :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !$sampled(past_valid))
    !(class_count && reader_drop))
  else $error("oq_trigger: two dropped records in one cycle");

  a_loss_in_window :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !$sampled(past_valid))
    drop_r && drop_lost |-> pending_any)
  else $error("oq_trigger: truncation loss with no trigger pending");

  a_gap_never_discarded :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !$sampled(past_valid))
    input_move && input_bypass |-> action == ACTION_BYPASS)
  else $error("oq_trigger: gap or late record not forwarded");

  a_pass_same_base :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !$sampled(past_valid))
    state_r.mode != state_nxt.mode && (state_r.mode == MODE_PASS || state_nxt.mode == MODE_PASS)
    |-> state_r.xing_base == state_r.record_base && !(state_r.mode == MODE_PASS && restart))
  else $error("oq_trigger: pass-through entered or left while the sorter drains an old time base");

  a_sorter_behind :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !$sampled(past_valid))
    state_r.sorter_behind == (state_r.xing_base != state_r.record_base))
  else $error("oq_trigger: time-base compare out of step with the counts");

  a_sorter_not_ahead :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !$sampled(past_valid))
    rebase |-> state_r.sorter_behind)
  else $error("oq_trigger: sorter restart with no bx reset taken");

  // The release after an event end covers its trigger crossing, in the old
  // time base when a restart waits
  oq_time_t released_ahead;

  assign released_ahead = o_released - cover_crossing_r;

  a_restart_after_cover :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !$sampled(past_valid))
    retire && (restart || restart_waiting) && trigger_path
    |=> !o_released_restart && o_released_valid && !released_ahead[TIME_W-1])
  else $error("oq_trigger: restart released before a release that covers the last event");

  a_cover_holds_output :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !$sampled(past_valid))
    state_r.cover_show && trigger_path |-> !o_valid && !retire)
  else $error("oq_trigger: item sent while the cover release is shown");

  a_restart_kept :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !$sampled(past_valid))
    trigger_path && (state_nxt.mode == MODE_PASS) |-> !restart_waiting)
  else $error("oq_trigger: restart release lost at the return to triggerless mode");

  a_released_valid_out :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !$sampled(past_valid))
    o_valid && i_ready && trigger_path && (o_data.kind == OUT_EVENT_START) |-> o_released_valid)
  else $error("oq_trigger: event sent before the released crossing is valid");
`endif

endmodule

// =============================================================================
// oq_sorter.sv : crossing sorter with linked-list packet store
// =============================================================================

module oq_sorter #(
    parameter int SORT_WINDOW = oq_pkg::SORT_WINDOW,
    parameter int STORE_DEPTH = oq_pkg::STORE_DEPTH
) (
    input logic             i_clk,
    input logic             i_rst_n,
    input logic             i_ram_rst_n,
    input oq_pkg::oq_time_t i_now,
    input logic             i_now_valid,
    input logic             i_restart,
    input oq_pkg::oq_base_t i_base,
    input logic             i_trigger_mode,

    input  logic               i_valid,
    input  oq_pkg::oq_record_t i_record,
    output logic               o_ready,

    output logic               o_valid,
    output oq_pkg::oq_sorted_t o_data,
    input  logic               i_ready,

    output oq_pkg::oq_time_t o_released,
    output logic             o_released_valid,
    output logic             o_released_restart,

    output logic                           o_late_inc,
    output logic [      oq_pkg::COL_W-1:0] o_late_column,
    output logic [                    1:0] o_upset_inc,
    output logic                           o_loss_inc,
    output logic [oq_pkg::GAP_COUNT_W-1:0] o_loss_packets,
    output logic [oq_pkg::GAP_COUNT_W-1:0] o_loss_hits,
    output logic                           o_stall
);

  import oq_pkg::*;

  // ---------------------------------------------------------------------------
  // Sizes and types
  // ---------------------------------------------------------------------------

  localparam int SLOT_W = $clog2(SORT_WINDOW);
  localparam int ADDR_W = $clog2(STORE_DEPTH);
  localparam int BANK_W = $clog2(STORE_BANKS);
  localparam int BANK_DEPTH = STORE_DEPTH / STORE_BANKS;
  localparam int INDEX_W = ADDR_W - BANK_W;
  localparam int COUNT_W = ADDR_W + 1;
  localparam int HELD_HITS_W = ADDR_W + HITS_W;
  localparam int BYPASS_DEPTH = 4;
  localparam int PENDING_W = $clog2(BCR_QUEUE_DEPTH + 1);
  localparam int EMPTY_INDEX_W = $clog2(BCR_QUEUE_DEPTH);
  // Crossings of a new time base taken before its first crossing record
  localparam int BASE_LEAD = 16;

  typedef logic [ADDR_W-1:0] address_t;
  typedef logic [PENDING_W-1:0] pending_t;
  typedef oq_time_t [BCR_QUEUE_DEPTH-1:0] empty_ends_t;

  typedef struct packed {
    address_t           head0;
    address_t           head1;
    logic [COUNT_W-1:0] count;
  } slot_t;

  localparam int SLOT_DATA_W = $bits(slot_t);
  localparam int SLOT_CODE_W = secded_code_w(SLOT_DATA_W);
  localparam int PACKET_W = $bits(oq_payload_t);
  localparam int LINK_CODE_W = secded_code_w(ADDR_W);
  localparam int STORE_W = LINK_CODE_W + PACKET_W;

  typedef logic [SLOT_CODE_W-1:0] slot_code_t;

  // ---------------------------------------------------------------------------
  // Control state, triplicated
  // ---------------------------------------------------------------------------

  typedef struct packed {
    logic              started;
    logic              drain;
    logic              now_seen;
    logic              late_capture;
    pending_t          restarts_pending;
    empty_ends_t       empty_ends;
    oq_time_t          open_first;
    oq_time_t          base_first;
    logic [SLOT_W-1:0] insert_shift;
    logic              base_used;
    logic              held_valid;
    oq_time_t          held_first;
    oq_time_t          held_end;
    logic [SLOT_W-1:0] held_shift;
    oq_time_t          close_end;
    oq_time_t          release_next;
    logic [SLOT_W-1:0] release_slot;
    oq_time_t          released;
    logic              in_valid;
    logic              insert_valid;
    logic              write_valid;
    logic              write_forward;
    logic              take_valid;
    logic              fatal_pending;
    logic [BANK_W-1:0] bank_turn;
    logic [1:0]        bypass_head;
    logic [2:0]        bypass_count;
    logic              out_valid;
    logic              out_sorted;
    logic              in_crossing;
    oq_base_t          insert_base;
    oq_base_t          held_base;
    oq_base_t          release_base;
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

  // ---------------------------------------------------------------------------
  // Shared stage registers
  // ---------------------------------------------------------------------------

  oq_sorted_t                   bypass_r             [BYPASS_DEPTH];
  logic       [    COUNT_W-1:0] held_packets_r;
  logic       [HELD_HITS_W-1:0] held_hits_r;

  logic                         fatal;
  logic                         discard;
  logic                         bypass_room;

  // ---------------------------------------------------------------------------
  // Input, insert, write and take stages
  // ---------------------------------------------------------------------------

  oq_record_t                   in_record;
  logic                         in_gap;
  logic                         in_bypass;
  logic                         in_advance;
  logic                         in_insert;
  logic       [     SLOT_W-1:0] insert_slot;
  logic                         insert_advance;
  logic       [     HITS_W-1:0] insert_hits;
  logic       [STORE_BANKS-1:0] pool_available;
  logic       [    INDEX_W-1:0] pool_index           [ STORE_BANKS];
  logic                         release_busy;
  logic                         read_valid;
  address_t                     read_address;
  logic       [     BANK_W-1:0] read_bank;
  logic                         write_advance;
  logic       [     BANK_W-1:0] write_bank;
  logic       [     SLOT_W-1:0] write_slot;
  logic                         write_slot_single;
  logic                         write_slot_double;
  logic       [LINK_CODE_W-1:0] write_link_code;
  logic       [   PACKET_W-1:0] write_payload;
  logic       [     HITS_W-1:0] write_hits;
  oq_time_t                     take_limit;
  logic                         take;
  logic                         queue_ready;
  slot_code_t                   take_slot_code;
  oq_time_t                     take_crossing;

  assign read_bank  = read_address[ADDR_W-1-:BANK_W];
  assign take_limit = state_r.drain ? state_r.close_end : state_r.open_first;

  // During a drain the input opens once the new time base has its first
  // crossing, and stays closed while further restarts are pending
  assign o_ready = state_r.started
                && (!state_r.drain || (state_r.now_seen && (state_r.restarts_pending == '0)))
                && (!state_r.in_valid || in_advance);
  assign o_stall = i_valid && !o_ready;

  oq_sorter_slots #(
      .SORT_WINDOW(SORT_WINDOW),
      .STORE_DEPTH(STORE_DEPTH)
  ) u_slots (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_trigger_mode     (i_trigger_mode),
      .i_started          (state_r.started),
      .i_in_valid         (state_r.in_valid),
      .i_insert_valid     (state_r.insert_valid),
      .i_write_valid      (state_r.write_valid),
      .i_write_forward    (state_r.write_forward),
      .i_fatal_pending    (state_r.fatal_pending),
      .i_bank_turn        (state_r.bank_turn),
      .i_drain            (state_r.drain),
      .i_insert_shift     (state_r.insert_shift),
      .i_open_first       (state_r.open_first),
      .i_base_first       (state_r.base_first),
      .i_close_end        (state_r.close_end),
      .i_release_next     (state_r.release_next),
      .i_release_slot     (state_r.release_slot),
      .i_insert_base      (state_r.insert_base),
      .i_load             (i_valid && o_ready),
      .i_record           (i_record),
      .i_bypass_room      (bypass_room),
      .o_in_record        (in_record),
      .o_in_gap           (in_gap),
      .o_in_bypass        (in_bypass),
      .o_in_advance       (in_advance),
      .o_in_insert        (in_insert),
      .o_late_inc         (o_late_inc),
      .o_late_column      (o_late_column),
      .o_insert_slot      (insert_slot),
      .o_insert_advance   (insert_advance),
      .o_insert_hits      (insert_hits),
      .i_pool_available   (pool_available),
      .i_pool_index       (pool_index),
      .i_release_busy     (release_busy),
      .i_read_bank        (read_bank),
      .o_write_advance    (write_advance),
      .o_write_bank       (write_bank),
      .o_write_slot       (write_slot),
      .o_write_slot_single(write_slot_single),
      .o_write_slot_double(write_slot_double),
      .o_write_link_code  (write_link_code),
      .o_write_payload    (write_payload),
      .o_write_hits       (write_hits),
      .i_discard          (discard),
      .i_take_limit       (take_limit),
      .i_queue_ready      (queue_ready),
      .o_take             (take),
      .o_take_slot_code   (take_slot_code),
      .o_take_crossing    (take_crossing)
  );

  // ---------------------------------------------------------------------------
  // Second take stage: slot entry correction
  // ---------------------------------------------------------------------------

  slot_t take_slot_read;
  logic  take_single;
  logic  take_double;
  logic  take_push;

  oq_secded_dec #(
      .DATA_W(SLOT_DATA_W)
  ) u_take_decode (
      .i_code  (take_slot_code),
      .o_data  (take_slot_read),
      .o_single(take_single),
      .o_double(take_double)
  );

  assign take_push = state_r.take_valid && !state_r.fatal_pending && !take_double
                  && (take_slot_read.count != '0);

  // ---------------------------------------------------------------------------
  // Store banks and free pools
  // ---------------------------------------------------------------------------

  logic [    STORE_W-1:0] store_read_data    [STORE_BANKS];
  logic [STORE_BANKS-1:0] pool_corrected;
  logic [STORE_BANKS-1:0] pool_uncorrectable;
  logic [STORE_BANKS-1:0] pool_mismatch;

  for (genvar bank = 0; bank < STORE_BANKS; bank++) begin : g_bank
    logic               bank_read;
    logic               bank_write;
    logic [INDEX_W-1:0] bank_index;

    assign bank_read = read_valid && (read_bank == BANK_W'(bank));
    assign bank_write = write_advance && (write_bank == BANK_W'(bank));
    assign bank_index = (release_busy && (read_bank == BANK_W'(bank))) ? read_address[INDEX_W-1:0]
                      : pool_index[bank];

    // The release registers the word after its link correction, which
    // makes up the second cycle of the store read
    oq_ram_sp #(
        .WIDTH       (STORE_W),
        .DEPTH       (BANK_DEPTH),
        .READ_LATENCY(1)
    ) u_ram (
        .i_clk  (i_clk),
        .i_rst_n(i_ram_rst_n),
        .i_en   (bank_read || bank_write),
        .i_we   (bank_write),
        .i_addr (bank_index),
        .i_wdata({write_link_code, write_payload}),
        .o_rdata(store_read_data[bank])
    );

    oq_sorter_pool #(
        .BANK_DEPTH  (BANK_DEPTH),
        .READ_LATENCY(2)
    ) u_pool (
        .i_clk          (i_clk),
        .i_rst_n        (i_rst_n),
        .i_ram_rst_n    (i_ram_rst_n),
        .i_flush        (discard),
        .o_available    (pool_available[bank]),
        .o_index        (pool_index[bank]),
        .i_pop          (bank_write),
        .i_push         (bank_read),
        .i_push_index   (read_address[INDEX_W-1:0]),
        .o_corrected    (pool_corrected[bank]),
        .o_uncorrectable(pool_uncorrectable[bank]),
        .o_mismatch     (pool_mismatch[bank])
    );
  end

  // ---------------------------------------------------------------------------
  // Release
  // ---------------------------------------------------------------------------

  logic                    release_return;
  logic     [  HITS_W-1:0] release_return_hits;
  logic                    link_corrected;
  logic                    link_uncorrectable;
  logic                    sorted_valid;
  oq_payload_t             sorted_payload;
  oq_time_t                sorted_crossing;
  logic                    sorted_start;
  logic                    sorted_end;
  logic                    sorted_ready;
  logic                    release_idle;
  logic                    release_inflight;
  logic                    release_mismatch;

  oq_sorter_release #(
      .STORE_DEPTH(STORE_DEPTH),
      .PACKET_W(PACKET_W)
  ) u_release (
      .i_clk               (i_clk),
      .i_rst_n             (i_rst_n),
      .i_crossing_valid    (take_push),
      .i_crossing          (take_crossing),
      .i_head0             (take_slot_read.head0),
      .i_head1             (take_slot_read.head1),
      .i_count             (take_slot_read.count),
      .i_queue_reserved    (state_r.take_valid),
      .o_queue_ready       (queue_ready),
      .i_hold              (state_r.fatal_pending),
      .i_discard           (discard),
      .o_read_valid        (read_valid),
      .o_read_address      (read_address),
      .i_read_data         (store_read_data),
      .o_return_valid      (release_return),
      .o_return_hits       (release_return_hits),
      .o_link_corrected    (link_corrected),
      .o_link_uncorrectable(link_uncorrectable),
      .o_valid             (sorted_valid),
      .o_payload           (sorted_payload),
      .o_crossing          (sorted_crossing),
      .o_start             (sorted_start),
      .o_end               (sorted_end),
      .i_ready             (sorted_ready),
      .o_busy              (release_busy),
      .o_idle              (release_idle),
      .o_inflight          (release_inflight),
      .o_mismatch          (release_mismatch)
  );

  // ---------------------------------------------------------------------------
  // Upsets and discard
  // ---------------------------------------------------------------------------

  // Corrections are summed per cycle, and a mismatch in any triplicated
  // register counts once. The port takes three a cycle and the rest waits
  // in a backlog, which saturates only after 63 corrections more than the
  // port has passed.
  localparam int BACKLOG_W = 6;

  logic [          3:0] corrections;
  logic [BACKLOG_W-1:0] upset_backlog_r;
  logic [  BACKLOG_W:0] upset_total;
  logic [          1:0] upset_out;

  assign fatal = (state_r.write_valid && !state_r.write_forward && write_slot_double)
              || (state_r.take_valid && take_double)
              || link_uncorrectable
              || (pool_uncorrectable != '0);

  always_comb begin
    corrections = 4'(write_advance && !state_r.write_forward && write_slot_single)
                + 4'(state_r.take_valid && take_single)
                + 4'(link_corrected)
                + 4'($countones(pool_corrected)) +
        4'(state_mismatch || release_mismatch || (pool_mismatch != '0));
  end

  assign upset_total = (BACKLOG_W + 1)'(upset_backlog_r) + (BACKLOG_W + 1)'(corrections);
  assign upset_out   = (upset_total > (BACKLOG_W + 1)'(3)) ? 2'd3 : upset_total[1:0];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_upset_inc     <= '0;
      upset_backlog_r <= '0;
    end else begin
      o_upset_inc     <= upset_out;
      upset_backlog_r <= (upset_total - (BACKLOG_W + 1)'(upset_out)
                          > (BACKLOG_W + 1)'({BACKLOG_W{1'b1}}))
                       ? '1 : BACKLOG_W'(upset_total - (BACKLOG_W + 1)'(upset_out));
    end
  end

  // The store is dropped once the reads already issued have returned, so that
  // every record is either delivered or counted
  assign discard = state_r.fatal_pending && !release_inflight && bypass_room;

  // Held packets and hits
  logic [    COUNT_W:0] lost_packets;
  logic [HELD_HITS_W:0] lost_hits;

  assign lost_packets = (COUNT_W + 1)'(held_packets_r) + (COUNT_W + 1)'(state_r.insert_valid)
                      + (COUNT_W + 1)'(state_r.write_valid);
  assign lost_hits    = (HELD_HITS_W + 1)'(held_hits_r)
                      + (state_r.insert_valid ? (HELD_HITS_W + 1)'(insert_hits) : '0)
                      + (state_r.write_valid ? (HELD_HITS_W + 1)'(write_hits) : '0);

  function automatic logic [GAP_COUNT_W-1:0] saturate(logic [31:0] value);
    return (value > 32'((1 << GAP_COUNT_W) - 1)) ? '1 : value[GAP_COUNT_W-1:0];
  endfunction

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || discard) begin
      held_packets_r <= '0;
      held_hits_r    <= '0;
    end else begin
      held_packets_r <= held_packets_r + COUNT_W'(write_advance) - COUNT_W'(release_return);
      held_hits_r    <= held_hits_r + (write_advance ? HELD_HITS_W'(write_hits) : '0)
                      - (release_return ? HELD_HITS_W'(release_return_hits) : '0);
    end
    o_loss_inc     <= i_rst_n && discard;
    o_loss_packets <= saturate(32'(lost_packets));
    o_loss_hits    <= saturate(32'(lost_hits));
  end

  // ---------------------------------------------------------------------------
  // Bypass queue: gap and late records
  // ---------------------------------------------------------------------------

  logic             bypass_push;
  oq_sorted_t       bypass_entry;
  logic             bypass_pop;
  logic       [1:0] bypass_tail;

  assign bypass_room = state_r.bypass_count != 3'(BYPASS_DEPTH);
  assign bypass_push = (in_advance && in_bypass) || discard;
  assign bypass_tail = state_r.bypass_head + state_r.bypass_count[1:0];

  always_comb begin
    if (discard) begin
      bypass_entry.record = make_gap('0, state_r.released + 14'd1, saturate(32'(lost_packets)),
                                     saturate(32'(lost_hits)));
      bypass_entry.record.base = state_r.release_base;
      bypass_entry.late = 1'b0;
    end else begin
      bypass_entry.record = in_record;
      bypass_entry.late   = !in_gap;
    end
    bypass_entry.crossing_start = 1'b1;
    bypass_entry.crossing_end   = 1'b1;
  end

  always_ff @(posedge i_clk) begin
    if (bypass_push) begin
      bypass_r[bypass_tail] <= bypass_entry;
    end
  end

  // ---------------------------------------------------------------------------
  // Output register
  // ---------------------------------------------------------------------------

  logic       out_load;
  logic       take_bypass;
  logic       take_sorted;
  oq_sorted_t sorted_out;

  assign out_load     = !state_r.out_valid || i_ready;
  assign take_bypass  = out_load && !state_r.in_crossing && (state_r.bypass_count != '0);
  assign take_sorted  = out_load && !take_bypass && sorted_valid;
  assign sorted_ready = take_sorted;
  assign bypass_pop   = take_bypass;

  always_comb begin
    sorted_out.record = '{
        kind: REC_PACKET,
        base: state_r.release_base,
        column: sorted_payload.column,
        station: sorted_payload.station,
        crossing: sorted_crossing,
        hitmap: sorted_payload.hitmap,
        hit_data: sorted_payload.hit_data
    };
    sorted_out.crossing_start = sorted_start;
    sorted_out.crossing_end   = sorted_end;
    sorted_out.late           = 1'b0;
  end

  // The register has one load arm with the choice made ahead of it. With two
  // load arms the equivalence reference held an x where the register holds,
  // which weakens the sorter's check.
  always_ff @(posedge i_clk) begin
    if (take_bypass || take_sorted) begin
      o_data <= take_bypass ? bypass_r[state_r.bypass_head] : sorted_out;
    end
  end

  assign o_valid = state_r.out_valid;

  // ---------------------------------------------------------------------------
  // Next state
  // ---------------------------------------------------------------------------

  logic     drained;
  logic     drain_done;
  logic     rebase_held;
  logic     rebase_empty;
  logic     rebase_final;
  logic     rebase;
  oq_time_t now_open_first;

  assign now_open_first = i_now - oq_time_t'(SORT_WINDOW - 1);
  assign drained = state_r.started && !state_r.take_valid && release_idle
                && !(state_r.out_valid && state_r.out_sorted);

  // After a restart the old window is closed and released in full, and the
  // last old value is shown for at least one cycle before the next base
  assign drain_done   = state_r.drain && drained && (state_r.release_next == state_r.close_end)
                     && (state_r.released == state_r.close_end - 14'd1);
  assign rebase_held  = drain_done && state_r.held_valid;
  assign rebase_empty = drain_done && !state_r.held_valid && (state_r.restarts_pending != '0);
  assign rebase_final = drain_done && (state_r.restarts_pending == '0) && state_r.now_seen;

  // A restart in the cycle of a drain end is taken first and the drain end
  // is seen again in the next cycle, so that the restart flag goes out once
  // with the state it names
  assign rebase       = (rebase_held || rebase_empty || rebase_final) && !i_restart;

  // Next free place for the last crossing of a base that ended empty
  logic [EMPTY_INDEX_W-1:0] empty_index;

  assign empty_index = EMPTY_INDEX_W'(state_r.restarts_pending - pending_t'(state_r.held_valid));

  always_comb begin
    oq_time_t open_step;
    oq_time_t base_start;

    state_nxt  = state_r;
    open_step  = now_open_first - state_r.open_first;
    // The internal time restarts at 0, and the first crossing record can
    // come a few crossings later, so the base is opened BASE_LEAD crossings
    // before it and never below 0
    if (state_r.late_capture) begin
      base_start = now_open_first;
    end else if (i_now < oq_time_t'(BASE_LEAD)) begin
      base_start = '0;
    end else begin
      base_start = i_now - oq_time_t'(BASE_LEAD);
    end

    // Time base
    if (!state_r.started) begin
      if (i_now_valid) begin
        state_nxt.started      = 1'b1;
        state_nxt.open_first   = now_open_first;
        state_nxt.release_next = now_open_first;
        state_nxt.release_slot = now_open_first[SLOT_W-1:0];
        state_nxt.released     = now_open_first - 14'd1;
        state_nxt.insert_shift = '0;
        state_nxt.insert_base  = i_base;
        state_nxt.release_base = i_base;
      end
    end else if (i_restart) begin
      state_nxt.drain       = 1'b1;
      state_nxt.now_seen    = 1'b0;
      state_nxt.base_used   = 1'b0;
      state_nxt.insert_base = i_base;
      if (!state_r.drain) begin
        state_nxt.close_end    = i_now_valid ? i_now + 14'd1
                               : state_r.open_first + oq_time_t'(SORT_WINDOW);
        state_nxt.open_first   = state_nxt.close_end;
        state_nxt.late_capture = 1'b0;
      end else begin
        // The base that took input during this drain is drained next
        if (state_r.now_seen && state_r.base_used && (state_r.restarts_pending == '0)) begin
          state_nxt.held_valid = 1'b1;
          state_nxt.held_first = state_r.base_first;
          state_nxt.held_end   = i_now + 14'd1;
          state_nxt.held_shift = state_r.insert_shift;
          state_nxt.held_base  = state_r.insert_base;
        end else begin
          // Each empty base keeps its own last crossing, because its restart
          // release must not show that of a later base
          state_nxt.empty_ends[empty_index] = i_now;
        end
        state_nxt.restarts_pending = state_r.restarts_pending + PENDING_W'(1);
        state_nxt.open_first       = i_now + 14'd1;
        state_nxt.late_capture     = 1'b1;
      end
    end else if (rebase_held) begin
      state_nxt.held_valid       = 1'b0;
      state_nxt.restarts_pending = state_r.restarts_pending - PENDING_W'(1);
      state_nxt.close_end        = state_r.held_end;
      state_nxt.release_next     = state_r.held_first;
      state_nxt.release_slot     = state_r.held_first[SLOT_W-1:0] + state_r.held_shift;
      state_nxt.released         = state_r.held_first - 14'd1;
      state_nxt.release_base     = state_r.held_base;
    end else if (rebase_empty) begin
      // A base that began and ended during the drain with no input is
      // released at once, so that the framer gets one restart release for
      // every restart record
      state_nxt.restarts_pending = state_r.restarts_pending - PENDING_W'(1);
      state_nxt.close_end        = state_r.empty_ends[0] + 14'd1;
      state_nxt.release_next     = state_r.empty_ends[0] + 14'd1;
      state_nxt.released         = state_r.empty_ends[0];
      for (int index = 0; index < BCR_QUEUE_DEPTH - 1; index++) begin
        state_nxt.empty_ends[index] = state_r.empty_ends[index+1];
      end
    end else if (rebase_final) begin
      state_nxt.drain        = 1'b0;
      state_nxt.late_capture = 1'b0;
      state_nxt.release_next = state_r.base_used ? state_r.base_first : state_r.open_first;
      state_nxt.release_slot = state_nxt.release_next[SLOT_W-1:0] + state_r.insert_shift;
      state_nxt.released     = state_nxt.release_next - 14'd1;
      state_nxt.release_base = state_r.insert_base;
    end else begin
      // The first crossing of a new base opens the input during the drain.
      // A base that starts after further restarts opens at its window.
      if (state_r.drain && !state_r.now_seen && i_now_valid
          && (state_r.restarts_pending == '0)) begin
        state_nxt.now_seen     = 1'b1;
        state_nxt.base_first   = base_start;
        state_nxt.open_first   = base_start;
        state_nxt.insert_shift = state_r.release_slot - base_start[SLOT_W-1:0];
      end else if ((!state_r.drain || state_r.now_seen) && i_now_valid
                   && !open_step[TIME_W-1]) begin
        state_nxt.open_first = now_open_first;
      end
      if (take) begin
        state_nxt.release_next = state_r.release_next + 14'd1;
        state_nxt.release_slot = state_r.release_slot + SLOT_W'(1);
      end
      if (drained) begin
        state_nxt.released = state_r.release_next - 14'd1;
      end else if (o_valid && i_ready && state_r.out_sorted && o_data.crossing_end) begin
        state_nxt.released = o_data.record.crossing;
      end
    end

    if (state_r.drain && in_insert) begin
      state_nxt.base_used = 1'b1;
    end

    // Pipeline
    if (i_valid && o_ready) begin
      state_nxt.in_valid = 1'b1;
    end else if (in_advance) begin
      state_nxt.in_valid = 1'b0;
    end

    if (in_insert) begin
      state_nxt.insert_valid = 1'b1;
    end else if (insert_advance) begin
      state_nxt.insert_valid = 1'b0;
    end

    if (insert_advance) begin
      state_nxt.write_valid   = 1'b1;
      state_nxt.write_forward = write_advance && (write_slot == insert_slot);
    end else if (write_advance) begin
      state_nxt.write_valid = 1'b0;
    end

    if (write_advance) begin
      state_nxt.bank_turn = write_bank + BANK_W'(1);
    end

    state_nxt.take_valid = take;

    // Discard
    if (fatal) begin
      state_nxt.fatal_pending = 1'b1;
    end
    if (discard) begin
      state_nxt.fatal_pending = 1'b0;
      state_nxt.insert_valid  = 1'b0;
      state_nxt.write_valid   = 1'b0;
      state_nxt.take_valid    = 1'b0;
    end

    // Bypass queue
    state_nxt.bypass_head  = state_r.bypass_head + 2'(bypass_pop);
    state_nxt.bypass_count = state_r.bypass_count + 3'(bypass_push) - 3'(bypass_pop);

    // Output register
    if (take_bypass) begin
      state_nxt.out_valid  = 1'b1;
      state_nxt.out_sorted = 1'b0;
    end else if (take_sorted) begin
      state_nxt.out_valid   = 1'b1;
      state_nxt.out_sorted  = 1'b1;
      state_nxt.in_crossing = !sorted_end;
    end else if (out_load) begin
      state_nxt.out_valid = 1'b0;
    end
  end

  assign o_released       = state_r.released;
  assign o_released_valid = state_r.started;

  always_ff @(posedge i_clk) begin
    o_released_restart <= i_rst_n && rebase;
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  function automatic logic after(oq_time_t later, oq_time_t earlier);
    oq_time_t difference;
    difference = later - earlier;
    return (difference != '0) && !difference[TIME_W-1];
  endfunction

  initial begin
    assert ((SORT_WINDOW & (SORT_WINDOW - 1)) == 0 && SORT_WINDOW >= 16 && SORT_WINDOW <= 1024)
    else $fatal(1, "oq_sorter: SORT_WINDOW must be a power of two from 16 to 1024");
    assert ((STORE_DEPTH & (STORE_DEPTH - 1)) == 0 && STORE_DEPTH >= 16)
    else $fatal(1, "oq_sorter: STORE_DEPTH must be a power of two of at least 16");
  end

  logic past_valid;

  oq_assert_start u_assert_start (
    .i_clk       (i_clk),
    .o_past_valid(past_valid)
  );

  a_output_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !$sampled(past_valid))
    o_valid && !i_ready |=> o_valid && $stable(
      o_data
  ))
  else $error("oq_sorter: output changed under backpressure");

  a_release_behind_open :
  assert property (@(posedge i_clk)
    disable iff (!i_rst_n || !state_r.started || !$sampled(past_valid))
    !after(state_r.release_next, take_limit))
  else $error("oq_sorter: release passed the first open crossing");

  a_restarts_counted :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !$sampled(past_valid))
    i_restart && state_r.drain |-> state_r.restarts_pending != PENDING_W'(BCR_QUEUE_DEPTH))
  else $error("oq_sorter: more restarts during a drain than the label queue holds");

  a_banks_apart :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !$sampled(past_valid))
    write_advance |-> write_bank != read_bank || !read_valid)
  else $error("oq_sorter: write and read in one bank");

  a_sorted_inside_crossing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !$sampled(past_valid))
    take_bypass |-> !state_r.in_crossing)
  else $error("oq_sorter: bypass record inside a crossing");

  a_released_monotonic :
  assert property (@(posedge i_clk)
    disable iff (!i_rst_n || !state_r.started || !$sampled(past_valid))
    !rebase && !$past(rebase) && $past(state_r.started) |-> !after($past(o_released), o_released))
  else $error("oq_sorter: released-through crossing moved back");

  a_release_not_ahead :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !$sampled(past_valid))
    o_valid && state_r.out_sorted |-> after(
      o_data.record.crossing, o_released
  ))
  else
    $error(
        "oq_sorter: record of crossing %0d after released-through %0d",
        o_data.record.crossing,
        o_released
    );

  // An entry is freed when its read is issued and counted out when it returns
  a_held_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !$sampled(past_valid))
    int'(held_packets_r) <= STORE_DEPTH + 2)
  else $error("oq_sorter: %0d packets held in a store of %0d", held_packets_r, STORE_DEPTH);
`endif

endmodule

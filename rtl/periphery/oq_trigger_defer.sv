// =============================================================================
// oq_trigger_defer.sv : loss counts held until no trigger can select them
// =============================================================================

module oq_trigger_defer
  import oq_pkg::*;
#(
    parameter  int DEPTH        = 2048,
    parameter  int READ_LATENCY = 2,
    localparam int ADDR_W       = $clog2(DEPTH),
    localparam int PTR_W        = ADDR_W + 1
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_ram_rst_n,

    // Crossing records and accepted windows
    input logic                     i_xing_valid,
    input oq_time_t                 i_crossing,
    input logic                     i_restart,
    input logic                     i_accept,
    input logic     [LATENCY_W-1:0] i_latency,
    input logic     [          3:0] i_window,

    // Time base of the matcher
    input oq_time_t i_now,
    input oq_base_t i_base,
    input logic     i_flush,

    // Freed records
    input  logic                 i_push,
    input  oq_base_t             i_push_base,
    input  logic                 i_push_lost,
    input  logic     [COL_W-1:0] i_push_column,
    input  oq_time_t             i_push_crossing,
    output logic                 o_full,

    // Counted records
    input  logic             i_pop_ready,
    output logic             o_pop,
    output logic             o_pop_truncated,
    output logic [COL_W-1:0] o_pop_column,
    output logic             o_mismatch
);

  localparam int PREFETCH = READ_LATENCY + 2;
  localparam int PF_W = $clog2(PREFETCH);
  localparam int PF_CNT_W = $clog2(PREFETCH + 1);

  // One bit per crossing modulo 1,024. A window ends at most 6 crossings
  // after its trigger, so the bit of crossing n + 8 is cleared when the
  // record of crossing n is taken, and a bit stays valid for 1,016 crossings.
  localparam int MAP_BITS = 1024;
  localparam int MAP_W = $clog2(MAP_BITS);
  localparam int MAP_WORDS = MAP_BITS / 8;
  localparam int WORD_W = MAP_W - 3;
  localparam int CLEAR_AHEAD = 8;

  typedef logic [PTR_W-1:0] pointer_t;

  typedef struct packed {
    oq_base_t         base;
    logic             lost;
    logic [COL_W-1:0] column;
    oq_time_t         crossing;
  } held_t;

  // ---------------------------------------------------------------------------
  // Control state, triplicated
  // ---------------------------------------------------------------------------

  typedef struct packed {
    pointer_t                write;
    pointer_t                read;
    pointer_t                free;
    logic [READ_LATENCY-1:0] inflight;
    logic [PF_W-1:0]         pf_head;
    logic [PF_CNT_W-1:0]     pf_count;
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
  // Crossings held by accepted windows
  // ---------------------------------------------------------------------------

  logic              set_r;
  logic [ MAP_W-1:0] set_start_r;
  logic [       3:0] set_width_r;
  logic              clear_r;
  logic [ MAP_W-1:0] clear_crossing_r;
  logic [       7:0] map_r            [MAP_WORDS];
  logic [      15:0] set_span;
  logic [WORD_W-1:0] set_word;
  logic [WORD_W-1:0] clear_word;
  logic [       7:0] set_bits         [MAP_WORDS];
  logic [       7:0] clear_bits       [MAP_WORDS];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      set_r   <= 1'b0;
      clear_r <= 1'b0;
    end else begin
      set_r   <= i_accept;
      clear_r <= i_xing_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    set_start_r      <= MAP_W'(i_crossing - oq_time_t'(i_latency));
    set_width_r      <= i_window;
    clear_crossing_r <= MAP_W'(i_crossing + oq_time_t'(CLEAR_AHEAD));
  end

  assign set_word   = set_start_r[MAP_W-1:3];
  assign set_span   = 16'((16'(1) << set_width_r) - 1'b1) << set_start_r[2:0];
  assign clear_word = clear_crossing_r[MAP_W-1:3];

  always_comb begin
    for (int word = 0; word < MAP_WORDS; word++) begin
      set_bits[word]   = '0;
      clear_bits[word] = '0;
      if (set_r && (WORD_W'(word) == set_word)) begin
        set_bits[word] = set_span[7:0];
      end
      if (set_r && (WORD_W'(word) == WORD_W'(set_word + 1'b1))) begin
        set_bits[word] = set_span[15:8];
      end
      if (clear_r && (WORD_W'(word) == clear_word)) begin
        clear_bits[word] = 8'(1) << clear_crossing_r[2:0];
      end
    end
  end

  // A bx reset starts a new time base, whose crossings no old window holds
  always_ff @(posedge i_clk) begin
    for (int word = 0; word < MAP_WORDS; word++) begin
      if (!i_rst_n || i_restart) begin
        map_r[word] <= '0;
      end else begin
        map_r[word] <= (map_r[word] & ~clear_bits[word]) | set_bits[word];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Held records
  // ---------------------------------------------------------------------------

  logic                      push_r;
  held_t                     push_data_r;
  logic                      read_issue;
  logic                      read_return;
  logic  [     PF_CNT_W-1:0] inflight_count;
  logic  [$bits(held_t)-1:0] read_data;
  held_t                     pf_r           [PREFETCH];
  held_t                     head;
  logic                      head_valid;
  logic                      head_due;

  // A record is written in the cycle after it is offered, which keeps the
  // matcher's window lookup off the RAM inputs, so full leaves room for it
  assign o_full = PTR_W'(state_r.write - state_r.free) >= PTR_W'(DEPTH - 1);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      push_r <= 1'b0;
    end else begin
      push_r <= i_push;
    end
  end

  always_ff @(posedge i_clk) begin
    push_data_r <= {i_push_base, i_push_lost, i_push_column, i_push_crossing};
  end

  oq_trigger_buffer #(
      .WIDTH       ($bits(held_t)),
      .DEPTH       (DEPTH),
      .READ_LATENCY(READ_LATENCY)
  ) u_buffer (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_ram_rst_n    (i_ram_rst_n),
      .i_write        (push_r),
      .i_write_address(state_r.write[ADDR_W-1:0]),
      .i_write_data   (push_data_r),
      .i_read         (read_issue),
      .i_read_address (state_r.read[ADDR_W-1:0]),
      .o_read_data    (read_data)
  );

  always_comb begin
    inflight_count = '0;
    for (int stage = 0; stage < READ_LATENCY; stage++) begin
      inflight_count += PF_CNT_W'(state_r.inflight[stage]);
    end
  end

  // A read waits for a cycle in which the write goes to the other bank
  assign read_issue  = (state_r.read != state_r.write)
                    && ((state_r.pf_count + inflight_count) < PF_CNT_W'(PREFETCH))
                    && !(push_r && (state_r.write[0] == state_r.read[0]));
  assign read_return = state_r.inflight[READ_LATENCY-1];

  always_ff @(posedge i_clk) begin
    if (read_return) begin
      pf_r[PF_W'(state_r.pf_head+PF_W'(state_r.pf_count))] <= held_t'(read_data);
    end
  end

  // ---------------------------------------------------------------------------
  // Counts
  // ---------------------------------------------------------------------------

  // The record is counted once the crossing record of its crossing plus the
  // largest latency has been taken, since no later trigger can select it
  assign head       = pf_r[state_r.pf_head];
  assign head_valid = state_r.pf_count != '0;

  always_comb begin
    oq_time_t age;
    age = i_now - head.crossing;
    head_due = (head.base != i_base) || i_flush
            || (!age[TIME_W-1] && (age >= oq_time_t'(TRIG_LATENCY_MAX)));
  end

  // The window of a trigger taken in the previous cycle is still on its way
  // into the map, while its crossing record has already made a record at the
  // window's first crossing due (at the largest latency), so the count waits
  // a cycle for it
  assign o_pop           = head_valid && head_due && !set_r && i_pop_ready;
  assign o_pop_column    = head.column;
  assign o_pop_truncated = head.lost
                        || ((head.base == i_base)
                            && map_r[head.crossing[MAP_W-1:3]][head.crossing[2:0]]);

  // ---------------------------------------------------------------------------
  // Next state
  // ---------------------------------------------------------------------------

  always_comb begin
    state_nxt = state_r;

    if (push_r) begin
      state_nxt.write = state_r.write + 1'b1;
    end
    if (read_issue) begin
      state_nxt.read = state_r.read + 1'b1;
    end
    state_nxt.inflight = {state_r.inflight[READ_LATENCY-2:0], read_issue};
    if (o_pop) begin
      state_nxt.free    = state_r.free + 1'b1;
      state_nxt.pf_head = state_r.pf_head + 1'b1;
    end
    state_nxt.pf_count = state_r.pf_count + PF_CNT_W'(read_return) - PF_CNT_W'(o_pop);
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  initial begin
    assert (DEPTH >= 4 && (DEPTH & (DEPTH - 1)) == 0)
    else $fatal(1, "oq_trigger_defer: DEPTH must be a power of two of at least 4");
  end

  logic past_valid;

  oq_assert_start u_assert_start (
    .i_clk       (i_clk),
    .o_past_valid(past_valid)
  );

  a_push_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !$sampled(past_valid))
    (i_push |-> !o_full) and (push_r |-> PTR_W'(state_r.write - state_r.free) < PTR_W'(DEPTH)))
  else $error("oq_trigger_defer: record held in a full queue");

  a_fill_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !$sampled(past_valid))
    PTR_W'(state_r.write - state_r.free) <= PTR_W'(DEPTH)
    && PTR_W'(state_r.read - state_r.free) <= PTR_W'(state_r.write - state_r.free))
  else $error("oq_trigger_defer: pointers out of order");

  a_prefetch_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !$sampled(past_valid))
    (state_r.pf_count + inflight_count) <= PF_CNT_W'(PREFETCH))
  else $error("oq_trigger_defer: prefetch queue overrun");

  a_pop_in_map :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !$sampled(past_valid))
    o_pop && (head.base == i_base) && !i_flush
    |-> oq_time_t'(i_now - head.crossing) < oq_time_t'(MAP_BITS - CLEAR_AHEAD))
  else $error("oq_trigger_defer: record counted after its crossing left the window map");
`endif

endmodule

// =============================================================================
// oq_sorter_release.sv : sorter list reader and sorted queue
// =============================================================================

module oq_sorter_release #(
    parameter  int STORE_DEPTH = oq_pkg::STORE_DEPTH,
    parameter  int PACKET_W    = 64,
    localparam int ADDR_W      = $clog2(STORE_DEPTH),
    localparam int COUNT_W     = ADDR_W + 1,
    localparam int LINK_CODE_W = oq_pkg::secded_code_w(ADDR_W),
    localparam int STORE_W     = LINK_CODE_W + PACKET_W
) (
    input logic i_clk,
    input logic i_rst_n,

    // Closed crossings from the slot table
    input  logic                           i_crossing_valid,
    input  oq_pkg::oq_time_t               i_crossing,
    input  logic             [ ADDR_W-1:0] i_head0,
    input  logic             [ ADDR_W-1:0] i_head1,
    input  logic             [COUNT_W-1:0] i_count,
    input  logic                           i_queue_reserved,
    output logic                           o_queue_ready,

    // Discard
    input logic i_hold,
    input logic i_discard,

    // Store reads
    output logic               o_read_valid,
    output logic [ ADDR_W-1:0] o_read_address,
    input  logic [STORE_W-1:0] i_read_data   [oq_pkg::STORE_BANKS],

    // Returned entries
    output logic                      o_return_valid,
    output logic [oq_pkg::HITS_W-1:0] o_return_hits,
    output logic                      o_link_corrected,
    output logic                      o_link_uncorrectable,

    // Sorted stream
    output logic                            o_valid,
    output logic             [PACKET_W-1:0] o_payload,
    output oq_pkg::oq_time_t                o_crossing,
    output logic                            o_start,
    output logic                            o_end,
    input  logic                            i_ready,

    output logic o_busy,
    output logic o_idle,
    output logic o_inflight,
    output logic o_mismatch
);

  import oq_pkg::*;

  localparam int QUEUE_DEPTH = 4;
  localparam int FIFO_DEPTH = 8;
  localparam int FIFO_PTR_W = $clog2(FIFO_DEPTH);
  localparam int READ_DELAY = 2;
  localparam int BANK_W = $clog2(STORE_BANKS);

  typedef logic [ADDR_W-1:0] address_t;

  typedef struct packed {
    oq_time_t           crossing;
    address_t           head0;
    address_t           head1;
    logic [COUNT_W-1:0] count;
  } crossing_t;

  typedef struct packed {
    logic [BANK_W-1:0] bank;
    logic              list;
    logic              link_used;
    logic              start;
    logic              last;
    oq_time_t          crossing;
  } read_tag_t;

  typedef struct packed {
    logic [PACKET_W-1:0] payload;
    oq_time_t            crossing;
    logic                start;
  } sorted_t;

  // ---------------------------------------------------------------------------
  // Control state, triplicated
  // ---------------------------------------------------------------------------

  typedef struct packed {
    logic [1:0]            queue_head;
    logic [2:0]            queue_count;
    logic [COUNT_W-1:0]    issue_index;
    logic [READ_DELAY-1:0] read_busy;
    logic [FIFO_PTR_W-1:0] fifo_head;
    logic [FIFO_PTR_W:0]   fifo_count;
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

  crossing_t               queue_r      [QUEUE_DEPTH];
  read_tag_t               tag_r        [ READ_DELAY];
  sorted_t                 fifo_r       [ FIFO_DEPTH];
  logic                    fifo_last_r  [ FIFO_DEPTH];
  address_t                link_r       [          2];

  // ---------------------------------------------------------------------------
  // Returned entry
  // ---------------------------------------------------------------------------

  // The store answers one cycle after a read. Its word is corrected in that
  // cycle and registered, so that the link register alone drives the next
  // store address, and the entry is used one cycle later.
  logic      [  BANK_W-1:0] arrive_bank;
  logic      [ STORE_W-1:0] arrive_word;
  address_t                 arrive_link;
  logic                     arrive_single;
  logic                     arrive_double;

  assign arrive_bank = tag_r[0].bank;
  assign arrive_word = i_read_data[arrive_bank];

  oq_secded_dec #(
      .DATA_W(ADDR_W)
  ) u_link_decode (
      .i_code  (arrive_word[STORE_W-1-:LINK_CODE_W]),
      .o_data  (arrive_link),
      .o_single(arrive_single),
      .o_double(arrive_double)
  );

  // The bank of the returned entry was used a stage earlier
  /* verilator lint_off UNUSEDSIGNAL */
  read_tag_t                return_tag;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                     return_valid;
  logic      [PACKET_W-1:0] return_payload_r;
  address_t                 return_link_r;
  logic                     link_single_r;
  logic                     link_double_r;
  logic      [  HITS_W-1:0] return_hits_r;
  logic                     link_fatal;

  always_ff @(posedge i_clk) begin
    return_payload_r <= arrive_word[PACKET_W-1:0];
    return_link_r    <= arrive_link;
    link_single_r    <= arrive_single;
    link_double_r    <= arrive_double;
    return_hits_r    <= hit_count(arrive_word[HIT_DATA_W+:HITMAP_W]);
  end

  assign return_tag   = tag_r[READ_DELAY-1];
  assign return_valid = state_r.read_busy[READ_DELAY-1];

  assign link_fatal           = return_valid && return_tag.link_used && link_double_r;
  assign o_link_corrected     = return_valid && link_single_r;
  assign o_link_uncorrectable = link_fatal;
  assign o_return_valid       = return_valid;
  assign o_return_hits        = return_hits_r;

  // ---------------------------------------------------------------------------
  // Read issue
  // ---------------------------------------------------------------------------

  crossing_t current;
  logic      current_valid;
  logic      list;
  logic      last;
  logic      credit;
  address_t  chased_link;
  logic      issue;

  assign current       = queue_r[state_r.queue_head];
  assign current_valid = state_r.queue_count != 3'd0;
  assign list          = state_r.issue_index[0];
  assign last          = state_r.issue_index == current.count - COUNT_W'(1);

  // Reads of one list are two cycles apart, so the link needed now is either
  // arriving from the RAM in this cycle or was kept when it arrived. The
  // arriving link passes one select only, since it is the latest signal.
  logic use_return;

  assign use_return = (state_r.issue_index > COUNT_W'(1)) && return_valid
                   && (return_tag.list == list);

  always_comb begin
    if (state_r.issue_index == COUNT_W'(0)) begin
      chased_link = current.head0;
    end else if (state_r.issue_index == COUNT_W'(1)) begin
      chased_link = current.head1;
    end else begin
      chased_link = link_r[list];
    end
  end

  assign o_read_address = use_return ? return_link_r : chased_link;

  assign credit         = (int'(state_r.fifo_count) + $countones(state_r.read_busy)) < FIFO_DEPTH;
  assign issue          = current_valid && credit && !i_hold && !link_fatal && !i_discard;
  assign o_read_valid   = issue;

  always_ff @(posedge i_clk) begin
    tag_r[0].bank      <= o_read_address[ADDR_W-1-:BANK_W];
    tag_r[0].list      <= list;
    tag_r[0].link_used <= (state_r.issue_index + COUNT_W'(2)) < current.count;
    tag_r[0].start     <= state_r.issue_index == COUNT_W'(0);
    tag_r[0].last      <= last;
    tag_r[0].crossing  <= current.crossing;
    for (int i = 1; i < READ_DELAY; i++) begin
      tag_r[i] <= tag_r[i-1];
    end
    if (return_valid) begin
      link_r[return_tag.list] <= return_link_r;
    end
  end

  // ---------------------------------------------------------------------------
  // Crossing queue
  // ---------------------------------------------------------------------------

  logic [1:0] queue_tail;

  assign queue_tail = state_r.queue_head + state_r.queue_count[1:0];

  always_ff @(posedge i_clk) begin
    if (i_crossing_valid) begin
      queue_r[queue_tail] <= '{
          crossing: i_crossing,
          head0: i_head0,
          head1: i_head1,
          count: i_count
      };
    end
  end

  // A crossing taken from the slot table in the cycle before arrives one
  // cycle later and has its place reserved
  assign o_queue_ready = (int'(state_r.queue_count) + int'(i_queue_reserved)) < QUEUE_DEPTH;

  // ---------------------------------------------------------------------------
  // Sorted queue
  // ---------------------------------------------------------------------------

  logic    [FIFO_PTR_W-1:0] fifo_tail;
  logic    [FIFO_PTR_W-1:0] fifo_newest;
  logic                     pop;
  logic                     truncate;
  sorted_t                  fifo_head_entry;
  logic                     fifo_head_last;

  assign fifo_tail = state_r.fifo_head + state_r.fifo_count[FIFO_PTR_W-1:0];
  assign fifo_newest = fifo_tail - FIFO_PTR_W'(1);
  assign fifo_head_entry = fifo_r[state_r.fifo_head];
  assign fifo_head_last = fifo_last_r[state_r.fifo_head];

  // Hold the newest record of a crossing back until its successor or its end
  // is known, so that a discard can still mark the crossing end
  assign o_valid    = (state_r.fifo_count != '0)
                   && (fifo_head_last || (state_r.fifo_count >= (FIFO_PTR_W + 1)'(2)));
  assign o_payload = fifo_head_entry.payload;
  assign o_crossing = fifo_head_entry.crossing;
  assign o_start = fifo_head_entry.start;
  assign o_end = fifo_head_last;
  assign pop = o_valid && i_ready;

  // A discard in the middle of a crossing ends it at the newest record queued
  assign truncate = i_discard && current_valid && (state_r.issue_index != '0);

  // The end flags sit apart from the entries, so that a truncate writes a
  // whole word. A write of the one field left an x in the equivalence
  // reference, which weakens the sorter's check.
  always_ff @(posedge i_clk) begin
    if (return_valid) begin
      fifo_r[fifo_tail] <= '{
          payload: return_payload_r,
          crossing: return_tag.crossing,
          start: return_tag.start
      };
      fifo_last_r[fifo_tail] <= return_tag.last;
    end
    if (truncate) begin
      fifo_last_r[fifo_newest] <= 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Next state
  // ---------------------------------------------------------------------------

  always_comb begin
    state_nxt = state_r;

    state_nxt.read_busy = {state_r.read_busy[READ_DELAY-2:0], issue};

    if (issue) begin
      if (last) begin
        state_nxt.issue_index = '0;
        state_nxt.queue_head  = state_r.queue_head + 2'd1;
      end else begin
        state_nxt.issue_index = state_r.issue_index + COUNT_W'(1);
      end
    end
    state_nxt.queue_count = state_r.queue_count + 3'(i_crossing_valid) - 3'(issue && last);

    if (i_discard) begin
      state_nxt.issue_index = '0;
      state_nxt.queue_count = '0;
    end

    state_nxt.fifo_head = state_r.fifo_head + FIFO_PTR_W'(pop);
    state_nxt.fifo_count = state_r.fifo_count + (FIFO_PTR_W + 1)'(return_valid)
                         - (FIFO_PTR_W + 1)'(pop);
  end

  assign o_inflight = state_r.read_busy != '0;
  assign o_busy     = current_valid;
  assign o_idle     = !current_valid && !o_inflight && (state_r.fifo_count == '0);

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  logic past_valid;

  oq_assert_start u_assert_start (
    .i_clk       (i_clk),
    .o_past_valid(past_valid)
  );

  a_queue_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !$sampled(past_valid))
    i_crossing_valid |-> (state_r.queue_count < 3'(QUEUE_DEPTH)) && (i_count != '0))
  else $error("oq_sorter_release: crossing queue overflow or empty crossing queued");

  a_fifo_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !$sampled(past_valid))
    int'(state_r.fifo_count) + $countones(
      state_r.read_busy
  ) <= FIFO_DEPTH)
  else $error("oq_sorter_release: sorted queue overflow");

  a_discard_quiet :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !$sampled(past_valid))
    i_discard |-> !o_inflight)
  else $error("oq_sorter_release: discard with reads in flight");

  a_truncate_target :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !$sampled(past_valid))
    truncate |-> (state_r.fifo_count != '0) && !fifo_last_r[fifo_newest])
  else $error("oq_sorter_release: no open record to end a truncated crossing");

  a_output_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !$sampled(past_valid))
    o_valid && !i_ready |=> o_valid)
  else $error("oq_sorter_release: sorted record withdrawn");
`endif

endmodule

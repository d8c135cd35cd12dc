// =============================================================================
// oq_sorter_slots.sv : sorter input stages, slot table and take stage
// =============================================================================

module oq_sorter_slots #(
    parameter  int SORT_WINDOW = oq_pkg::SORT_WINDOW,
    parameter  int STORE_DEPTH = oq_pkg::STORE_DEPTH,
    localparam int SLOT_W      = $clog2(SORT_WINDOW),
    localparam int ADDR_W      = $clog2(STORE_DEPTH),
    localparam int BANK_W      = $clog2(oq_pkg::STORE_BANKS),
    localparam int INDEX_W     = ADDR_W - BANK_W,
    localparam int COUNT_W     = ADDR_W + 1,
    localparam int SLOT_DATA_W = 2 * ADDR_W + COUNT_W,
    localparam int SLOT_CODE_W = oq_pkg::secded_code_w(SLOT_DATA_W),
    localparam int LINK_CODE_W = oq_pkg::secded_code_w(ADDR_W),
    localparam int PACKET_W    = $bits(oq_pkg::oq_payload_t)
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_trigger_mode,

    // Sorter state
    input logic                          i_started,
    input logic                          i_in_valid,
    input logic                          i_insert_valid,
    input logic                          i_write_valid,
    input logic                          i_write_forward,
    input logic                          i_fatal_pending,
    input logic             [BANK_W-1:0] i_bank_turn,
    input logic                          i_drain,
    input logic             [SLOT_W-1:0] i_insert_shift,
    input oq_pkg::oq_time_t              i_open_first,
    input oq_pkg::oq_time_t              i_base_first,
    input oq_pkg::oq_time_t              i_close_end,
    input oq_pkg::oq_time_t              i_release_next,
    input logic             [SLOT_W-1:0] i_release_slot,
    input oq_pkg::oq_base_t              i_insert_base,

    // Input stage
    input  logic                                   i_load,
    input  oq_pkg::oq_record_t                     i_record,
    input  logic                                   i_bypass_room,
    output oq_pkg::oq_record_t                     o_in_record,
    output logic                                   o_in_gap,
    output logic                                   o_in_bypass,
    output logic                                   o_in_advance,
    output logic                                   o_in_insert,
    output logic                                   o_late_inc,
    output logic               [oq_pkg::COL_W-1:0] o_late_column,

    // Insert stage
    output logic [        SLOT_W-1:0] o_insert_slot,
    output logic                      o_insert_advance,
    output logic [oq_pkg::HITS_W-1:0] o_insert_hits,

    // Write stage
    input  logic [oq_pkg::STORE_BANKS-1:0] i_pool_available,
    input  logic [            INDEX_W-1:0] i_pool_index       [oq_pkg::STORE_BANKS],
    input  logic                           i_release_busy,
    input  logic [             BANK_W-1:0] i_read_bank,
    output logic                           o_write_advance,
    output logic [             BANK_W-1:0] o_write_bank,
    output logic [             SLOT_W-1:0] o_write_slot,
    output logic                           o_write_slot_single,
    output logic                           o_write_slot_double,
    output logic [        LINK_CODE_W-1:0] o_write_link_code,
    output logic [           PACKET_W-1:0] o_write_payload,
    output logic [     oq_pkg::HITS_W-1:0] o_write_hits,

    // Take stage
    input  logic                               i_discard,
    input  oq_pkg::oq_time_t                   i_take_limit,
    input  logic                               i_queue_ready,
    output logic                               o_take,
    output logic             [SLOT_CODE_W-1:0] o_take_slot_code,
    output oq_pkg::oq_time_t                   o_take_crossing
);

  import oq_pkg::*;

  // ---------------------------------------------------------------------------
  // Types and sorter state
  // ---------------------------------------------------------------------------

  typedef logic [ADDR_W-1:0] address_t;

  typedef struct packed {
    address_t           head0;
    address_t           head1;
    logic [COUNT_W-1:0] count;
  } slot_t;

  typedef logic [SLOT_CODE_W-1:0] slot_code_t;

  // The fields of the sorter's triplicated state that these stages read, under
  // the sorter's names
  typedef struct packed {
    logic              started;
    logic              in_valid;
    logic              insert_valid;
    logic              write_valid;
    logic              write_forward;
    logic              fatal_pending;
    logic [BANK_W-1:0] bank_turn;
    logic              drain;
    logic [SLOT_W-1:0] insert_shift;
    oq_time_t          open_first;
    oq_time_t          base_first;
    oq_time_t          close_end;
    oq_time_t          release_next;
    logic [SLOT_W-1:0] release_slot;
    oq_base_t          insert_base;
  } stage_state_t;

  stage_state_t state_r;

  assign state_r = '{
      started: i_started,
      in_valid: i_in_valid,
      insert_valid: i_insert_valid,
      write_valid: i_write_valid,
      write_forward: i_write_forward,
      fatal_pending: i_fatal_pending,
      bank_turn: i_bank_turn,
      drain: i_drain,
      insert_shift: i_insert_shift,
      open_first: i_open_first,
      base_first: i_base_first,
      close_end: i_close_end,
      release_next: i_release_next,
      release_slot: i_release_slot,
      insert_base: i_insert_base
  };

  // ---------------------------------------------------------------------------
  // Stage registers
  // ---------------------------------------------------------------------------

  slot_code_t                 slot_r               [SORT_WINDOW];
  oq_record_t                 in_record_r;
  oq_payload_t                insert_payload_r;
  logic       [   SLOT_W-1:0] insert_slot_r;
  logic       [   HITS_W-1:0] insert_hits_r;
  oq_payload_t                write_payload_r;
  logic       [   SLOT_W-1:0] write_slot_r;
  logic       [   HITS_W-1:0] write_hits_r;
  slot_t                      write_slot_read_r;
  logic                       write_slot_single_r;
  logic                       write_slot_double_r;
  slot_t                      write_forward_slot_r;
  slot_code_t                 take_slot_code_r;
  oq_time_t                   take_crossing_r;

  // ---------------------------------------------------------------------------
  // Input stage: late, held and bypass decisions
  // ---------------------------------------------------------------------------

  logic                         in_gap;
  logic                         in_other_base;
  logic                         in_open;
  logic                         in_late;
  logic                         in_held;
  logic                         in_bypass;
  logic                         in_advance;
  logic                         insert_advance;
  logic                         in_insert;
  oq_time_t                     in_from_open;
  oq_time_t                     in_from_release;
  oq_time_t                     in_from_base;
  logic         [SLOT_W-1:0]    in_slot;
  logic         [SLOT_W-1:0]    in_from_take;
  oq_time_t                     drain_left;
  logic                         in_slot_untaken;

  // Slots are indexed by crossing plus a shift. After a restart the new time
  // base is shifted so that its first crossing lands in the next slot that
  // the drain of the old base takes, and its packets find their slots free
  // as soon as the drain has passed them.
  assign in_slot         = in_record_r.crossing[SLOT_W-1:0] + state_r.insert_shift;
  assign in_from_open    = in_record_r.crossing - state_r.open_first;
  assign in_from_release = in_record_r.crossing - state_r.release_next;
  assign in_from_base    = in_record_r.crossing - state_r.base_first;
  assign in_from_take    = in_slot - state_r.release_slot;
  assign drain_left      = state_r.close_end - state_r.release_next;
  assign in_slot_untaken = oq_time_t'(in_from_take) < drain_left;
  assign in_gap          = in_record_r.kind == REC_GAP;
  assign in_other_base   = in_record_r.base != state_r.insert_base;
  assign in_open         = (in_from_open >> SLOT_W) == '0;
  assign in_late         = !in_gap && (!in_open || in_other_base);
  assign in_held         = !in_gap && !in_late
                        && (state_r.drain ? (((in_from_base >> SLOT_W) != '0) || in_slot_untaken)
                                          : ((in_from_release >> SLOT_W) != '0));
  assign in_bypass       = in_gap || (in_late && !i_trigger_mode);

  always_comb begin
    in_advance = 1'b0;
    if (state_r.in_valid && !state_r.fatal_pending) begin
      if (in_bypass) begin
        in_advance = i_bypass_room;
      end else if (in_late) begin
        in_advance = 1'b1;
      end else begin
        in_advance = !in_held && (!state_r.insert_valid || insert_advance);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_load) begin
      in_record_r <= i_record;
    end
    o_late_inc    <= i_rst_n && in_advance && in_late;
    o_late_column <= in_record_r.column;
  end

  assign o_in_record  = in_record_r;
  assign o_in_gap     = in_gap;
  assign o_in_bypass  = in_bypass;
  assign o_in_advance = in_advance;
  assign o_in_insert  = in_insert;

  // ---------------------------------------------------------------------------
  // Insert stage: slot table read
  // ---------------------------------------------------------------------------

  logic              write_advance;
  logic [SLOT_W-1:0] insert_slot;
  logic [SLOT_W-1:0] write_slot;

  assign insert_slot = insert_slot_r;
  assign write_slot = write_slot_r;
  assign in_insert = in_advance && !in_bypass && !in_late;
  assign insert_advance = state_r.insert_valid && !state_r.fatal_pending
                       && (!state_r.write_valid || write_advance);

  // The slot number is predecoded in groups of three bits as the record is
  // taken, and the table is read as an AND-OR of the registered selects. A
  // mux tree on the binary number would hang the whole table on each select
  // bit, ahead of the decoder on the path into the write stage.
  localparam int GROUP_W = 3;
  localparam int GROUPS  = (SLOT_W + GROUP_W - 1) / GROUP_W;

  typedef logic [GROUPS-1:0][(1 << GROUP_W)-1:0] slot_select_t;

  function automatic slot_select_t predecode(logic [SLOT_W-1:0] slot);
    slot_select_t select;
    select = '0;
    for (int group = 0; group < GROUPS; group++) begin
      select[group][(slot >> (group * GROUP_W)) & ((1 << GROUP_W) - 1)] = 1'b1;
    end
    return select;
  endfunction

  slot_select_t insert_select_r;
  slot_code_t   insert_slot_code;

  always_comb begin
    insert_slot_code = '0;
    for (int entry = 0; entry < SORT_WINDOW; entry++) begin
      logic hit;
      hit = 1'b1;
      for (int group = 0; group < GROUPS; group++) begin
        hit = hit && insert_select_r[group][(entry >> (group * GROUP_W)) & ((1 << GROUP_W) - 1)];
      end
      insert_slot_code = insert_slot_code | (hit ? slot_r[entry] : '0);
    end
  end

  // The slot entry is corrected in the insert stage, so that the write stage
  // starts from registers
  slot_t insert_slot_read;
  logic  insert_slot_single;
  logic  insert_slot_double;

  oq_secded_dec #(
      .DATA_W(SLOT_DATA_W)
  ) u_insert_slot_decode (
      .i_code  (insert_slot_code),
      .o_data  (insert_slot_read),
      .o_single(insert_slot_single),
      .o_double(insert_slot_double)
  );

  always_ff @(posedge i_clk) begin
    if (in_insert) begin
      insert_payload_r <= '{
          column: in_record_r.column,
          station: in_record_r.station,
          hitmap: in_record_r.hitmap,
          hit_data: in_record_r.hit_data
      };
      insert_slot_r <= in_slot;
      insert_select_r <= predecode(in_slot);
      insert_hits_r <= hit_count(in_record_r.hitmap);
    end
    if (insert_advance) begin
      write_payload_r   <= insert_payload_r;
      write_slot_r      <= insert_slot_r;
      write_hits_r      <= insert_hits_r;
      write_slot_read_r   <= insert_slot_read;
      write_slot_single_r <= insert_slot_single;
      write_slot_double_r <= insert_slot_double;
    end
  end

  assign o_insert_slot    = insert_slot;
  assign o_insert_advance = insert_advance;
  assign o_insert_hits    = insert_hits_r;

  // ---------------------------------------------------------------------------
  // Write stage: list head insertion and store write
  // ---------------------------------------------------------------------------

  logic                         write_slot_single;
  logic                         write_slot_double;
  slot_t                        write_slot_old;
  slot_t                        write_slot_new;
  slot_code_t                   write_slot_new_code;
  logic                         write_list;
  address_t                     read_link;
  address_t                     forward_link;
  logic       [LINK_CODE_W-1:0] read_link_code;
  logic       [LINK_CODE_W-1:0] forward_link_code;
  logic       [LINK_CODE_W-1:0] forward_link_code_r;
  logic       [LINK_CODE_W-1:0] write_link_code;

  assign write_slot_single = write_slot_single_r;
  assign write_slot_double = write_slot_double_r;

  // Back-to-back packets of one crossing read the slot before the previous
  // write lands, so they take the entry that was just written
  assign write_slot_old = state_r.write_forward ? write_forward_slot_r : write_slot_read_r;
  assign write_list     = write_slot_old.count[0];

  // The link of a packet is the old head of its list. The store write data
  // drives every bank, so its link code comes from registers through one
  // select: coded from the slot read, or, for a packet that follows one of
  // the same crossing, from the other head of the previous packet's slot,
  // which that packet did not change.
  assign read_link    = write_slot_read_r.count[0] ? write_slot_read_r.head1
                                                   : write_slot_read_r.head0;
  assign forward_link = write_list ? write_slot_old.head0 : write_slot_old.head1;

  oq_secded_enc #(
      .DATA_W(ADDR_W)
  ) u_read_link_encode (
      .i_data(read_link),
      .o_code(read_link_code)
  );

  oq_secded_enc #(
      .DATA_W(ADDR_W)
  ) u_forward_link_encode (
      .i_data(forward_link),
      .o_code(forward_link_code)
  );

  assign write_link_code = state_r.write_forward ? forward_link_code_r : read_link_code;

  // Bank choice
  logic [BANK_W-1:0] bank_first;
  logic [BANK_W-1:0] bank_second;
  logic [BANK_W-1:0] write_bank;
  logic [       2:0] banks_available;

  always_comb begin
    logic [BANK_W-1:0] candidate;
    bank_first      = '0;
    bank_second     = '0;
    banks_available = '0;
    for (int offset = STORE_BANKS - 1; offset >= 0; offset--) begin
      candidate = state_r.bank_turn + BANK_W'(offset);
      if (i_pool_available[candidate]) begin
        bank_second = bank_first;
        bank_first  = candidate;
      end
    end
    for (int bank = 0; bank < STORE_BANKS; bank++) begin
      banks_available = banks_available + 3'(i_pool_available[bank]);
    end
  end

  // The write avoids the bank that the release addresses in this cycle, read
  // or not, so that the bank address select does not wait for the read
  // decision. With one bank left it waits only while the release addresses
  // that bank. The read address comes from registers through two selects.
  assign write_bank = (i_release_busy && (i_read_bank == bank_first)) ? bank_second : bank_first;
  assign write_advance = state_r.write_valid && !state_r.fatal_pending
                      && ((banks_available >= 3'd2)
                          || ((banks_available == 3'd1)
                              && !(i_release_busy && (i_read_bank == bank_first))));

  // The new slot entry is coded for every bank in parallel and the bank
  // choice selects among the codes, which keeps the choice out of the coder
  slot_t      bank_slot_new     [STORE_BANKS];
  slot_code_t bank_slot_new_code[STORE_BANKS];

  for (genvar bank = 0; bank < STORE_BANKS; bank++) begin : g_slot_new
    always_comb begin
      bank_slot_new[bank]       = write_slot_old;
      bank_slot_new[bank].count = write_slot_old.count + COUNT_W'(1);
      if (write_list) begin
        bank_slot_new[bank].head1 = {BANK_W'(bank), i_pool_index[bank]};
      end else begin
        bank_slot_new[bank].head0 = {BANK_W'(bank), i_pool_index[bank]};
      end
    end

    oq_secded_enc #(
        .DATA_W(SLOT_DATA_W)
    ) u_encode (
        .i_data(bank_slot_new[bank]),
        .o_code(bank_slot_new_code[bank])
    );
  end

  assign write_slot_new      = bank_slot_new[write_bank];
  assign write_slot_new_code = bank_slot_new_code[write_bank];

  always_ff @(posedge i_clk) begin
    if (write_advance) begin
      write_forward_slot_r <= write_slot_new;
      forward_link_code_r  <= forward_link_code;
    end
  end

  assign o_write_advance     = write_advance;
  assign o_write_bank        = write_bank;
  assign o_write_slot        = write_slot;
  assign o_write_slot_single = write_slot_single;
  assign o_write_slot_double = write_slot_double;
  assign o_write_link_code   = write_link_code;
  assign o_write_payload     = write_payload_r;
  assign o_write_hits        = write_hits_r;

  // ---------------------------------------------------------------------------
  // Take stage: closed crossings leave the slot table
  // ---------------------------------------------------------------------------

  logic              take;
  logic [SLOT_W-1:0] take_slot;

  assign take_slot = state_r.release_slot;

  // A crossing is taken only once no insert for it is still in the pipeline
  assign take = state_r.started && !state_r.fatal_pending
             && (state_r.release_next != i_take_limit)
             && !(state_r.insert_valid && (insert_slot == take_slot))
             && !(state_r.write_valid && (write_slot == take_slot))
             && i_queue_ready;

  always_ff @(posedge i_clk) begin
    if (take) begin
      take_slot_code_r <= slot_r[take_slot];
      take_crossing_r  <= state_r.release_next;
    end
  end

  assign o_take           = take;
  assign o_take_slot_code = take_slot_code_r;
  assign o_take_crossing  = take_crossing_r;

  // ---------------------------------------------------------------------------
  // Slot table
  // ---------------------------------------------------------------------------

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_discard) begin
      for (int i = 0; i < SORT_WINDOW; i++) begin
        slot_r[i] <= '0;
      end
    end else begin
      if (write_advance) begin
        slot_r[write_slot] <= write_slot_new_code;
      end
      if (take) begin
        slot_r[take_slot] <= '0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  initial begin
    assert ($bits(slot_t) == SLOT_DATA_W)
    else $fatal(1, "oq_sorter_slots: slot width differs from the sorter's");
  end

  logic past_valid;

  oq_assert_start u_assert_start (
      .i_clk       (i_clk),
      .o_past_valid(past_valid)
  );

  // Time base of the records in the insert and write stages. A record taken
  // in before a restart goes on to write the slot of its own crossing while
  // the drain has yet to take it, so the slot check skips it.
  oq_base_t insert_record_base_r;
  oq_base_t write_record_base_r;

  always_ff @(posedge i_clk) begin
    if (in_insert) begin
      insert_record_base_r <= in_record_r.base;
    end
    if (insert_advance) begin
      write_record_base_r <= insert_record_base_r;
    end
  end

  a_drain_slot_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !$sampled(past_valid))
    state_r.drain && write_advance && (write_record_base_r == state_r.insert_base)
    |-> oq_time_t'(SLOT_W'(write_slot - state_r.release_slot)) >= drain_left)
  else $error("oq_sorter_slots: new time base written into a slot the drain has not taken");

  a_insert_select :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !$sampled(past_valid))
    state_r.insert_valid |-> insert_select_r == predecode(insert_slot_r))
  else $error("oq_sorter_slots: predecoded slot select differs from the slot number");

  a_write_not_taken :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !$sampled(past_valid))
    write_advance && take |-> write_slot != take_slot)
  else $error("oq_sorter_slots: insert into a crossing being taken");

  a_write_bank_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !$sampled(past_valid))
    write_advance |-> i_pool_available[write_bank])
  else $error("oq_sorter_slots: write to a bank with no free entry");
`endif

endmodule

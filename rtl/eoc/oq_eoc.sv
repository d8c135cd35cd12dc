// =============================================================================
// oq_eoc.sv : end of column receive buffer
// =============================================================================

module oq_eoc
  import oq_pkg::*;
#(
  parameter int COLUMN = 0
) (
  // Bunch-crossing side
  input  logic                i_bx_clk,
  input  logic                i_bx_rst_n,
  input  oq_base_t            i_base,
  input  logic                i_bus_valid,
  input  oq_bus_packet_t      i_bus_packet,
  output logic [HITS_W-1:0]   o_hits_inc,
  output logic                o_overflow_packets_inc,
  output logic [HITS_W-1:0]   o_overflow_hits_inc,
  output logic                o_upset,

  // Periphery side
  input  logic                i_per_clk,
  input  logic                i_per_rst_n,
  output logic                o_valid,
  output oq_record_t          o_record,
  input  logic                i_ready,
  output logic                o_rd_upset
);

  localparam int SLOT_W = $clog2(EOC_DEPTH);
  localparam int LEVEL_W = SLOT_W + 1;
  localparam int COUNT_W = GAP_COUNT_W;
  localparam int START_DEPTH = 4;
  localparam int START_W = $clog2(START_DEPTH);

  typedef logic [COUNT_W-1:0] count_t;

  // ---------------------------------------------------------------------------
  // Helpers
  // ---------------------------------------------------------------------------

  function automatic count_t add_saturate(count_t a, count_t b);
    logic [COUNT_W:0] sum;
    sum = {1'b0, a} + {1'b0, b};
    return sum[COUNT_W] ? '1 : sum[COUNT_W-1:0];
  endfunction

  // Crossings in flight are far less than half the 14-bit range apart
  function automatic logic is_older(oq_time_t a, oq_time_t b);
    oq_time_t difference;
    difference = b - a;
    return (difference != '0) && !difference[TIME_W-1];
  endfunction

  // ---------------------------------------------------------------------------
  // Power-up reset
  // ---------------------------------------------------------------------------

  // The start queue, the pending gap and the flush walk are kept through a
  // bx reset, so that nothing held there is lost. They are cleared only
  // while both domains are in reset, as at power-up. The periphery reset is
  // voted, because a single synchronizer upset inside a bx reset would clear
  // them without a count.
  logic per_rst_bx_n;
  logic per_rst_mismatch;
  logic hold_rst_n;

  oq_tmr_reset_sync #(
    .STAGES(2)
  ) u_per_rst_sync (
    .i_clk     (i_bx_clk),
    .i_d       (i_per_rst_n),
    .o_value   (per_rst_bx_n),
    .o_mismatch(per_rst_mismatch)
  );

  assign hold_rst_n = i_bx_rst_n || per_rst_bx_n;

  // ---------------------------------------------------------------------------
  // Input register
  // ---------------------------------------------------------------------------

  logic           bus_valid_r;
  oq_bus_packet_t bus_packet_r;

  always_ff @(posedge i_bx_clk) begin
    if (!i_bx_rst_n) begin
      bus_valid_r <= 1'b0;
    end else begin
      bus_valid_r <= i_bus_valid;
    end
  end

  always_ff @(posedge i_bx_clk) begin
    if (i_bus_valid) begin
      bus_packet_r <= i_bus_packet;
    end
  end

  // ---------------------------------------------------------------------------
  // Receive buffer
  // ---------------------------------------------------------------------------

  logic               fifo_wr_valid;
  oq_record_t         fifo_wr_data;
  logic               fifo_wr_ready;
  logic               fifo_wr_open;
  logic               fifo_restart;
  logic [LEVEL_W-1:0] fifo_flushed;
  logic [SLOT_W-1:0]  fifo_flush_addr;
  logic [SLOT_W-1:0]  walk_slot;
  logic               fifo_mismatch;
  logic               control_mismatch;

  // Station, column and the upper hit data are not needed to count a flush
  /* verilator lint_off UNUSEDSIGNAL */
  oq_record_t         walk_record;
  /* verilator lint_on UNUSEDSIGNAL */
  logic               rd_open;

  // At a bx reset the periphery reads out the buffer before it restarts
  oq_cdc_fifo_core #(
    .WIDTH               (RECORD_W),
    .DEPTH               (EOC_DEPTH),
    .DRAIN_AT_WRITE_RESET(1'b1)
  ) u_fifo (
    .i_wr_clk       (i_bx_clk),
    .i_wr_rst_n     (i_bx_rst_n),
    .i_wr_valid     (fifo_wr_valid),
    .i_wr_data      (fifo_wr_data),
    .o_wr_ready     (fifo_wr_ready),
    .o_wr_open      (fifo_wr_open),
    .o_wr_restart   (fifo_restart),
    .o_wr_flushed   (fifo_flushed),
    .o_wr_flush_addr(fifo_flush_addr),
    .i_wr_peek_addr (walk_slot),
    .o_wr_peek_data (walk_record),
    .o_wr_mismatch  (fifo_mismatch),
    .i_rd_clk       (i_per_clk),
    .i_rd_rst_n     (i_per_rst_n),
    .o_rd_valid     (o_valid),
    .o_rd_data      (o_record),
    .i_rd_ready     (i_ready),
    .o_rd_open      (rd_open),
    .o_rd_mismatch  (o_rd_upset)
  );

  // ---------------------------------------------------------------------------
  // Pending gap and flush walk
  // ---------------------------------------------------------------------------

  count_t             gap_packets_r;
  count_t             gap_hits_r;
  oq_time_t           gap_first_r;
  oq_base_t           gap_base_r;
  logic               gap_priority;
  logic [LEVEL_W-1:0] walk_left;

  typedef struct packed {
    logic               gap_ahead;
    logic [SLOT_W-1:0]  slot;
    logic [LEVEL_W-1:0] left;
    logic               starting;
    logic [START_W-1:0] start_head;
    logic [START_W:0]   start_count;
  } control_t;

  localparam control_t CONTROL_RESET = '{
      gap_ahead: 1'b0,
      slot: '0,
      left: '0,
      starting: 1'b1,
      start_head: '0,
      start_count: '0
  };

  control_t           control;
  control_t           control_nxt;

  count_t             gap_packets_nxt;
  count_t             gap_hits_nxt;
  oq_time_t           gap_first_nxt;
  oq_base_t           gap_base_nxt;
  logic               gap_priority_nxt;
  logic [SLOT_W-1:0]  walk_slot_nxt;
  logic [LEVEL_W-1:0] walk_left_nxt;
  logic               starting;
  logic               starting_nxt;
  logic [START_W-1:0] start_head;
  logic [START_W-1:0] start_head_nxt;
  logic [START_W:0]   start_count;
  logic [START_W:0]   start_count_nxt;

  logic               gap_pending;
  logic               walking;
  logic [HITS_W-1:0]  bus_hits;
  logic               write_gap;
  logic               write_packet;
  logic               write_start;
  logic               start_push;
  logic               take_packet;
  logic               drop_packet;
  logic               walk_step;
  oq_record_t         packet_record;
  oq_record_t         gap_record;
  count_t             drop_packets;
  count_t             drop_hits;
  oq_time_t           drop_first;
  oq_base_t           drop_base;
  logic               walk_is_gap;
  count_t             walk_packets;
  count_t             walk_hits;

  assign gap_pending = (gap_packets_r != '0);
  assign walking     = (walk_left != '0);
  assign bus_hits    = hit_count(bus_packet_r.hitmap);

  // After a restart the gap goes first, so a packet due then joins it.
  // Otherwise a due packet wins and the gap waits for a free cycle.
  assign write_gap    = fifo_wr_ready && gap_pending && !walking && !starting
                     && (gap_priority || !bus_valid_r);
  assign write_packet = fifo_wr_ready && bus_valid_r && !walking && !starting
                     && !(gap_priority && gap_pending);
  assign take_packet  = write_packet || start_push;
  assign drop_packet  = bus_valid_r && !take_packet;
  assign walk_step    = walking && !bus_valid_r;

  // The flushed entries are still in the buffer array, where the bx side
  // reads them back one per cycle before any new write
  assign walk_is_gap  = (walk_record.kind == REC_GAP);
  assign walk_packets = walk_is_gap ? gap_packets(walk_record.hit_data) : count_t'(1);
  assign walk_hits    = walk_is_gap ? gap_hits(walk_record.hit_data)
                                    : count_t'(hit_count(walk_record.hitmap));

  // Gap including a packet dropped this cycle
  always_comb begin
    drop_packets = gap_packets_r;
    drop_hits    = gap_hits_r;
    drop_first   = gap_first_r;
    drop_base    = gap_base_r;
    if (drop_packet) begin
      drop_packets = add_saturate(gap_packets_r, count_t'(1));
      drop_hits    = add_saturate(gap_hits_r, count_t'(bus_hits));
      if (!gap_pending) begin
        drop_first = bus_packet_r.crossing;
        drop_base  = i_base;
      end
    end
  end

  always_comb begin
    gap_packets_nxt  = drop_packets;
    gap_hits_nxt     = drop_hits;
    gap_first_nxt    = drop_first;
    gap_base_nxt     = drop_base;
    gap_priority_nxt = gap_priority;
    walk_slot_nxt    = walk_slot;
    walk_left_nxt    = walk_left;

    if (write_gap || write_packet) begin
      gap_priority_nxt = 1'b0;
    end

    if (write_gap) begin
      gap_packets_nxt = '0;
      gap_hits_nxt    = '0;
    end

    // Flushed entries rejoin the gap one per cycle. Crossings of two time
    // bases do not compare, so the first loss is then only one of them.
    if (walk_step) begin
      gap_packets_nxt = add_saturate(gap_packets_r, walk_packets);
      gap_hits_nxt    = add_saturate(gap_hits_r, walk_hits);
      if (!gap_pending || is_older(walk_record.crossing, gap_first_r)) begin
        gap_first_nxt = walk_record.crossing;
        gap_base_nxt  = walk_record.base;
      end
      walk_slot_nxt = walk_slot + SLOT_W'(1);
      walk_left_nxt = walk_left - LEVEL_W'(1);
    end

    if (drop_packet && !fifo_wr_open) begin
      gap_priority_nxt = 1'b1;
    end

    if (fifo_restart) begin
      gap_priority_nxt = 1'b1;
      if (fifo_flushed != '0) begin
        walk_slot_nxt = fifo_flush_addr;
        walk_left_nxt = fifo_flushed;
      end
    end
  end

  always_ff @(posedge i_bx_clk) begin
    if (!hold_rst_n) begin
      gap_packets_r <= '0;
      gap_hits_r    <= '0;
      gap_first_r   <= '0;
      gap_base_r    <= '0;
    end else begin
      gap_packets_r <= gap_packets_nxt;
      gap_hits_r    <= gap_hits_nxt;
      gap_first_r   <= gap_first_nxt;
      gap_base_r    <= gap_base_nxt;
    end
  end

  // The gap counts are statistics, the walk and the priority are control
  oq_tmr_reg #(
    .WIDTH       ($bits(control_t)),
    .RESET_VALUE (CONTROL_RESET),
    .SELF_CORRECT(1'b1)
  ) u_control (
    .i_clk     (i_bx_clk),
    .i_rst_n   (hold_rst_n),
    .i_load    (1'b1),
    .i_d       (control_nxt),
    .o_value   (control),
    .o_mismatch(control_mismatch)
  );

  assign control_nxt = '{
      gap_ahead: gap_priority_nxt,
      slot: walk_slot_nxt,
      left: walk_left_nxt,
      starting: starting_nxt,
      start_head: start_head_nxt,
      start_count: start_count_nxt
  };
  assign gap_priority = control.gap_ahead;
  assign walk_slot    = control.slot;
  assign walk_left    = control.left;
  assign starting     = control.starting;
  assign start_head   = control.start_head;
  assign start_count  = control.start_count;

  // ---------------------------------------------------------------------------
  // Start queue
  // ---------------------------------------------------------------------------

  // After a bx reset the buffer opens only once the periphery has read it out
  // and both clock domains have restarted it, at least eight bx cycles later.
  // The packet due in the first reset cycle and the first packets of the new
  // time base wait here in order, each with its own time-base number, and are
  // written before any later packet.
  typedef struct packed {
    oq_base_t       base;
    oq_bus_packet_t packet;
  } start_entry_t;

  start_entry_t       start_r[START_DEPTH];
  start_entry_t       start_entry;
  logic [HITS_W-1:0]  start_hits;
  logic [START_W-1:0] start_tail;
  logic               start_full;
  logic               start_open;

  assign start_entry = start_r[start_head];
  assign start_hits  = hit_count(start_entry.packet.hitmap);
  assign start_tail  = start_head + START_W'(start_count);
  assign start_full  = (start_count == (START_W + 1)'(START_DEPTH));
  assign start_open  = starting || !i_bx_rst_n;
  assign write_start = starting && fifo_wr_ready && !walking && (start_count != '0);

  // A full queue takes the packet into the slot that its head write frees in
  // the same cycle. The buffer's ready reaches the push through the head
  // write alone, as it reaches the buffer through the packet write.
  assign start_push  = start_open && bus_valid_r && (!start_full || write_start);

  always_comb begin
    start_head_nxt  = start_head + START_W'(write_start);
    start_count_nxt = start_count + (START_W + 1)'(start_push) - (START_W + 1)'(write_start);
    starting_nxt    = !i_bx_rst_n || (starting && !(fifo_wr_open && (start_count_nxt == '0)));
  end

  always_ff @(posedge i_bx_clk) begin
    if (start_push) begin
      start_r[start_tail] <= '{base: i_base, packet: bus_packet_r};
    end
  end

  // ---------------------------------------------------------------------------
  // Records
  // ---------------------------------------------------------------------------

  always_comb begin
    oq_bus_packet_t packet;
    packet                 = write_start ? start_entry.packet : bus_packet_r;
    packet_record          = '0;
    packet_record.kind     = REC_PACKET;
    packet_record.base     = write_start ? start_entry.base : i_base;
    packet_record.column   = COL_W'(COLUMN);
    packet_record.station  = packet.station;
    packet_record.crossing = packet.crossing;
    packet_record.hitmap   = packet.hitmap;
    packet_record.hit_data = packet.hit_data;
  end

  always_comb begin
    gap_record      = make_gap(COL_W'(COLUMN), drop_first, drop_packets, drop_hits);
    gap_record.base = drop_base;
  end

  assign fifo_wr_valid = write_gap || write_packet || write_start;
  assign fifo_wr_data  = write_gap ? gap_record : packet_record;

  // ---------------------------------------------------------------------------
  // Counter increments
  // ---------------------------------------------------------------------------

  assign o_upset = fifo_mismatch || control_mismatch || per_rst_mismatch;

  // A flushed gap record was counted when its packets were dropped
  logic walk_packet;

  assign walk_packet            = walk_step && !walk_is_gap;
  assign o_hits_inc             = write_packet ? bus_hits
                                : write_start ? start_hits
                                : '0;
  assign o_overflow_packets_inc = drop_packet || walk_packet;
  assign o_overflow_hits_inc    = drop_packet ? bus_hits
                                : walk_packet ? walk_hits[HITS_W-1:0]
                                : '0;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

  // verilog_format: off
`ifndef SYNTHESIS
  // First-edge guard of the bx sections
  logic bx_past_valid;

  oq_assert_start u_bx_start (
    .i_clk       (i_bx_clk),
    .o_past_valid(bx_past_valid)
  );

  property p_one_write;
    @(posedge i_bx_clk) disable iff (!$sampled(i_bx_rst_n) || !i_bx_rst_n || !$sampled(bx_past_valid)) !(write_gap && write_packet);
  endproperty
  a_one_write :
  assert property (p_one_write)
  else $error("oq_eoc: gap record and packet written in one cycle");

  property p_start_queue_only_at_start;
    @(posedge i_bx_clk) disable iff (!$sampled(i_bx_rst_n) || !i_bx_rst_n || !$sampled(bx_past_valid)) start_count != '0 |-> starting;
  endproperty
  a_start_queue_only_at_start :
  assert property (p_start_queue_only_at_start)
  else $error("oq_eoc: start queue holds packets after the start");

  property p_start_bound;
    @(posedge i_bx_clk) disable iff (!$sampled(i_bx_rst_n) || !i_bx_rst_n || !$sampled(bx_past_valid))
    start_count <= (START_W + 1)'(START_DEPTH);
  endproperty
  a_start_bound :
  assert property (p_start_bound)
  else $error("oq_eoc: start queue beyond its depth");

  property p_push_into_freed_slot;
    @(posedge i_bx_clk) disable iff (!$sampled(i_bx_rst_n) || !i_bx_rst_n || !$sampled(bx_past_valid))
    bus_valid_r && start_open && write_start |-> take_packet;
  endproperty
  a_push_into_freed_slot :
  assert property (p_push_into_freed_slot)
  else $error("oq_eoc: packet dropped while the start queue freed a slot");

  property p_gap_waits_for_packet;
    @(posedge i_bx_clk) disable iff (!$sampled(i_bx_rst_n) || !i_bx_rst_n || !$sampled(bx_past_valid))
    write_gap && bus_valid_r |-> gap_priority;
  endproperty
  a_gap_waits_for_packet :
  assert property (p_gap_waits_for_packet)
  else $error("oq_eoc: gap record took the cycle of a due packet");

  property p_restart_while_closed;
    @(posedge i_bx_clk) disable iff (!$sampled(i_bx_rst_n) || !i_bx_rst_n || !$sampled(bx_past_valid)) fifo_restart |-> !fifo_wr_open;
  endproperty
  a_restart_while_closed :
  assert property (p_restart_while_closed)
  else $error("oq_eoc: restart while the buffer is open");

  property p_no_flush_during_walk;
    @(posedge i_bx_clk) disable iff (!$sampled(i_bx_rst_n) || !i_bx_rst_n || !$sampled(bx_past_valid))
    fifo_restart && walking |-> (fifo_flushed == '0);
  endproperty
  a_no_flush_during_walk :
  assert property (p_no_flush_during_walk)
  else $error("oq_eoc: restart flushed entries while a flush was being counted");

  property p_walk_bound;
    @(posedge i_bx_clk) disable iff (!$sampled(i_bx_rst_n) || !i_bx_rst_n || !$sampled(bx_past_valid)) walk_left <= LEVEL_W'(EOC_DEPTH);
  endproperty
  a_walk_bound :
  assert property (p_walk_bound)
  else $error("oq_eoc: flush walk beyond the buffer depth");

  // The power-up reset is known only once it has passed its synchronizer
  logic [3:0] past_valid;

  oq_assert_start #(
    .EDGES(4)
  ) u_assert_start (
    .i_clk       (i_bx_clk),
    .o_past_valid(past_valid)
  );

  property p_kept_at_bx_reset;
    @(posedge i_bx_clk) disable iff (!hold_rst_n)
    (&past_valid) && !$past(i_bx_rst_n) && $past(hold_rst_n)
    |-> starting && (start_count >= $past(start_count))
        && (gap_packets_r >= $past(gap_packets_r))
        && (walk_left >= $past(walk_left) - LEVEL_W'($past(walk_step)));
  endproperty
  a_kept_at_bx_reset :
  assert property (p_kept_at_bx_reset)
  else $error("oq_eoc: start queue, gap or flush walk lost at a bx reset");

  property p_record_hold;
    @(posedge i_per_clk) disable iff (!$sampled(i_per_rst_n) || !i_per_rst_n)
    o_valid && !i_ready && rd_open |=> !rd_open || (o_valid && $stable(o_record));
  endproperty
  a_record_hold :
  assert property (p_record_hold)
  else $error("oq_eoc: record changed before it was taken");
`endif
  // verilog_format: on

endmodule

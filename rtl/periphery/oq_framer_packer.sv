// =============================================================================
// oq_framer_packer.sv : nibble packer, block cutter and lane choice
// =============================================================================

module oq_framer_packer
  import oq_pkg::*;
#(
  parameter int  ITEM_NIBBLES  = 49,
  parameter int  PLAIN_NIBBLES = 33,
  localparam int ITEM_W        = 4 * ITEM_NIBBLES,
  localparam int ITEM_LEN_W    = $clog2(ITEM_NIBBLES + 1),
  localparam int LANE_INDEX_W  = (N_LANES > 1) ? $clog2(N_LANES) : 1,
  localparam int COUNT_W       = $clog2(LANE_QUEUE_DEPTH + 1)
) (
  input  logic                  i_clk,
  input  logic                  i_rst_n,
  input  logic                  i_item_valid,
  input  logic [ITEM_W-1:0]     i_item_nibbles,
  input  logic [ITEM_LEN_W-1:0] i_item_length,
  input  logic                  i_item_start,
  input  logic                  i_item_end,
  input  logic                  i_item_keyed,
  input  logic                  i_item_fine,
  input  oq_step_t              i_item_step,
  input  logic                  i_drop_valid,
  input  logic                  i_release_valid,
  input  logic                  i_release_known,
  input  oq_label_t             i_release_label,
  input  oq_epoch_t             i_release_epoch,
  input  oq_step_t              i_release_step,
  output logic                  o_item_take,
  output logic                  o_drop_take,
  output logic                  o_release_take,
  input  oq_lane_state_e        i_lane_state[N_LANES],
  input  logic                  i_lane_active[N_LANES],
  input  logic [COUNT_W-1:0]    i_lane_count[N_LANES],
  input  logic                  i_lane_full[N_LANES],
  input  logic                  i_lane_idle[N_LANES],
  input  logic                  i_lane_start[N_LANES],
  input  logic                  i_lanes_change,
  input  logic                  i_behind,
  output logic                  o_write[N_LANES],
  output logic                  o_write_control,
  output logic                  o_write_last,
  output logic                  o_write_keyed,
  output oq_step_t              o_write_step,
  output logic [PAYLOAD_W-1:0]  o_write_payload,
  output logic                  o_pending[N_LANES],
  output logic                  o_boundary,
  output logic                  o_released_valid,
  output oq_label_t             o_released_label,
  output oq_epoch_t             o_released_epoch,
  output oq_step_t              o_released_step,
  output logic                  o_restart,
  output logic                  o_mismatch
);

  // The accumulator holds the largest item on top of two blocks less a
  // nibble, so that items are taken while the blocks ahead of them go out
  localparam int SLOT_NIB    = NIBBLES_PER_DATA_BLOCK;
  localparam int SLOTS       = (ITEM_NIBBLES + 3 * SLOT_NIB - 2) / SLOT_NIB;
  localparam int ACC_NIBBLES = SLOTS * SLOT_NIB;
  localparam int ACC_W       = 4 * ACC_NIBBLES;
  localparam int FILL_W      = $clog2(ACC_NIBBLES + 1);
  localparam int FINE_ROOM   = ACC_NIBBLES - ITEM_NIBBLES;
  localparam int PLAIN_ROOM  = 4 * SLOT_NIB - PLAIN_NIBBLES;
  localparam int SLOT_W      = $clog2(SLOTS + 1);

  // The key's epoch steps go with the first block of a crossing or event in
  // the lane order
  typedef struct packed {
    logic [LANE_INDEX_W-1:0] lane;
    logic                    control;
    logic                    last;
    logic                    keyed;
    oq_step_t                step;
  } tag_t;

  typedef struct packed {
    logic [FILL_W-1:0]       fill;
    tag_t [SLOTS-1:0]        tags;
    logic                    open;
    logic [LANE_INDEX_W-1:0] lane;
  } packer_t;

  // ---------------------------------------------------------------------------
  // Triplicated fill, slot tags and open crossing
  // ---------------------------------------------------------------------------

  // Restart state: the last release could be labelled, a restart holds the
  // input, its marks go out, and which lanes have sent a block since the last
  // restart and a mark in this one
  typedef struct packed {
    logic               known;
    logic               restarting;
    logic               mark;
    logic [N_LANES-1:0] fresh;
    logic [N_LANES-1:0] marked;
  } restart_t;

  packer_t  packer;
  packer_t  packer_nxt;
  restart_t restart;
  restart_t restart_nxt;
  logic     packer_mismatch;
  logic     restart_mismatch;

  oq_tmr_reg #(
    .WIDTH       ($bits(packer_t)),
    .RESET_VALUE ('0),
    .SELF_CORRECT(1'b1)
  ) u_packer (
    .i_clk     (i_clk),
    .i_rst_n   (i_rst_n),
    .i_load    (1'b1),
    .i_d       (packer_nxt),
    .o_value   (packer),
    .o_mismatch(packer_mismatch)
  );

  oq_tmr_reg #(
    .WIDTH       ($bits(restart_t)),
    .RESET_VALUE ('0),
    .SELF_CORRECT(1'b1)
  ) u_restart (
    .i_clk     (i_clk),
    .i_rst_n   (i_rst_n),
    .i_load    (1'b1),
    .i_d       (restart_nxt),
    .o_value   (restart),
    .o_mismatch(restart_mismatch)
  );

  assign o_mismatch = packer_mismatch || restart_mismatch;

  // ---------------------------------------------------------------------------
  // Lane choice
  // ---------------------------------------------------------------------------

  // Each lane is loaded with its queued blocks and the blocks of it still in
  // the accumulator. The accumulator count and the choice are registered, and
  // the choice is checked again for an active lane when it is used, since it
  // only balances the load.
  localparam int LOAD_W = COUNT_W + 1;

  logic [SLOT_W-1:0]       packed_count[N_LANES];
  logic [SLOT_W-1:0]       packed_r[N_LANES];
  logic [LOAD_W-1:0]       lane_load[N_LANES];
  logic [N_LANES-1:0]      lane_active;
  logic [N_LANES-1:0]      lane_best;
  logic [LANE_INDEX_W-1:0] best_lane;
  logic [N_LANES-1:0]      best_r;
  logic [LANE_INDEX_W-1:0] best_lane_r;
  logic                    best_active;

  always_comb begin
    for (int i = 0; i < N_LANES; i++) begin
      packed_count[i] = '0;
      for (int s = 0; s < SLOTS; s++) begin
        if (packer.fill > FILL_W'(SLOT_NIB * s) && packer.tags[s].lane == LANE_INDEX_W'(i)) begin
          packed_count[i] = packed_count[i] + 1'b1;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int i = 0; i < N_LANES; i++) packed_r[i] <= '0;
    end else begin
      packed_r <= packed_count;
    end
  end

  always_comb begin
    for (int i = 0; i < N_LANES; i++) begin
      lane_load[i] = LOAD_W'(i_lane_count[i]) + LOAD_W'(packed_r[i]);
    end
  end

  // Every pair of lanes is compared at once, and a tie goes to the lower lane
  always_comb begin
    for (int i = 0; i < N_LANES; i++) begin
      lane_active[i] = i_lane_active[i];
    end
  end

  always_comb begin
    for (int i = 0; i < N_LANES; i++) begin
      lane_best[i] = lane_active[i];
      for (int j = 0; j < N_LANES; j++) begin
        if (j < i && lane_active[j] && !(lane_load[i] < lane_load[j])) lane_best[i] = 1'b0;
        if (j > i && lane_active[j] && lane_load[j] < lane_load[i]) lane_best[i] = 1'b0;
      end
    end
  end

  always_comb begin
    best_lane = '0;
    for (int i = 0; i < N_LANES; i++) begin
      if (lane_best[i]) best_lane = best_lane | LANE_INDEX_W'(i);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      best_r      <= '0;
      best_lane_r <= '0;
    end else begin
      best_r      <= lane_best;
      best_lane_r <= best_lane;
    end
  end

  assign best_active = |(best_r & lane_active);

  // ---------------------------------------------------------------------------
  // Block emission
  // ---------------------------------------------------------------------------

  logic [ACC_W-1:0]        acc_r;
  logic [ACC_W-1:0]        acc_nxt;
  logic [ACC_W-1:0]        acc_joined;
  logic [FILL_W-1:0]       fill_joined;
  tag_t [SLOTS-1:0]        tags_joined;
  logic                    head_full;
  logic                    emit;

  assign head_full = i_lane_full[packer.tags[0].lane];
  assign emit      = (packer.fill >= FILL_W'(SLOT_NIB)) && !head_full;

  always_comb begin
    for (int i = 0; i < N_LANES; i++) begin
      o_write[i] = emit && (packer.tags[0].lane == LANE_INDEX_W'(i));
    end
  end

  assign o_write_control = packer.tags[0].control;
  assign o_write_last    = packer.tags[0].last;
  assign o_write_keyed   = packer.tags[0].keyed;
  assign o_write_step    = packer.tags[0].step;
  assign o_write_payload = acc_r[PAYLOAD_W-1:0];

  // ---------------------------------------------------------------------------
  // Item append
  // ---------------------------------------------------------------------------

  // The item lands at the fill before this cycle's emission and the emitted
  // block is shifted out last, so that the wide shifter never waits for the
  // lane queues. Room is judged on the same fill against the largest item of
  // the item's format, which keeps the adders out of the ready chain. The
  // accumulator empties by one block per cycle, faster than the lanes take
  // blocks, so the unused room costs no throughput. An item without fine time
  // is judged as in an accumulator of four blocks, so that packets without
  // fine time leave on the same lane words whatever the accumulator's size.
  logic                    room;
  logic                    lane_ready;
  logic                    accept;
  logic                    release_first;
  logic [LANE_INDEX_W-1:0] item_lane;
  logic [FILL_W:0]         fill_sum;
  logic [FILL_W-1:0]       fill_end;
  logic [FILL_W-1:0]       place_r;

  assign room       = i_item_fine ? (packer.fill <= FILL_W'(FINE_ROOM))
                                  : (packer.fill <= FILL_W'(PLAIN_ROOM));
  assign lane_ready = !i_item_start || (best_active && !i_lanes_change && !restart.restarting
                                        && !release_first && !i_behind);
  assign accept     = i_item_valid && room && lane_ready;
  assign item_lane  = i_item_start ? best_lane_r : packer.lane;
  assign fill_sum   = (FILL_W + 1)'(packer.fill) + (FILL_W + 1)'(i_item_length);
  assign fill_end   = FILL_W'(i_item_end ? ((fill_sum + (FILL_W + 1)'(SLOT_NIB - 1))
                                           & ~(FILL_W + 1)'(SLOT_NIB - 1))
                                        : fill_sum);

  // The shifter takes its position from a copy of the fill of its own, since
  // it loads each bit with a few hundred gates. The copy is reloaded with the
  // voted fill in every cycle.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      place_r <= '0;
    end else begin
      place_r <= packer_nxt.fill;
    end
  end

  always_comb begin
    acc_joined  = acc_r;
    fill_joined = packer.fill;
    tags_joined = packer.tags;
    packer_nxt  = packer;
    if (accept) begin
      acc_joined      = acc_r | (ACC_W'(i_item_nibbles) << (4 * place_r));
      fill_joined     = fill_end;
      packer_nxt.open = !i_item_end;
      packer_nxt.lane = item_lane;
      for (int s = 0; s < SLOTS; s++) begin
        if ((FILL_W + 1)'(SLOT_NIB * s) < fill_sum &&
            (FILL_W + 1)'(SLOT_NIB * (s + 1)) > (FILL_W + 1)'(packer.fill)) begin
          tags_joined[s].lane    = item_lane;
          // a slot begun by an earlier item of the crossing keeps its flag
          tags_joined[s].control = ((FILL_W + 1)'(SLOT_NIB * s) == (FILL_W + 1)'(packer.fill))
                                 ? i_item_start : packer.tags[s].control;
          tags_joined[s].keyed   = ((FILL_W + 1)'(SLOT_NIB * s) == (FILL_W + 1)'(packer.fill))
                                 ? i_item_start && i_item_keyed : packer.tags[s].keyed;
          tags_joined[s].step    = ((FILL_W + 1)'(SLOT_NIB * s) == (FILL_W + 1)'(packer.fill))
                                 ? i_item_step : packer.tags[s].step;
          tags_joined[s].last    = i_item_end && ((FILL_W + 1)'(SLOT_NIB * (s + 1)) >= fill_sum);
        end
      end
    end

    acc_nxt         = acc_joined;
    packer_nxt.fill = fill_joined;
    packer_nxt.tags = tags_joined;
    if (emit) begin
      acc_nxt         = acc_joined >> (4 * SLOT_NIB);
      packer_nxt.fill = fill_joined - FILL_W'(SLOT_NIB);
      packer_nxt.tags = {tag_t'('0), tags_joined[SLOTS-1:1]};
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      acc_r <= '0;
    end else begin
      acc_r <= acc_nxt;
    end
  end

  // ---------------------------------------------------------------------------
  // Blocks held per lane
  // ---------------------------------------------------------------------------

  always_comb begin
    for (int i = 0; i < N_LANES; i++) begin
      o_pending[i] = packer.open && (packer.lane == LANE_INDEX_W'(i));
      for (int s = 0; s < SLOTS; s++) begin
        if (packer.fill > FILL_W'(SLOT_NIB * s) && packer.tags[s].lane == LANE_INDEX_W'(i)) begin
          o_pending[i] = 1'b1;
        end
      end
    end
  end

  assign o_boundary = !packer.open;

  // ---------------------------------------------------------------------------
  // Released label for idle blocks
  // ---------------------------------------------------------------------------

  // The released label goes out on idle blocks only once every block ahead of
  // it has reached its lane queue, so that no lane can announce a crossing
  // that it has still to send. A release taken in one cycle is counted
  // against the registered fill in the next, to keep the next-state adders
  // out of this count.
  logic                release_r;
  logic                waiting_r;
  logic [SLOT_W-1:0]   blocks_ahead_r;
  logic                waiting_known_r;
  oq_label_t           waiting_label_r;
  oq_epoch_t           waiting_epoch_r;
  oq_step_t            waiting_step_r;
  logic                take_release;
  logic                label_pending;
  logic                load_release;
  logic [SLOT_W-1:0]   blocks_new;
  logic [SLOT_W-1:0]   blocks_left;
  logic                release_open;
  logic                drop_take;
  logic                drop_begin;
  logic                mark_now;
  logic                restart_begin;
  logic                behind_begin;
  logic                restart_done;
  logic                fresh_all;
  logic                marked_all;

  assign take_release  = i_release_valid && release_open
                      && (!i_item_valid || accept || release_first)
                      && (!i_drop_valid || drop_take);
  assign label_pending = (release_r || waiting_r) && waiting_known_r;
  assign load_release  = take_release && (i_release_known || !label_pending);
  assign blocks_new    = SLOT_W'(packer.fill >> $clog2(SLOT_NIB)) - SLOT_W'(emit);
  assign blocks_left   = blocks_ahead_r - SLOT_W'(emit);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      release_r        <= 1'b0;
      waiting_r        <= 1'b0;
      blocks_ahead_r   <= '0;
      waiting_known_r  <= 1'b0;
      waiting_label_r  <= '0;
      waiting_epoch_r  <= '0;
      waiting_step_r   <= '0;
      o_released_valid <= 1'b0;
      o_released_label <= '0;
      o_released_epoch <= '0;
      o_released_step  <= '0;
    end else begin
      release_r <= load_release;
      if (load_release) begin
        waiting_known_r <= i_release_known;
        waiting_label_r <= i_release_label;
        waiting_epoch_r <= i_release_epoch;
        waiting_step_r  <= i_release_step;
      end

      // A newer labelled release replaces one still waiting. One that
      // cannot be labelled leaves the idle blocks as they were, and is not
      // loaded while a labelled one waits, so that the blocks ahead of the
      // labelled one still release it.
      if (release_r) begin
        if (blocks_new == '0) begin
          waiting_r <= 1'b0;
          if (waiting_known_r) begin
            o_released_valid <= 1'b1;
            o_released_label <= waiting_label_r;
            o_released_epoch <= waiting_epoch_r;
            o_released_step  <= waiting_step_r;
          end
        end else begin
          waiting_r      <= 1'b1;
          blocks_ahead_r <= blocks_new;
        end
      end else if (waiting_r) begin
        blocks_ahead_r <= blocks_left;
        if (blocks_left == '0) begin
          waiting_r <= 1'b0;
          if (waiting_known_r) begin
            o_released_valid <= 1'b1;
            o_released_label <= waiting_label_r;
            o_released_epoch <= waiting_epoch_r;
            o_released_step  <= waiting_step_r;
          end
        end
      end

      // the restart mark names no crossing
      if (mark_now) begin
        o_released_valid <= 1'b0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Restart after a dropped run
  // ---------------------------------------------------------------------------

  // When the history can no longer label a crossing, an event or the
  // released-through crossing after one that went out labelled, the epoch
  // steps of the dropped run never reach the lanes, so receivers lose the
  // epoch count. Every lane is then marked with restart idle blocks once the
  // blocks before the run are queued, and no crossing, event or labelled
  // release is taken until every active lane has sent one. A release that
  // opens the restart is taken ahead of a crossing start in its stage, since
  // the sorter releases a crossing in the cycle after its end.
  always_comb begin
    fresh_all  = 1'b1;
    marked_all = 1'b1;
    for (int i = 0; i < N_LANES; i++) begin
      if (i_lane_active[i] && !restart.fresh[i]) fresh_all = 1'b0;
      if (i_lane_active[i] && !restart.marked[i]) marked_all = 1'b0;
    end
  end

  assign release_first = i_release_valid && !i_release_known && restart.known && i_item_valid
                      && i_item_start;
  assign drop_take     = i_drop_valid && (restart.restarting || !restart.known || fresh_all);
  assign drop_begin    = drop_take && restart.known && !restart.restarting;
  assign release_open  = (restart.restarting || drop_begin) ? !i_release_known
                       : (i_release_known || !restart.known || fresh_all);
  // A lane that has fallen behind the label history is marked like a
  // dropped run, and no crossing or event is placed meanwhile
  assign behind_begin  = i_behind && !restart.restarting && fresh_all;
  assign restart_begin = drop_begin || (take_release && !i_release_known && restart.known)
                      || behind_begin;
  assign mark_now      = restart.restarting && !restart.mark && !release_r && !waiting_r
                      && !packer.open && (packer.fill == '0);
  assign restart_done  = restart.mark && marked_all;
  assign o_restart     = restart.mark;

  always_comb begin
    restart_nxt = restart;
    if (take_release) begin
      restart_nxt.known = i_release_known;
    end else if (drop_take) begin
      restart_nxt.known = 1'b0;
    end else if (accept && i_item_start) begin
      restart_nxt.known = 1'b1;
    end
    if (restart_begin) begin
      restart_nxt.restarting = 1'b1;
    end else if (restart_done) begin
      restart_nxt.restarting = 1'b0;
    end
    if (mark_now) begin
      restart_nxt.mark = 1'b1;
    end else if (restart_done) begin
      restart_nxt.mark = 1'b0;
    end

    // A lane is fresh once it has sent a block other than a restart mark,
    // so that every restart shows on every lane
    for (int i = 0; i < N_LANES; i++) begin
      if (restart_done) begin
        restart_nxt.fresh[i]  = 1'b0;
        restart_nxt.marked[i] = 1'b0;
      end else begin
        if (i_lane_start[i] || (i_lane_idle[i] && !restart.mark)) restart_nxt.fresh[i] = 1'b1;
        if (i_lane_idle[i] && restart.mark) restart_nxt.marked[i] = 1'b1;
      end
    end
  end

  assign o_item_take    = accept;
  assign o_drop_take    = drop_take;
  assign o_release_take = take_release;

`ifndef SYNTHESIS
  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

  logic past_valid;

  oq_assert_start u_assert_start (
    .i_clk       (i_clk),
    .o_past_valid(past_valid)
  );

  // A release that cannot be labelled never cancels a labelled one waiting
  a_label_kept :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !$sampled(past_valid))
    take_release && !i_release_known && label_pending |=>
    waiting_known_r && $stable(waiting_label_r) && $stable(waiting_step_r))
  else $error("oq_framer_packer: labelled release waiting replaced by one that cannot be labelled");

  a_fill_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !$sampled(past_valid))
    packer.fill <= FILL_W'(ACC_NIBBLES))
  else $error("oq_framer_packer: fill %0d beyond the accumulator", packer.fill);

  a_start_when_closed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !$sampled(past_valid))
    accept |-> (i_item_start == !packer.open))
  else $error("oq_framer_packer: crossing start %0b while open %0b", i_item_start, packer.open);

  a_start_aligned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !$sampled(past_valid))
    !packer.open |-> packer.fill[$clog2(SLOT_NIB)-1:0] == '0)
  else $error("oq_framer_packer: closed crossing not padded to a block");

  a_start_on_active :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !$sampled(past_valid))
    accept && i_item_start |-> i_lane_state[item_lane] == LANE_ACTIVE)
  else $error("oq_framer_packer: crossing assigned to a lane that is not active");

  a_place_copy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !$sampled(past_valid))
    place_r == packer.fill)
  else $error("oq_framer_packer: shifter position %0d, fill %0d", place_r, packer.fill);

  a_one_best_lane :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !$sampled(past_valid))
    $onehot0(lane_best) && (|lane_active == |lane_best))
  else $error("oq_framer_packer: lane choice %b", lane_best);

  a_no_start_in_restart :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !$sampled(past_valid))
    restart.restarting && accept |-> !i_item_start)
  else $error("oq_framer_packer: crossing started during a restart");

  a_no_label_in_restart :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !$sampled(past_valid))
    restart.restarting && take_release |-> !i_release_known)
  else $error("oq_framer_packer: labelled release taken during a restart");

  a_closed_at_mark :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !$sampled(past_valid))
    restart.mark |-> !packer.open)
  else $error("oq_framer_packer: crossing open during a restart mark");

  a_drop_alone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !$sampled(past_valid))
    i_drop_valid |-> !i_item_valid)
  else $error("oq_framer_packer: dropped unit and item in one stage");

  a_item_length :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !$sampled(past_valid))
    i_item_valid |-> i_item_length != '0 && int'(i_item_length) <= ITEM_NIBBLES)
  else $error("oq_framer_packer: item length %0d", i_item_length);

  a_plain_length :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !$sampled(past_valid))
    i_item_valid && !i_item_fine |-> int'(i_item_length) <= PLAIN_NIBBLES)
  else $error("oq_framer_packer: item of %0d nibbles without fine time", i_item_length);
`endif

endmodule

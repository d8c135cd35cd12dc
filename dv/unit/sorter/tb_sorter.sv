// =============================================================================
// tb_sorter.sv : sorter unit testbench
// =============================================================================

module tb_sorter;
  import oq_pkg::*;

  // ---------------------------------------------------------------------------
  // Configuration
  // ---------------------------------------------------------------------------

`ifdef TB_STORE_DEPTH
  localparam int DEPTH = `TB_STORE_DEPTH;
`else
  localparam int DEPTH = STORE_DEPTH;
`endif
  localparam int WINDOW = SORT_WINDOW;
  localparam int CROSSING_CYCLES = 10;
  localparam int ID_W = 24;
  localparam int TB_GAP_BIT = 40;

  // Layout of the sorter store and slot table, for the forced bit flips
  localparam int ADDR_W = $clog2(DEPTH);
  localparam int COUNT_W = ADDR_W + 1;
  localparam int SLOT_DATA_W = 2 * ADDR_W + COUNT_W;
  localparam int PACKET_W = COL_W + STATION_W + HITMAP_W + HIT_DATA_W;
  localparam int LINK_CODE_W = secded_code_w(ADDR_W);
  localparam int STORE_W = LINK_CODE_W + PACKET_W;
  localparam int INDEX_W = ADDR_W - 2;

  logic                         clk;
  logic                         rst_n;
  oq_time_t                     now;
  logic                         now_valid;
  logic                         restart;
  oq_base_t                     base;
  logic                         trigger_mode;
  logic                         in_valid;
  oq_record_t                   in_record;
  logic                         in_ready;
  logic                         out_valid;
  oq_sorted_t                   out_data;
  logic                         out_ready;
  oq_time_t                     released;
  logic                         released_valid;
  logic                         released_restart;
  logic                         late_inc;
  logic       [      COL_W-1:0] late_column;
  logic       [            1:0] upset_inc;
  logic                         loss_inc;
  logic       [GAP_COUNT_W-1:0] loss_packets;
  logic       [GAP_COUNT_W-1:0] loss_hits;
  logic                         stall;

  oq_sorter #(
      .SORT_WINDOW(WINDOW),
      .STORE_DEPTH(DEPTH)
  ) dut (
      .i_clk             (clk),
      .i_rst_n           (rst_n),
      .i_ram_rst_n       (rst_n),
      .i_now             (now),
      .i_now_valid       (now_valid),
      .i_restart         (restart),
      .i_base            (base),
      .i_trigger_mode    (trigger_mode),
      .i_valid           (in_valid),
      .i_record          (in_record),
      .o_ready           (in_ready),
      .o_valid           (out_valid),
      .o_data            (out_data),
      .i_ready           (out_ready),
      .o_released        (released),
      .o_released_valid  (released_valid),
      .o_released_restart(released_restart),
      .o_late_inc        (late_inc),
      .o_late_column     (late_column),
      .o_upset_inc       (upset_inc),
      .o_loss_inc        (loss_inc),
      .o_loss_packets    (loss_packets),
      .o_loss_hits       (loss_hits),
      .o_stall           (stall)
  );

  sorter_order_sva u_order (
      .i_clk             (clk),
      .i_rst_n           (rst_n),
      .i_valid           (out_valid),
      .i_data            (out_data),
      .i_ready           (out_ready),
      .i_released        (released),
      .i_released_valid  (released_valid),
      .i_released_restart(released_restart)
  );

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  // ---------------------------------------------------------------------------
  // Scenario knobs
  // ---------------------------------------------------------------------------

  string mode;
  int    run_crossings;
  int    in_percent;
  int    out_percent;
  int    late_percent;
  int    gap_percent;
  int    stall_period;
  int    stall_length;
  int    max_age;
  bit    strict_late;

  // ---------------------------------------------------------------------------
  // Reference model state
  // ---------------------------------------------------------------------------

  typedef struct {
    oq_record_t record;
    int         accept_age;
    int         epoch;
    bit         other_base;
    bit         in_stage;
    bit         seen;
  } expect_t;

  expect_t  expected              [int];
  int       next_id;
  int       epoch;
  int       time_base;
  int       in_time_base;
  int       other_base_offset;
  bit       in_other_base;
  int       other_base_sent;
  int       other_base_accepted;
  int       other_base_late;
  int       base_skew;
  int       errors;
  int       cycle;
  bit       generating;
  bit       draining;
  bit       hold_output;
  int       restart_count;
  int       restarts_aligned;

  int       accepted;
  int       delivered_sorted;
  int       delivered_late;
  int       delivered_gaps;
  int       late_pulses;
  int       late_by_column        [int];
  int       upsets;
  int       loss_events;
  int       loss_packet_total;
  int       loss_hit_total;
  int       discard_gaps;
  int       stall_seen;
  int       stall_reported;
  int       full_rate_in;
  int       full_rate_out;
  int       full_rate_cycles;
  int       forward_while_reading;
  int       held_cycles;
  int       full_cycles;
  int       corrections_total;
  bit       in_drain;
  int       drain_cycles;
  int       drain_stalls;
  int       drain_accepted;
  int       drain_held_start;
  bit       place_known;
  oq_time_t place_first;
  oq_time_t place_base;
  oq_time_t input_head;
  int       place_cycle;
  int       drain_taken_stalls;
  int       drain_last_stall;
  int       stage_records;
  int       stage_sorted;
  int       stage_drain_writes;
  int       stage_writes_left;
  int       drain_new_writes;

  bit       in_group;
  oq_time_t group_crossing;
  bit       have_sorted;
  oq_time_t previous_crossing;
  oq_time_t released_max;
  bit       released_seen;
  int       restart_flags;
  oq_time_t restart_old_now[$];
  oq_time_t restart_value;
  oq_time_t restart_first_now;
  oq_time_t restart_first_q[$];

  // The sorter opens a new time base 16 crossings before the first one it
  // sees, and not below crossing 0
  function automatic oq_time_t base_first(oq_time_t first_now);
    return (first_now < 14'd16) ? '0 : first_now - 14'd16;
  endfunction

  function automatic bit after(oq_time_t later, oq_time_t earlier);
    oq_time_t difference;
    difference = later - earlier;
    return (difference != '0) && !difference[TIME_W-1];
  endfunction

  function automatic int age(oq_time_t crossing);
    return int'(oq_time_t'(now - crossing));
  endfunction

  // ---------------------------------------------------------------------------
  // Upset port
  // ---------------------------------------------------------------------------

  // The port passes three corrections a cycle, one cycle after they occur,
  // and holds up to 63 more in its backlog
  localparam int UPSETS_PER_CYCLE = 3;
  localparam int BACKLOG_MAX      = 63;

  int upsets_expected;
  int backlog_model;
  int backlog_saturated;

  always @(posedge clk) begin
    int waiting;
    int passed;
    if (!rst_n) begin
      backlog_model = 0;
    end else begin
      waiting = backlog_model + int'(dut.corrections);
      passed  = (waiting > UPSETS_PER_CYCLE) ? UPSETS_PER_CYCLE : waiting;
      upsets_expected += passed;
      backlog_model = waiting - passed;
      if (backlog_model > BACKLOG_MAX) begin
        backlog_model = BACKLOG_MAX;
        backlog_saturated++;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Time base
  // ---------------------------------------------------------------------------

  always @(posedge clk) begin
    cycle <= cycle + 1;
    // A restart edge loads the new time itself
    if (rst_n && now_valid && (cycle % CROSSING_CYCLES == 0) && !restart) begin
      now <= now + 14'd1;
    end
  end

  // ---------------------------------------------------------------------------
  // Input driver
  // ---------------------------------------------------------------------------

  // Records carry their id and the mark of a sent gap in the raw bits of the
  // hit data
  typedef logic [HIT_DATA_W-1:0] hit_bits_t;

  function automatic int record_id(oq_record_t rec);
    hit_bits_t bits;
    bits = hit_bits_t'(rec.hit_data);
    return int'(bits[ID_W-1:0]);
  endfunction

  function automatic int payload_id(oq_payload_t payload);
    hit_bits_t bits;
    bits = hit_bits_t'(payload.hit_data);
    return int'(bits[ID_W-1:0]);
  endfunction

  function automatic bit sent_gap(oq_record_t rec);
    hit_bits_t bits;
    bits = hit_bits_t'(rec.hit_data);
    return bits[TB_GAP_BIT];
  endfunction

  function automatic oq_record_t new_record(int id, bit gap, bit late);
    oq_record_t rec;
    hit_bits_t  bits;
    int         record_age;
    rec         = '0;
    rec.kind    = gap ? REC_GAP : REC_PACKET;
    rec.base    = oq_base_t'(time_base + base_skew - other_base_offset);
    rec.column  = COL_W'($urandom_range(0, N_SP_COLS - 1));
    rec.station = STATION_W'($urandom);
    rec.hitmap  = HITMAP_W'($urandom) | HITMAP_W'(1);
    if (late) begin
      record_age = WINDOW + 1 + $urandom_range(0, WINDOW);
    end else if (mode == "full_rate") begin
      // Every crossing gets exactly one packet per cycle of its period, in
      // two bursts of back-to-back packets
      record_age = ((cycle % CROSSING_CYCLES) < CROSSING_CYCLES / 2) ? 3 : 11;
    end else begin
      record_age = $urandom_range(0, max_age);
    end
    // A new time base has no crossing before its first one
    if (!late && time_base > 0 && record_age > int'(age(restart_first_now))) begin
      record_age = int'(age(restart_first_now));
    end
    rec.crossing = oq_time_t'(now - oq_time_t'(record_age));

    // Random ToT and fine time in every entry, with the id in the low bits
    for (int i = 0; i < HIT_DATA_W; i += 32) begin
      bits[i+:32] = $urandom;
    end
    bits[ID_W-1:0] = ID_W'(id);
    if (gap) begin
      rec.column       = COL_W'($urandom_range(1, N_SP_COLS - 1));
      bits[TB_GAP_BIT] = 1'b1;
    end
    rec.hit_data = oq_hit_data_t'(bits);
    return rec;
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      in_valid <= 1'b0;
    end else begin
      if (in_valid && in_ready) begin
        expect_t entry;
        entry.record                   = in_record;
        entry.accept_age               = age(in_record.crossing);
        entry.epoch                    = in_time_base;
        entry.other_base               = in_other_base;
        entry.in_stage                 = 1'b0;
        entry.seen                     = 1'b0;
        // A packet taken in at the restart edge or later with the old time
        // base reaches the input stage after the restart and leaves as late
        if (mode == "restart_stalled" && in_record.base != base) begin
          entry.other_base = 1'b1;
        end
        expected[record_id(in_record)] = entry;
        accepted++;
        other_base_accepted += int'(entry.other_base && in_record.kind == REC_PACKET);
      end
      if (!in_valid || in_ready) begin
        if (generating && ($urandom_range(0, 99) < in_percent)) begin
          bit gap;
          bit late;
          gap  = $urandom_range(0, 999) < gap_percent * 10;
          late = !gap && ($urandom_range(0, 999) < late_percent * 10);
          in_valid <= 1'b1;
          in_record <= new_record(next_id, gap, late);
          in_time_base <= time_base;
          in_other_base <= (other_base_offset != 0);
          other_base_sent += int'(other_base_offset != 0);
          next_id++;
        end else begin
          in_valid <= 1'b0;
        end
      end
    end
  end

  // Output backpressure, with long stalls for the store-full and held cases
  always @(posedge clk) begin
    if (!rst_n) begin
      out_ready <= 1'b0;
    end else if (hold_output) begin
      out_ready <= 1'b0;
    end else if (draining) begin
      out_ready <= 1'b1;
    end else if (stall_period > 0 && (cycle % stall_period) < stall_length) begin
      out_ready <= 1'b0;
    end else begin
      out_ready <= $urandom_range(0, 99) < out_percent;
    end
  end

  // ---------------------------------------------------------------------------
  // Output checks
  // ---------------------------------------------------------------------------

  task automatic fail(string text);
    $error("tb_sorter: %s", text);
    errors++;
  endtask

  always @(posedge clk) begin
    if (rst_n) begin
      if (stall) begin
        stall_reported++;
      end
      if (in_valid && !in_ready) begin
        stall_seen++;
      end
      if (late_inc) begin
        late_pulses++;
        late_by_column[int'(late_column)]++;
      end
      upsets += int'(upset_inc);
      corrections_total += int'(dut.corrections);
      if (loss_inc) begin
        loss_events++;
        loss_packet_total += int'(loss_packets);
        loss_hit_total += int'(loss_hits);
      end

      // Released-through
      if (released_valid) begin
        if (released_restart) begin
          restart_flags++;
          in_drain = 1'b0;
          if (restart_old_now.size() == 0) begin
            fail("restart flag without a restart");
          end else begin
            if (released_max != restart_old_now[0]) begin
              fail($sformatf("released %0d before the restart flag, expected %0d", released_max,
                             restart_old_now[0]));
            end
            void'(restart_old_now.pop_front());

            // A time base that began and ended during the drain is released
            // through its last crossing at once if it holds no packet, and
            // else drained from its first crossing
            if (restart_old_now.size() != 0) begin
              if (released != restart_old_now[0]
                  && released != oq_time_t'(base_first(restart_first_q[0]) - 1'b1)) begin
                fail($sformatf("released %0d after a restart, expected %0d", released,
                               restart_old_now[0]));
              end
            end else if (mode inside {"restart_fed", "restart_burst", "restart_burst_empty",
                                      "restart_drain_end"}) begin
              // The last base opened at its window once the drains before it
              // were done, which the second base's own drain delays
              if (age(released) < WINDOW || age(released) > 2 * WINDOW) begin
                fail($sformatf("first released value %0d after restart, now %0d", released, now));
              end
            end else if (!(released == oq_time_t'(now - oq_time_t'(WINDOW))
                           || released == oq_time_t'(now - oq_time_t'(WINDOW + 1))
                           || released == oq_time_t'(base_first(restart_first_now) - 1'b1))) begin
              // The new base is released from the window, or from its first
              // crossing when packets were stored during the drain
              fail($sformatf("first released value %0d after restart, now %0d", released, now));
            end
          end
          void'(restart_first_q.pop_front());
          released_max = released;
          epoch++;
          have_sorted = 1'b0;
        end else if (released_seen && after(released_max, released)) begin
          fail($sformatf("released-through moved back from %0d to %0d", released_max, released));
        end else begin
          released_max = released;
        end
        released_seen = 1'b1;
      end

      if (out_valid && out_ready) begin
        oq_record_t rec;
        oq_record_t discard_gap;
        int         id;
        rec = out_data.record;
        id  = record_id(rec);

        if (rec.kind == REC_GAP && !sent_gap(rec)) begin
          // Discard gap
          discard_gaps++;
          if (!out_data.crossing_start || !out_data.crossing_end || out_data.late
              || rec.column != '0) begin
            fail("discard gap record framed wrongly");
          end
          if (int'(gap_packets(rec.hit_data)) != loss_packet_total
              || int'(gap_hits(rec.hit_data)) != loss_hit_total) begin
            fail("discard gap counts differ from the loss outputs");
          end
          discard_gap = make_gap('0, rec.crossing, gap_packets(rec.hit_data),
                                 gap_hits(rec.hit_data));
          if (rec.hit_data != discard_gap.hit_data) begin
            fail("discard gap with hit data beside its counts");
          end
          if (in_group) begin
            fail("gap record inside a crossing");
          end
        end else if (!expected.exists(id)) begin
          fail($sformatf("record %0d was never sent", id));
        end else if (expected[id].seen) begin
          fail($sformatf("record %0d delivered twice", id));
        end else begin
          expected[id].seen = 1'b1;
          if (rec != expected[id].record) begin
            fail($sformatf("record %0d changed on its way", id));
          end

          if (rec.kind == REC_GAP) begin
            delivered_gaps++;
            if (!out_data.crossing_start || !out_data.crossing_end || out_data.late || in_group) begin
              fail($sformatf("gap record %0d framed wrongly", id));
            end
          end else if (out_data.late) begin
            delivered_late++;
            if (!out_data.crossing_start || !out_data.crossing_end || in_group) begin
              fail($sformatf("late record %0d framed wrongly", id));
            end
            if (trigger_mode) begin
              fail($sformatf("late record %0d passed in trigger mode", id));
            end
            if (expected[id].other_base) begin
              other_base_late++;
            end else if (expected[id].epoch == epoch && age(rec.crossing) < WINDOW) begin
              fail($sformatf("record %0d of age %0d passed as late", id, age(rec.crossing)));
            end
            if (strict_late && expected[id].accept_age <= WINDOW - 3 && !expected[id].other_base) begin
              fail($sformatf(
                   "record %0d accepted at age %0d came out late", id, expected[id].accept_age));
            end
          end else begin
            delivered_sorted++;
            stage_sorted += int'(expected[id].in_stage);
            if (expected[id].other_base) begin
              fail($sformatf("record %0d of time base %0d sorted into time base %0d", id,
                             rec.base, base));
            end
            if (expected[id].accept_age > WINDOW && expected[id].epoch == epoch) begin
              fail($sformatf(
                   "record %0d accepted at age %0d was not late", id, expected[id].accept_age));
            end
            if (expected[id].epoch != epoch) begin
              fail($sformatf("record %0d of crossing %0d from before the restart", id, rec.crossing
                   ));
            end
            if (!after(rec.crossing, released_max)) begin
              fail($sformatf(
                   "record of crossing %0d after released-through %0d", rec.crossing, released_max
                   ));
            end
            if (in_group) begin
              if (out_data.crossing_start || rec.crossing != group_crossing) begin
                fail($sformatf(
                     "crossing %0d interrupted by crossing %0d", group_crossing, rec.crossing));
              end
            end else begin
              if (!out_data.crossing_start) begin
                fail($sformatf("crossing %0d without a start mark", rec.crossing));
              end
              if (have_sorted && !after(rec.crossing, previous_crossing)) begin
                fail($sformatf("crossing %0d after crossing %0d", rec.crossing, previous_crossing));
              end
              group_crossing = rec.crossing;
            end
            in_group          = !out_data.crossing_end;
            have_sorted       = 1'b1;
            previous_crossing = rec.crossing;
          end
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Internal observation for the scenario counts
  // ---------------------------------------------------------------------------

  always @(posedge clk) begin
    if (rst_n) begin
      if (dut.write_advance && dut.state_r.write_forward && dut.read_valid
          && (dut.read_bank == dut.u_slots.bank_first)) begin
        forward_while_reading++;
      end
      if (dut.state_r.in_valid && dut.u_slots.in_held) begin
        held_cycles++;
      end
      if (dut.state_r.write_valid && !dut.write_advance && !dut.state_r.fatal_pending) begin
        full_cycles++;
      end
      if (in_drain) begin
        drain_cycles++;
        drain_stalls += int'(in_valid && !in_ready);
        drain_accepted += int'(in_valid && in_ready);

        // The first crossing record places the new base on the old crossing
        // that the drain takes next
        if (!place_known && dut.state_r.drain && !dut.state_r.now_seen && dut.state_nxt.now_seen) begin
          place_known = 1'b1;
          place_first = dut.state_r.release_next;
          place_base  = dut.state_nxt.base_first;
          place_cycle = cycle;
        end

        // The record at the input stage may wait only while the old crossing
        // in its place has not been taken
        if (in_valid && !in_ready && place_known) begin
          drain_last_stall = cycle - place_cycle;
          if (after(dut.state_r.release_next, oq_time_t'(place_first + (input_head - place_base)))) begin
            drain_taken_stalls++;
          end
        end
      end
      if (in_valid && in_ready) begin
        input_head = in_record.crossing;
      end

      // Old time base in the stages at the restart. The input stage leaves
      // as late, and the insert and write stages are written during the
      // drain and leave sorted in their own base. The writes after them
      // during the drain are of the new base.
      if (mode == "restart_stalled") begin
        if (restart && dut.state_r.started) begin
          if (dut.state_r.in_valid && !dut.in_advance && dut.in_record.kind == REC_PACKET) begin
            expected[record_id(dut.in_record)].other_base = 1'b1;
            other_base_accepted++;
          end
          if (dut.state_r.insert_valid) begin
            expected[payload_id(dut.u_slots.insert_payload_r)].in_stage = 1'b1;
            stage_records++;
          end
          if (dut.state_r.write_valid) begin
            expected[payload_id(dut.u_slots.write_payload_r)].in_stage = 1'b1;
            stage_records++;
          end
          stage_writes_left = stage_records - int'(dut.write_advance);
        end else if (dut.write_advance && stage_writes_left > 0) begin
          stage_drain_writes += int'(dut.state_r.drain);
          stage_writes_left--;
        end else if (dut.write_advance && dut.state_r.drain) begin
          drain_new_writes++;
        end
      end
      if (mode == "full_rate" && generating && cycle > (WINDOW + 20) * CROSSING_CYCLES) begin
        full_rate_cycles++;
        full_rate_in += int'(in_valid && in_ready);
        full_rate_out += int'(out_valid && out_ready);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Fault injection into the store and the pools
  // ---------------------------------------------------------------------------

  task automatic flip_store(int address, int bit0, int bit1);
    int bank;
    int index;
    bank  = address >> INDEX_W;
    index = address & ((1 << INDEX_W) - 1);
    case (bank)
      0: begin
        dut.g_bank[0].u_ram.flip(index, bit0);
        if (bit1 >= 0) dut.g_bank[0].u_ram.flip(index, bit1);
      end
      1: begin
        dut.g_bank[1].u_ram.flip(index, bit0);
        if (bit1 >= 0) dut.g_bank[1].u_ram.flip(index, bit1);
      end
      2: begin
        dut.g_bank[2].u_ram.flip(index, bit0);
        if (bit1 >= 0) dut.g_bank[2].u_ram.flip(index, bit1);
      end
      default: begin
        dut.g_bank[3].u_ram.flip(index, bit0);
        if (bit1 >= 0) dut.g_bank[3].u_ram.flip(index, bit1);
      end
    endcase
  endtask

  // Flip bits in the oldest word of the first pool that holds one
  task automatic flip_pool(int bit0, int bit1, output bit done);
    done = 1'b0;
    if (dut.g_bank[0].u_pool.state_r.words > 1) begin
      int word;
      word = int'(dut.g_bank[0].u_pool.state_r.read_pointer);
      dut.g_bank[0].u_pool.u_ram.flip(word, bit0);
      if (bit1 >= 0) begin
        dut.g_bank[0].u_pool.u_ram.flip(word, bit1);
      end
      done = 1'b1;
    end
  endtask

  // Flip bits in the link of the newest packet of a crossing whose first list
  // holds at least two packets, so that the link is followed
  task automatic flip_link(int bit0, int bit1, output bit done);
    done = 1'b0;
    for (int offset = 2; offset < WINDOW / 2 && !done; offset++) begin
      logic [SLOT_DATA_W-1:0] slot;
      int                     slot_index;
      slot_index = int'(oq_time_t'(now - oq_time_t'(offset))) % WINDOW;
      slot       = dut.u_slots.slot_r[slot_index][SLOT_DATA_W-1:0];
      if (int'(slot[COUNT_W-1:0]) >= 4) begin
        int head0;
        head0 = int'(slot[SLOT_DATA_W-1-:ADDR_W]);
        flip_store(head0, STORE_W - 1 - bit0, (bit1 >= 0) ? STORE_W - 1 - bit1 : -1);
        done = 1'b1;
      end
    end
  endtask

  // ---------------------------------------------------------------------------
  // Bx resets
  // ---------------------------------------------------------------------------

  // Called at a falling edge. The next rising edge samples the restart with
  // the old time, and the new time base starts at a random crossing in the
  // cycle after it. The number steps by the bx resets that it stands for.
  task automatic bx_reset_next_edge(logic [1:0] step = 2'd1);
    restart_old_now.push_back(now);
    restart <= 1'b1;
    base    <= base + step;
    @(posedge clk);
    restart <= 1'b0;
    restart_first_now = oq_time_t'($urandom_range(0, 16383));
    restart_first_q.push_back(restart_first_now);
    now <= restart_first_now;
    time_base++;
  endtask

  task automatic bx_reset();
    @(negedge clk);
    bx_reset_next_edge();
  endtask

  // Input for a few crossings, then none in flight
  task automatic feed(int fed_crossings);
    repeat (5) @(posedge clk);
    generating <= 1'b1;
    repeat (fed_crossings * CROSSING_CYCLES) @(posedge clk);
    generating <= 1'b0;
    repeat (2) @(posedge clk);
    wait (!in_valid);
    @(posedge clk);
  endtask

  // Bx reset sampled in the cycle in which the drain ends, which is known
  // from the falling edge before it
  task automatic bx_reset_at_drain_end();
    @(negedge clk);
    while (dut.state_r.drain && !dut.drain_done) begin
      @(negedge clk);
    end
    if (dut.drain_done) begin
      restarts_aligned++;
    end else begin
      fail($sformatf("drain ended before bx reset %0d", time_base + 1));
    end
    bx_reset_next_edge();
  endtask

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------

  always @(posedge clk) begin
    if (cycle > (run_crossings + 3 * WINDOW + 400) * CROSSING_CYCLES) begin
      $display("TEST FAILED: watchdog at cycle %0d", cycle);
      $fatal(1, "tb_sorter: watchdog");
    end
  end

  initial begin
    int       start_now;
    int       fault_bits;
    bit       fault_done;
    int       missing;
    int       missing_hits;
    int       missing_late;
    oq_time_t final_now;

    if (!$value$plusargs("mode=%s", mode)) mode = "random";
    if (!$value$plusargs("restarts=%d", restart_count)) restart_count = 3;
    run_crossings = 3 * WINDOW;
    in_percent    = 60;
    out_percent   = 85;
    late_percent  = 2;
    gap_percent   = 1;
    stall_period  = 0;
    stall_length  = 0;
    max_age       = WINDOW - 1;
    strict_late   = 1'b1;
    trigger_mode  = 1'b0;
    fault_bits    = 0;

    case (mode)
      "random": begin
      end
      "trigger": begin
        trigger_mode = 1'b1;
        late_percent = 5;
      end
      "full_rate": begin
        in_percent   = 100;
        max_age      = 11;
        out_percent  = 100;
        late_percent = 0;
        gap_percent  = 0;
      end
      "backpressure": begin
        // Output stops for longer than the window, so the store fills and
        // slots of new crossings are still held
        in_percent   = 90;
        stall_period = (WINDOW + WINDOW / 2) * CROSSING_CYCLES;
        stall_length = (WINDOW + WINDOW / 4) * CROSSING_CYCLES;
        strict_late  = 1'b0;
        max_age      = WINDOW / 4;
      end
      "store_full", "restart_stalled": begin
        // Output stops for half a window while packets arrive every cycle,
        // so that the full store stalls the input (at the restart, in
        // restart_stalled)
        in_percent   = 100;
        stall_period = 2 * WINDOW * CROSSING_CYCLES;
        stall_length = WINDOW / 2 * CROSSING_CYCLES;
        strict_late  = 1'b0;
        max_age      = WINDOW / 2;
      end
      "link_single", "pool_single": begin
        fault_bits   = 1;
        late_percent = 0;
      end
      "link_double", "pool_double": begin
        fault_bits   = 2;
        late_percent = 0;
      end
      "restart", "restart_twice": begin
      end
      "restart_burst", "restart_burst_empty", "restart_drain_end": begin
        // A packet of the first new base still held at the input when the
        // next restart comes is passed on as late
        strict_late = 1'b0;
      end
      "restart_skip": begin
        // Packets of the skipped base and of the old one after the restart
        strict_late = 1'b0;
      end
      "restart_fed": begin
        // A packet of the second base still held at the input when the
        // next restart comes is passed on as late
        strict_late = 1'b0;
      end
      "upset_burst": begin
        late_percent = 0;
      end
      "drain_sparse": begin
        // A few packets spread thinly over the window
        in_percent   = 5;
        out_percent  = 100;
        late_percent = 0;
        gap_percent  = 0;
      end
      "drain_full": begin
        // Every crossing of the window holds several packets
        in_percent   = 80;
        out_percent  = 100;
        late_percent = 0;
        gap_percent  = 0;
      end
      "upset_saturate": begin
        late_percent = 0;
      end
      default: begin
        $fatal(1, "tb_sorter: unknown mode %s", mode);
      end
    endcase

    // Start near the top of the coarse time so that the window wraps
    start_now = 16384 - WINDOW / 2 - $urandom_range(0, 40);

    errors = 0;
    cycle = 0;
    next_id = 1;
    epoch = 0;
    time_base = 0;
    in_time_base = 0;
    in_other_base = 1'b0;
    other_base_offset = 0;
    other_base_sent = 0;
    other_base_accepted = 0;
    other_base_late = 0;
    base_skew = 0;
    base = '0;
    accepted = 0;
    delivered_sorted = 0;
    delivered_late = 0;
    delivered_gaps = 0;
    late_pulses = 0;
    upsets = 0;
    loss_events = 0;
    loss_packet_total = 0;
    loss_hit_total = 0;
    discard_gaps = 0;
    stall_seen = 0;
    stall_reported = 0;
    full_rate_in = 0;
    full_rate_out = 0;
    full_rate_cycles = 0;
    forward_while_reading = 0;
    held_cycles = 0;
    full_cycles = 0;
    in_group = 1'b0;
    have_sorted = 1'b0;
    released_seen = 1'b0;
    restart_flags = 0;
    restart_old_now.delete();
    restart_first_q.delete();
    in_drain = 1'b0;
    drain_cycles = 0;
    drain_stalls = 0;
    drain_accepted = 0;
    drain_held_start = 0;
    place_known = 1'b0;
    place_first = '0;
    place_base = '0;
    input_head = '0;
    place_cycle = 0;
    drain_taken_stalls = 0;
    drain_last_stall = -1;
    stage_records = 0;
    stage_sorted = 0;
    stage_drain_writes = 0;
    stage_writes_left = 0;
    drain_new_writes = 0;
    corrections_total = 0;
    generating = 1'b0;
    draining = 1'b0;
    hold_output = 1'b0;
    restarts_aligned = 0;
    now = oq_time_t'(start_now);
    now_valid = 1'b0;
    restart = 1'b0;

    rst_n = 1'b0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    repeat (3) @(posedge clk);
    now_valid  <= 1'b1;
    generating <= 1'b1;

    // Traffic, with a fault or a restart in the middle
    repeat (run_crossings * CROSSING_CYCLES / 2) @(posedge clk);

    if (fault_bits > 0) begin
      fault_done = 1'b0;
      while (!fault_done && cycle < run_crossings * CROSSING_CYCLES) begin
        @(negedge clk);
        if (mode == "link_single" || mode == "link_double") begin
          flip_link(3, (fault_bits == 2) ? 7 : -1, fault_done);
        end else begin
          flip_pool(5, (fault_bits == 2) ? 17 : -1, fault_done);
        end
      end
      if (!fault_done) begin
        fail("no place for the fault was found");
      end
    end

    // Eight corrections a cycle for at least two cycles, more than the port
    // passes. The forced value lasts until the sum is next evaluated.
    if (mode == "upset_burst") begin
      @(negedge clk);
      force dut.corrections = 4'd8;
      repeat (2) @(negedge clk);
      release dut.corrections;
    end

    // Fifteen corrections a cycle for twelve cycles fill the backlog past
    // its 63
    if (mode == "upset_saturate") begin
      @(negedge clk);
      force dut.corrections = 4'd15;
      repeat (12) @(negedge clk);
      release dut.corrections;
    end

    if (mode inside {"restart", "restart_twice", "restart_fed", "restart_skip", "drain_sparse",
                     "drain_full", "restart_stalled"}) begin
      if (mode == "restart_stalled") begin
        // Traffic goes on, and the restart is sampled while the write stage
        // waits for a free entry and the input stage and the input wait
        // behind it. It is kept off a time step, which would overwrite the
        // restarted time in the cycle after it.
        @(negedge clk);
        while (!(in_valid && !in_ready && dut.state_r.in_valid && dut.state_r.insert_valid
                 && dut.state_r.write_valid && !dut.write_advance)
               || (cycle % CROSSING_CYCLES == 0)) begin
          @(negedge clk);
        end
      end else begin
        generating <= 1'b0;
        repeat (20) @(posedge clk);
        wait (!in_valid);
        @(posedge clk);
      end
      drain_held_start = int'(dut.held_packets_r);
      in_drain <= 1'b1;
      bx_reset_next_edge((mode == "restart_skip") ? 2'd2 : 2'd1);

      // Two bx resets with no crossing record between them reach the sorter
      // as one restart whose number is two ahead. Packets of the skipped
      // base and of the old one then reach the input with crossings inside
      // the new window, and must leave as late in their own base.
      if (mode == "restart_skip") begin
        base_skew = 1;
        repeat (5) @(posedge clk);
        other_base_offset = 1;
        generating <= 1'b1;
        repeat (8 * CROSSING_CYCLES) @(posedge clk);
        other_base_offset = 2;
        repeat (8 * CROSSING_CYCLES) @(posedge clk);
        generating <= 1'b0;
        repeat (2) @(posedge clk);
        wait (!in_valid);
        other_base_offset = 0;
      end

      // Second restart while the first window drains, off a time step. With
      // input in between, the second base holds packets of its own.
      if (mode == "restart_fed") begin
        repeat (5) @(posedge clk);
        generating <= 1'b1;
        repeat (30 * CROSSING_CYCLES) @(posedge clk);
        generating <= 1'b0;
        repeat (20) @(posedge clk);
        wait (!in_valid);
        @(posedge clk);
      end
      if (mode inside {"restart_twice", "restart_fed"}) begin
        if (mode == "restart_twice") begin
          repeat (3 * CROSSING_CYCLES) @(posedge clk);
        end
        while (cycle % CROSSING_CYCLES == 0) @(posedge clk);
        bx_reset_next_edge();
      end
      repeat (5) @(posedge clk);
      generating <= 1'b1;
    end

    // Two or three bx resets within one drain. The first new time base takes
    // packets before the second reset, except in restart_burst_empty. In the
    // burst modes the output is held until every reset has been taken, and
    // in restart_drain_end each later reset falls in the cycle in which the
    // drain before it ends.
    if (mode inside {"restart_burst", "restart_burst_empty", "restart_drain_end"}) begin
      generating <= 1'b0;
      repeat (20) @(posedge clk);
      wait (!in_valid);
      @(posedge clk);
      bx_reset();
      if (mode != "restart_burst_empty") begin
        feed(4);
        if (!dut.state_r.drain || !dut.state_r.base_used) begin
          fail("the first new time base took no packet during the drain");
        end
      end
      if (mode == "restart_drain_end") begin
        bx_reset_at_drain_end();
        for (int k = 2; k < restart_count; k++) begin
          repeat (CROSSING_CYCLES) @(posedge clk);
          bx_reset_at_drain_end();
        end
      end else begin
        hold_output <= 1'b1;
        for (int k = 1; k < restart_count; k++) begin
          repeat (3 * CROSSING_CYCLES) @(posedge clk);
          bx_reset();
        end
        repeat (5 * CROSSING_CYCLES) @(posedge clk);
        if (restart_flags != 0 || !dut.state_r.drain) begin
          fail($sformatf("%0d restart flags with the output held", restart_flags));
        end
        hold_output <= 1'b0;
      end
      repeat (5) @(posedge clk);
      generating <= 1'b1;
    end

    repeat (run_crossings * CROSSING_CYCLES / 2) @(posedge clk);

    // Drain: no input, the window passes
    generating <= 1'b0;
    draining   <= 1'b1;
    repeat ((WINDOW + 20) * CROSSING_CYCLES) @(posedge clk);
    final_now    = now;

    // Every record once, or counted
    missing      = 0;
    missing_hits = 0;
    missing_late = 0;
    foreach (expected[id]) begin
      if (!expected[id].seen) begin
        if (expected[id].record.kind == REC_GAP) begin
          fail($sformatf("gap record %0d lost", id));
        end else if (trigger_mode && expected[id].accept_age > WINDOW) begin
          missing_late++;
        end else if (trigger_mode && expected[id].accept_age >= WINDOW - 2) begin
          missing_late++;
        end else begin
          missing++;
          missing_hits += int'(hit_count(expected[id].record.hitmap));
        end
      end
    end

    if (trigger_mode) begin
      if (missing_late != late_pulses) begin
        fail($sformatf("%0d late records missing, %0d counted", missing_late, late_pulses));
      end
    end else if (delivered_late != late_pulses) begin
      fail($sformatf("%0d late records delivered, %0d counted", delivered_late, late_pulses));
    end
    if (missing != loss_packet_total || missing_hits != loss_hit_total) begin
      fail($sformatf(
           "%0d packets (%0d hits) missing, %0d (%0d) counted lost",
           missing,
           missing_hits,
           loss_packet_total,
           loss_hit_total
           ));
    end
    if (loss_events != discard_gaps) begin
      fail($sformatf("%0d discards, %0d discard gap records", loss_events, discard_gaps));
    end
    if (released != oq_time_t'(final_now - oq_time_t'(WINDOW))
        && released != oq_time_t'(final_now - oq_time_t'(WINDOW + 1))) begin
      fail($sformatf("released-through stopped at %0d with now %0d", released, final_now));
    end
    if (stall_seen != stall_reported) begin
      fail($sformatf("%0d stall cycles seen, %0d reported", stall_seen, stall_reported));
    end
    if (accepted < 100 || in_group) begin
      fail("too little traffic, or a crossing left open");
    end

    // Scenario expectations
    case (mode)
      "full_rate": begin
        if (full_rate_in * 1000 < full_rate_cycles * 995 || full_rate_out * 1000 < full_rate_cycles * 995) begin
          fail($sformatf(
               "full rate: %0d in, %0d out in %0d cycles",
               full_rate_in,
               full_rate_out,
               full_rate_cycles
               ));
        end
        if (forward_while_reading == 0) begin
          fail("no back-to-back insert while the release was reading");
        end
      end
      "backpressure": begin
        if (held_cycles == 0) begin
          fail("the input was never held by an older crossing");
        end
      end
      "store_full": begin
        if (full_cycles == 0) begin
          fail("the store never filled");
        end
      end
      "link_single", "pool_single": begin
        if (upsets != 1 || loss_events != 0) begin
          fail($sformatf("single flip: %0d upsets, %0d discards", upsets, loss_events));
        end
      end
      "link_double", "pool_double": begin
        if (loss_events != 1 || loss_packet_total == 0) begin
          fail($sformatf("double flip: %0d discards of %0d packets", loss_events, loss_packet_total
               ));
        end
      end
      "restart", "restart_twice", "restart_fed", "restart_burst", "restart_burst_empty",
      "restart_drain_end": begin
        if (restart_flags != time_base) begin
          fail($sformatf("%0d restart flags after %0d restarts", restart_flags, time_base));
        end
        if (mode == "restart_drain_end" && restarts_aligned != restart_count - 1) begin
          fail($sformatf("%0d of %0d bx resets fell at the end of a drain", restarts_aligned,
                         restart_count - 1));
        end
      end
      "restart_skip": begin
        if (restart_flags != 1) begin
          fail($sformatf("%0d restart flags after one restart record", restart_flags));
        end
        if (other_base_accepted < 10 || other_base_late != other_base_accepted) begin
          fail($sformatf("%0d packets of other time bases accepted, %0d left as late",
                         other_base_accepted, other_base_late));
        end
      end
      "restart_stalled": begin
        if (restart_flags != 1 || upsets != 0 || loss_events != 0) begin
          fail($sformatf("%0d restart flags after one restart, %0d upsets, %0d discards",
                         restart_flags, upsets, loss_events));
        end
        if (stage_records != 2 || stage_drain_writes != stage_records
            || stage_sorted != stage_records) begin
          fail($sformatf("%0d old packets in the insert and write stages at the restart, %0d written during the drain, %0d sorted",
                         stage_records, stage_drain_writes, stage_sorted));
        end
        if (other_base_accepted == 0 || other_base_late != other_base_accepted) begin
          fail($sformatf("%0d old packets at the input after the restart, %0d left as late",
                         other_base_accepted, other_base_late));
        end
        // The slot check still applies to the new time base during the drain
        if (drain_new_writes == 0) begin
          fail("no packet of the new time base was written during the drain");
        end
      end
      "upset_burst": begin
        if (corrections_total < 16 || upsets != corrections_total || loss_events != 0) begin
          fail($sformatf("burst of %0d corrections: %0d upsets counted, %0d discards",
                         corrections_total, upsets, loss_events));
        end
      end
      "upset_saturate": begin
        if (upsets != upsets_expected || backlog_saturated == 0 || upsets >= corrections_total
            || loss_events != 0) begin
          fail($sformatf("%0d corrections: %0d upsets counted, %0d expected with %0d cycles saturated, %0d discards",
                         corrections_total, upsets, upsets_expected, backlog_saturated, loss_events));
        end
      end
      "drain_sparse", "drain_full": begin
        // The drain takes a slot per cycle and a packet per cycle, the two
        // overlapping, and the input of the new base keeps flowing meanwhile
        if (restart_flags != 1) begin
          fail($sformatf("%0d restart flags after one restart", restart_flags));
        end
        if (drain_cycles > WINDOW + drain_held_start + 40) begin
          fail($sformatf("drain of %0d packets took %0d cycles", drain_held_start, drain_cycles));
        end
        // A packet of the new base waits only until the drain takes the old
        // crossing in its place
        if (drain_accepted == 0 || !place_known || drain_taken_stalls != 0) begin
          fail($sformatf("input stalled %0d of %0d drain cycles, %0d of them after the place was taken, %0d accepted",
                         drain_stalls, drain_cycles, drain_taken_stalls, drain_accepted));
        end
        if (mode == "drain_full" && drain_held_start < 3 * WINDOW) begin
          fail($sformatf("only %0d packets held at the restart", drain_held_start));
        end
      end
      default: begin
        if (upsets != 0 || loss_events != 0) begin
          fail($sformatf("%0d upsets and %0d discards without a fault", upsets, loss_events));
        end
      end
    endcase

    $display("tb_sorter %s: window %0d, store %0d, %0d accepted, %0d sorted, %0d late, %0d gaps",
             mode, WINDOW, DEPTH, accepted, delivered_sorted, delivered_late, delivered_gaps);
    $display("tb_sorter %s: %0d stall cycles, %0d held, %0d store full, %0d upsets, %0d lost",
             mode, stall_reported, held_cycles, full_cycles, upsets, loss_packet_total);
    if (mode == "restart_stalled") begin
      $display("tb_sorter %s: %0d old packets in the stages at the restart written during the drain, %0d at the input left as late, %0d new written during the drain",
               mode, stage_drain_writes, other_base_late, drain_new_writes);
    end
    if (mode == "restart_skip") begin
      $display("tb_sorter %s: %0d packets of the skipped and the old time base left as late",
               mode, other_base_late);
    end
    if (mode inside {"restart", "drain_sparse", "drain_full"}) begin
      $display("tb_sorter %s: drain of %0d packets in %0d cycles, %0d accepted and %0d stalls meanwhile, the last %0d cycles after the first crossing record",
               mode, drain_held_start, drain_cycles, drain_accepted, drain_stalls, drain_last_stall);
    end
    if (mode == "full_rate") begin
      $display("tb_sorter full_rate: %0d in and %0d out in %0d cycles, %0d forwards during reads",
               full_rate_in, full_rate_out, full_rate_cycles, forward_while_reading);
    end
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED: %0d errors", errors);
      $fatal(1, "tb_sorter: failed");
    end
    $finish;
  end

endmodule

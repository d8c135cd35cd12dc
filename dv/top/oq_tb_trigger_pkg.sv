// =============================================================================
// oq_tb_trigger_pkg.sv : expected events and their scoreboard
// =============================================================================

package oq_tb_trigger_pkg;

  import oq_lane_pkg::*;
  import oq_tb_env_pkg::*;

  localparam int TRIGGERS_PENDING = 32;
  localparam int REFUSED_MAX      = 255;

  // How sure the model is that a trigger gives an event
  typedef enum int {
    TRIG_REQUIRED,
    TRIG_MAY_REFUSE,
    TRIG_MAY_SKIP,
    TRIG_FORBIDDEN
  } oq_trig_need_e;

  // ===========================================================================
  // One trigger seen at the fast-command decoder
  // ===========================================================================

  class oq_trig_expect;
    int            crossing;
    int            number;
    int            first;
    int            width;
    oq_trig_need_e need;
    bit            may_truncate;
    bit            got;
    bit            truncated;
    int            lane;
    int            refused_seen;
    int            index;
  endclass

  // ===========================================================================
  // Expected events and scoreboard
  // ===========================================================================

  class oq_trigger_board extends oq_event_sink;
    oq_tb_config  cfg;
    oq_ref_model  model;
    oq_scoreboard scoreboard;

    // Settings the test has written, and crossings in which they are not
    // yet sure to be in force
    bit trigger_mode;
    int latency;
    int window;
    int unsure_until;
    int truncate_through;

    // Triggers in the order they acted
    oq_trig_expect triggers[$];
    int            by_crossing[int];
    int            taken;
    int            newest_got;
    int            lane_last[int];

    // Events that hold each hit, by hit key
    bit     copies[longint][int];
    longint events_received;
    longint events_empty;
    longint events_truncated;
    longint packets_delivered;
    longint hits_in_events;
    bit     missing_hits[longint];
    longint missing_by_column[int];
    int     periphery_resets;
    int     periphery_reset_at;

    function new(oq_tb_config cfg, oq_ref_model model, oq_scoreboard scoreboard);
      this.cfg        = cfg;
      this.model      = model;
      this.scoreboard = scoreboard;
      scoreboard.event_sink = this;
      trigger_mode    = 0;
      latency         = 400;
      window          = 3;
      unsure_until    = NO_CROSSING;
      truncate_through = NO_CROSSING;
      taken           = 0;
      newest_got      = NO_CROSSING;
      periphery_resets = 0;
      periphery_reset_at = NO_CROSSING;
    endfunction

    function longint hit_key(oq_hit hit);
      return (longint'(hit.crossing) << 24) | longint'(hit.pixel);
    endfunction

    function void fail(string message);
      scoreboard.fail($sformatf("trigger: %s", message));
    endfunction

    // Register values in use, as the specification limits them
    function int latency_in_use(int value);
      return (value < 1) ? 1 : (value > 500) ? 500 : value;
    endfunction

    function int window_in_use(int value);
      return (value < 1) ? 1 : (value > 8) ? 8 : value;
    endfunction

    // Crossings already discarded as final under a lower latency do not come
    // back, so windows that reach them may be truncated
    function void raise_latency(int value);
      if (trigger_mode && value > latency) truncate_through = model.next_crossing - latency;
    endfunction

    // A register write takes many crossings, but its value only changes near
    // the end of the transfer. Triggers before that point get the old mode,
    // and those after it stay unsure until the settle time has passed.
    function void settle_change(int write_start, int change_from, bit old_mode, int settle);
      foreach (triggers[i]) begin
        if (triggers[i].crossing < write_start || triggers[i].crossing >= change_from) continue;
        if (triggers[i].need != TRIG_MAY_SKIP) continue;
        triggers[i].may_truncate = triggers[i].first <= truncate_through;
        if (old_mode) begin
          triggers[i].need = TRIG_REQUIRED;
        end else begin
          triggers[i].need = TRIG_FORBIDDEN;
          if (triggers[i].got) fail($sformatf("event for the trigger at crossing %0d in triggerless mode",
                                              triggers[i].crossing));
        end
      end

      // After a change to trigger mode the matcher holds only crossings after
      // the released-through one, which is at least a sort window old
      if (trigger_mode && !old_mode && model.next_crossing - cfg.sort_window > truncate_through) begin
        truncate_through = model.next_crossing - cfg.sort_window;
        foreach (triggers[i]) begin
          if (triggers[i].first <= truncate_through) triggers[i].may_truncate = 1;
        end
      end
      set_unsure(settle);
    endfunction

    // A change written from now on is sure to act once the write and the
    // register image have arrived, which the test bounds with its settle time
    function void set_unsure(int settle);
      unsure_until = model.next_crossing + settle;
    endfunction

    // -------------------------------------------------------------------------
    // Triggers
    // -------------------------------------------------------------------------

    // Takes the triggers the decoder model has seen since the last call
    function void update();
      oq_trig_expect entry;
      while (taken < model.trigger_crossings.size()) begin
        entry          = new();
        entry.crossing = model.trigger_crossings[taken];
        entry.number   = model.trigger_numbers[taken];
        entry.first    = entry.crossing - latency;
        entry.width    = window;
        entry.index    = triggers.size();
        entry.got      = 0;
        entry.may_truncate = entry.first <= truncate_through;
        if (entry.crossing <= unsure_until) begin
          entry.need         = TRIG_MAY_SKIP;
          entry.may_truncate = 1;
        end else if (!trigger_mode) begin
          entry.need = TRIG_FORBIDDEN;
        end else if (outstanding_now() >= TRIGGERS_PENDING) begin
          entry.need = TRIG_MAY_REFUSE;
        end else begin
          entry.need = TRIG_REQUIRED;
        end
        by_crossing[entry.crossing] = entry.index;
        triggers.push_back(entry);
        taken++;
      end
    endfunction

    // Events leave the matcher in trigger order, so a trigger older than the
    // newest event received is no longer pending there. This bounds the
    // pending count from above.
    function int outstanding_now();
      int count;
      count = 0;
      for (int i = triggers.size() - 1; i >= 0 && triggers[i].crossing > newest_got; i--) begin
        if (!triggers[i].got && triggers[i].need != TRIG_FORBIDDEN) count++;
      end
      return count;
    endfunction

    // A periphery reset drops every pending trigger, so those still owed an
    // event may give none, and those after it until recovery may too
    function void periphery_reset(int settle);
      periphery_resets++;
      periphery_reset_at = model.next_crossing;
      foreach (triggers[i]) begin
        if (!triggers[i].got) begin
          triggers[i].need         = TRIG_MAY_SKIP;
          triggers[i].may_truncate = 1;
        end
      end
      newest_got = model.next_crossing;
      set_unsure(settle);
      truncate_through = unsure_until;
    endfunction

    // -------------------------------------------------------------------------
    // Events
    // -------------------------------------------------------------------------

    function void take_event(oq_rx_crossing rx);
      int            crossing;
      int            index;
      int            refused;
      oq_trig_expect entry;
      string         where;

      events_received++;
      crossing = trigger_crossing_of(rx.epoch, rx.label);
      where = $sformatf("lane %0d event %0d (epoch %0d label %0d)", rx.lane,
                        rx.event_number, rx.epoch, rx.label);
      if (crossing == NO_CROSSING || !by_crossing.exists(crossing)) begin
        fail($sformatf("%s: no trigger acted at that crossing", where));
        return;
      end
      index = by_crossing[crossing];
      entry = triggers[index];
      if (entry.got) begin
        fail($sformatf("%s: second event for the trigger at crossing %0d", where, crossing));
        return;
      end
      if (entry.need == TRIG_FORBIDDEN) fail($sformatf("%s: event for a trigger in triggerless mode", where));
      entry.got       = 1;
      entry.lane      = rx.lane;
      entry.truncated = rx.truncated;
      if (crossing > newest_got) newest_got = crossing;
      if (rx.event_number != entry.number % (1 << 16)) begin
        fail($sformatf("%s: event number %0d, expected %0d", where, rx.event_number,
                       entry.number));
      end
      if (rx.truncated) events_truncated++;
      if (rx.truncated && !entry.may_truncate) begin
        fail($sformatf("%s: marked truncated", where));
      end

      // Events leave in trigger order, and each lane keeps that order
      if (lane_last.exists(rx.lane) && lane_last[rx.lane] >= crossing) begin
        fail($sformatf("%s: after the event of crossing %0d on the same lane", where,
                       lane_last[rx.lane]));
      end
      lane_last[rx.lane] = crossing;

      // Refused triggers since the previous event that arrived; triggers
      // that may have been refused count only when they gave no event
      refused = 0;
      for (int i = index - 1; i >= 0 && !triggers[i].got; i--) begin
        if (triggers[i].need == TRIG_MAY_REFUSE) refused++;
      end
      entry.refused_seen = rx.refused;
      if (rx.refused != ((refused > REFUSED_MAX) ? REFUSED_MAX : refused)
          && !(refused == 0 && unsure_before(index))) begin
        fail($sformatf("%s: %0d refused triggers reported, expected %0d", where, rx.refused,
                       refused));
      end

      foreach (rx.packets[i]) take_packet(entry, rx.packets[i], where);
      if (rx.packets.size() == 0) events_empty++;
    endfunction

    // A label repeats after 2^14 crossings, and an event can leave well
    // within a sort window of its trigger, so the newest trigger with that
    // epoch and label that still owes an event is taken
    function int trigger_crossing_of(int epoch, int label);
      int key;
      int candidates[$];
      key = epoch * LABEL_MOD + label;
      if (!model.crossings_of_key.exists(key)) return NO_CROSSING;
      candidates = model.crossings_of_key[key];
      for (int i = candidates.size() - 1; i >= 0; i--) begin
        if (by_crossing.exists(candidates[i]) && !triggers[by_crossing[candidates[i]]].got) begin
          return candidates[i];
        end
      end
      return candidates[candidates.size() - 1];
    endfunction

    function bit unsure_before(int index);
      for (int i = index - 1; i >= 0 && !triggers[i].got; i--) begin
        if (triggers[i].need == TRIG_MAY_SKIP) return 1;
      end
      return 0;
    endfunction

    function void take_packet(oq_trig_expect entry, oq_rx_packet packet, string where);
      int      offset;
      int      crossing;
      int      sp;
      int      pixel;
      int      row;
      int      col;
      int      tot_index;
      longint  key;
      oq_hit   hit;
      oq_group group;

      packets_delivered++;
      scoreboard.count_packet(packet);
      offset = packet.offset;
      if (offset < 0 || offset >= entry.width) begin
        fail($sformatf("%s: offset %0d beyond the window of %0d", where, offset, entry.width));
        return;
      end
      crossing = entry.first + offset;
      where = $sformatf("%s offset %0d (crossing %0d) column %0d station %0d", where, offset,
                        crossing, packet.column, packet.station);
      if (!scoreboard.packet_fits(packet, $sformatf("trigger: %s", where))) return;
      sp  = packet.station * cfg.n_sp_cols + packet.column;
      key = model.group_key(sp, crossing);
      if (!model.groups.exists(key)) begin
        fail($sformatf("%s: no hit in this super-pixel and crossing", where));
        return;
      end
      group     = model.groups[key];
      tot_index = 0;
      for (int p = 0; p < cfg.sp_pixels; p++) begin
        if (!packet.hitmap[p]) continue;
        row   = packet.station * 4 + p / cfg.sp_cols;
        col   = packet.column * cfg.sp_cols + p % cfg.sp_cols;
        pixel = cfg.pixel_index(row, col);
        hit   = model.find_hit(pixel, crossing);
        if (hit == null) begin
          fail($sformatf("%s: pixel (row %0d, col %0d) was not hit", where, row, col));
        end else if (copies.exists(hit_key(hit)) && copies[hit_key(hit)].exists(entry.index)) begin
          fail($sformatf("%s: pixel (row %0d, col %0d) twice in one event", where, row, col));
        end else begin
          copies[hit_key(hit)][entry.index] = 1;
          hits_in_events++;
          if (!model.tot_known(hit)) begin
            fail($sformatf("%s: pixel (row %0d, col %0d) sent before its ToT ended", where, row, col));
          end else if (hit.tot != packet.tot[tot_index]) begin
            fail($sformatf("%s: pixel (row %0d, col %0d) ToT %0d, expected %0d", where, row, col,
                           packet.tot[tot_index], hit.tot));
          end
          scoreboard.check_fine(hit, packet, tot_index, $sformatf("trigger: %s", where));
        end
        tot_index++;
      end
    endfunction

    // -------------------------------------------------------------------------
    // Final accounting
    // -------------------------------------------------------------------------

    // Every required trigger gave an event, and every hit of a window is in
    // each event of that window unless the event is truncated or a busy rule
    // explains the loss. Returns the number of unexplained misses.
    function longint account(int due, ref longint window_hits, ref longint delivered,
                             ref longint missing_at_risk, ref longint missing_sure,
                             ref longint required_missing);
      oq_trig_expect entry;
      oq_hit         hit;
      longint        key;
      int            printed;

      missing_hits.delete();
      missing_by_column.delete();
      for (int c = 0; c < cfg.n_sp_cols; c++) missing_by_column[c] = 0;
      window_hits      = 0;
      delivered        = 0;
      missing_at_risk  = 0;
      missing_sure     = 0;
      required_missing = 0;
      printed          = 0;
      foreach (triggers[i]) begin
        entry = triggers[i];
        if (entry.crossing > due) continue;
        if (!entry.got) begin
          if (entry.need == TRIG_REQUIRED) begin
            required_missing++;
            if (printed < 10) begin
              printed++;
              fail($sformatf("no event for the trigger at crossing %0d (event %0d)", entry.crossing,
                             entry.number));
            end
          end
          continue;
        end
        for (int k = 0; k < entry.width; k++) begin
          for (int sp = 0; sp < cfg.n_sp_cols * cfg.n_stations; sp++) begin
            key = model.group_key(sp, entry.first + k);
            if (!model.groups.exists(key)) continue;
            foreach (model.groups[key].members[m]) begin
              hit = model.groups[key].members[m];
              window_hits++;
              if (copies.exists(hit_key(hit)) && copies[hit_key(hit)].exists(entry.index)) begin
                delivered++;
              end else if (hit.at_risk) begin
                missing_at_risk++;
              end else if (!entry.truncated) begin
                missing_sure++;
                if (!missing_hits.exists(hit_key(hit))) begin
                  missing_hits[hit_key(hit)] = 1;
                  missing_by_column[hit.column]++;
                end
                if (printed < 10) begin
                  printed++;
                  $display("trigger: event of the trigger at crossing %0d lacks %s", entry.crossing,
                           hit.sprint(cfg));
                end
              end
            end
          end
        end
      end
      return missing_sure + required_missing;
    endfunction

    // Missing copies that account() excuses by a busy rule or a reset, in
    // events that are not truncated, and the distinct hits behind them. Such
    // a hit must be in no event and no crossing, because a copy anywhere
    // shows that it was not lost.
    function void excused_hits(int due, ref longint excused_copies, ref longint excused_distinct,
                               ref longint excused_by_busy, ref longint seen_elsewhere);
      oq_trig_expect entry;
      oq_hit         hit;
      longint        key;
      bit            counted[longint];
      bit            reported[longint];

      excused_copies   = 0;
      excused_distinct = 0;
      excused_by_busy  = 0;
      seen_elsewhere   = 0;
      foreach (triggers[i]) begin
        entry = triggers[i];
        if (entry.crossing > due || !entry.got || entry.truncated) continue;
        for (int k = 0; k < entry.width; k++) begin
          for (int sp = 0; sp < cfg.n_sp_cols * cfg.n_stations; sp++) begin
            key = model.group_key(sp, entry.first + k);
            if (!model.groups.exists(key)) continue;
            foreach (model.groups[key].members[m]) begin
              hit = model.groups[key].members[m];
              if (!hit.at_risk) continue;
              if (copies.exists(hit_key(hit)) && copies[hit_key(hit)].exists(entry.index)) continue;
              excused_copies++;
              if (hit.delivered || copies.exists(hit_key(hit))) begin
                if (!reported.exists(hit_key(hit))) begin
                  reported[hit_key(hit)] = 1;
                  seen_elsewhere++;
                  fail($sformatf("event of the trigger at crossing %0d lacks %s, which another event or crossing holds",
                                 entry.crossing, hit.sprint(cfg)));
                end
              end else if (!counted.exists(hit_key(hit))) begin
                counted[hit_key(hit)] = 1;
                excused_distinct++;
                if (hit.busy_risk) excused_by_busy++;
                if (excused_distinct <= 5)
                  $display("trigger: event of the trigger at crossing %0d lacks %s, which no event holds%s",
                           entry.crossing, hit.sprint(cfg), hit.busy_risk ? "" : ", excused by a reset alone");
              end

              // The periphery reset drops the records it holds without a
              // count, so an event after it whose window reaches them must
              // be marked truncated
              if (!hit.busy_risk && hit.crossing <= periphery_reset_at && entry.crossing > periphery_reset_at)
                fail($sformatf("event of the trigger at crossing %0d lacks %s, from before the periphery reset at crossing %0d, and is not marked truncated",
                               entry.crossing, hit.sprint(cfg), periphery_reset_at));
            end
          end
        end
      end
    endfunction

    // Hits up to due with a busy cause that reached no event and no crossing,
    // which bounds the pixel losses from above
    function longint risky_undelivered(int due);
      longint count;
      count = 0;
      foreach (model.hits[i]) begin
        if (model.hits[i].crossing > due || !model.hits[i].at_risk || model.hits[i].delivered) continue;
        if (!copies.exists(hit_key(model.hits[i]))) count++;
      end
      return count;
    endfunction

    function void print_needs(string what);
      int total[oq_trig_need_e];
      int got[oq_trig_need_e];
      foreach (triggers[i]) begin
        if (!total.exists(triggers[i].need)) begin
          total[triggers[i].need] = 0;
          got[triggers[i].need]   = 0;
        end
        total[triggers[i].need]++;
        if (triggers[i].got) got[triggers[i].need]++;
      end
      foreach (total[need]) begin
        $display("%s: %0d triggers %s, %0d gave an event", what, total[need],
                 (need == TRIG_REQUIRED) ? "owed an event" :
                 (need == TRIG_MAY_REFUSE) ? "with 32 or more outstanding" :
                 (need == TRIG_MAY_SKIP) ? "during a change or a recovery" : "in triggerless mode",
                 got[need]);
      end
    endfunction

    // Missing hits of windows beyond what the gap crossings of each column
    // report lost at its end of column
    function longint missing_beyond_gaps();
      longint beyond;
      longint reported;
      beyond = 0;
      foreach (missing_by_column[c]) begin
        reported = scoreboard.gap_hits.exists(c) ? scoreboard.gap_hits[c] : 0;
        if (missing_by_column[c] > reported) beyond += missing_by_column[c] - reported;
      end
      return beyond;
    endfunction

    // Hits delivered in an event but in no window cannot occur, because each
    // delivered hit is looked up in its event's window; this counts the hits
    // in no window of an event that arrived, for the printout
    function longint hits_outside(int due);
      longint outside;
      bit     in_window;
      outside = 0;
      foreach (model.hits[i]) begin
        if (model.hits[i].crossing > due) continue;
        in_window = 0;
        foreach (triggers[t]) begin
          if (model.hits[i].crossing >= triggers[t].first
              && model.hits[i].crossing < triggers[t].first + triggers[t].width) begin
            in_window = 1;
            break;
          end
        end
        if (!in_window) outside++;
      end
      return outside;
    endfunction
  endclass

endpackage

// =============================================================================
// trigger_model_pkg.sv : reference model of the trigger matcher
// =============================================================================

package trigger_model_pkg;
  import oq_pkg::*;

  localparam int TIME_MOD = 1 << TIME_W;
  localparam int ID_W     = 24;

  // Records carry their id in the low raw bits of the hit data, and gap
  // records this bit as well, so that the testbench can tell them from
  // packets with the same id
  localparam int GAP_MARK_BIT = 40;

  typedef logic [HIT_DATA_W-1:0] hit_bits_t;

  function automatic int record_id(oq_record_t rec);
    hit_bits_t bits;
    bits = hit_bits_t'(rec.hit_data);
    return int'(bits[ID_W-1:0]);
  endfunction

  // Random ToT and fine time in every entry, with the id and the gap mark
  function automatic oq_hit_data_t tagged_hit_data(int id, bit gap);
    hit_bits_t bits;
    for (int i = 0; i < HIT_DATA_W; i += 32) begin
      bits[i+:32] = $urandom;
    end
    bits[ID_W-1:0]     = ID_W'(id);
    bits[GAP_MARK_BIT] = gap;
    return oq_hit_data_t'(bits);
  endfunction

  // ===========================================================================
  // Expected event
  // ===========================================================================

  class trig_event;
    int        seq;
    int        trigger_n;
    oq_time_t  trigger_time;
    oq_label_t label;
    int        event_number;
    int        first_n;
    int        width;
    int        refused;
    bit        may_truncate;
    bit        must_truncate;
  endclass

  // ===========================================================================
  // Model and checker
  // ===========================================================================

  // Crossings are counted from the start of the run as n, which never wraps,
  // and the design sees them as (start + n) mod 2^14.
  class trigger_model;
    string name;
    int    errors;
    int    error_prints;

    // Settings in force
    bit trigger_mode;
    int latency;
    int window;
    int start_time;

    // Input seen by the design
    int         now_n;
    oq_record_t records[int][$];
    oq_record_t gaps[$];
    int         gap_starts[$];
    int         starts;
    oq_sorted_t passed[$];
    int         released_n;

    // Triggers
    trig_event events[$];
    trig_event all_events[$];
    int        accepted;
    int        refused_total;
    int        refused_unreported;
    int        ended;
    bit        pending_full_seen;

    // Output being checked
    bit         in_event;
    trig_event  current;
    bit         head_truncated;
    oq_event_head_t head_seen;
    int         last_offset;
    bit         offset_open;
    int         delivered[int];
    oq_record_t delivered_records[$];
    int         delivered_offsets[$];
    bit         record_seen[int];

    // Results
    bit truncation_allowed;
    int truncate_through_n;
    int first_n;
    bit first_due;
    int events_out;
    int events_empty;
    int events_truncated;
    int events_before_first;
    int records_out;
    int copies_out;
    int gaps_out;
    int max_pending;

    // Counter outputs of the design
    int count_accepted;
    int count_refused;
    int count_truncated;
    int count_unmatched[int];
    int count_truncated_packets;

    function new(string name);
      this.name = name;
      errors    = 0;
      error_prints = 0;
      clear();
    endfunction

    function void clear();
      records.delete();
      gaps.delete();
      passed.delete();
      events.delete();
      all_events.delete();
      restart_n.delete();
      in_event           = 0;
      accepted           = 0;
      refused_total      = 0;
      refused_unreported = 0;
      ended              = 0;
      released_n         = -1000000;
      now_n              = -1;
      pending_full_seen  = 0;
      truncate_through_n = -1000000;
      first_n            = -1000000;
      first_due          = 1;
    endfunction

    // A raised latency cannot bring back crossings already discarded as
    // final, so windows reaching them may be truncated
    function void set_latency(int value);
      if (value > latency) truncate_through_n = now_n - latency;
      latency = value;
    endfunction

    // A periphery reset: nothing held is counted, and nothing is pending
    function void periphery_reset();
      records.delete();
      gaps.delete();
      gap_starts.delete();
      passed.delete();
      events.delete();
      in_event           = 0;
      ended              = accepted;
      refused_unreported = 0;
      first_due          = 1;
    endfunction

    function void fail(string message);
      errors++;
      if (error_prints < 40) begin
        error_prints++;
        $error("%s: %s", name, message);
      end
    endfunction

    // -------------------------------------------------------------------------
    // Time
    // -------------------------------------------------------------------------

    int restart_n[$];

    function oq_time_t time_of(int n);
      for (int i = restart_n.size() - 1; i >= 0; i--) begin
        if (n >= restart_n[i]) return oq_time_t'((n - restart_n[i]) % TIME_MOD);
      end
      return oq_time_t'((start_time + n) % TIME_MOD);
    endfunction

    // Crossing count of a 14-bit time at or before reference n
    function int n_of(oq_time_t value, int reference);
      return reference - int'(oq_time_t'(time_of(reference) - value));
    endfunction

    function int pending();
      return accepted - ended;
    endfunction

    // -------------------------------------------------------------------------
    // Inputs
    // -------------------------------------------------------------------------

    // One crossing record. Returns 1 when a trigger is accepted.
    function bit take_crossing(int n, bit trigger, oq_label_t label, int event_number);
      trig_event entry;
      now_n = n;

      // Windows that start before the first crossing record after a reset
      // lost records to it
      if (first_due) begin
        first_n   = n;
        first_due = 0;
      end
      if (!trigger_mode || !trigger) return 0;
      if (pending() >= TRIG_PENDING) begin
        refused_total++;
        refused_unreported++;
        pending_full_seen = 1;
        return 0;
      end
      entry               = new();
      entry.seq           = accepted;
      entry.trigger_n     = n;
      entry.trigger_time  = time_of(n);
      entry.label         = label;
      entry.event_number  = event_number;
      entry.first_n       = n - latency;
      entry.width         = window;
      entry.refused       = (refused_unreported > 255) ? 255 : refused_unreported;
      entry.must_truncate = entry.first_n < first_n;
      entry.may_truncate  = entry.first_n <= truncate_through_n || entry.must_truncate;
      refused_unreported  = 0;
      events.push_back(entry);
      all_events.push_back(entry);
      accepted++;
      if (pending() > max_pending) max_pending = pending();
      return 1;
    endfunction

    function void take_input(oq_sorted_t item, int n);
      passed.push_back(item);
      if (item.record.kind == REC_GAP) begin
        gaps.push_back(item.record);
        gap_starts.push_back(starts);
      end else if (!item.late) begin
        records[n].push_back(item.record);
      end
    endfunction

    function void take_released(int n);
      released_n = n;
    endfunction

    // -------------------------------------------------------------------------
    // Triggerless output: the input stream, unchanged and in order
    // -------------------------------------------------------------------------

    function void take_passed(oq_out_t item);
      oq_sorted_t expected;
      if (item.kind != OUT_RECORD) begin
        fail($sformatf("item of kind %0d in triggerless mode", item.kind));
        return;
      end
      if (item.offset != '0 || item.head != '0) fail("triggerless record with offset or head set");
      if (passed.size() == 0) begin
        fail($sformatf("record %0d of crossing %0d was never sent", record_id(item.sorted.record),
                       item.sorted.record.crossing));
        return;
      end
      expected = passed.pop_front();
      if (item.sorted.record.kind == REC_GAP) gaps_out++;
      if (expected.record.kind == REC_GAP) begin
        void'(gaps.pop_front());
        void'(gap_starts.pop_front());
      end
      if (item.sorted !== expected) begin
        fail($sformatf("passed record %0d (crossing %0d), expected record %0d (crossing %0d)",
                       record_id(item.sorted.record), item.sorted.record.crossing,
                       record_id(expected.record), expected.record.crossing));
      end
      records_out++;
    endfunction

    // -------------------------------------------------------------------------
    // Trigger-mode output
    // -------------------------------------------------------------------------

    function void take_event_item(oq_out_t item);
      case (item.kind)
        OUT_EVENT_START: begin
          if (item.sorted != '0 || item.offset != '0) fail("event start with record fields set");
          start_event(item.head);
        end
        OUT_EVENT_END: begin
          if (item.sorted != '0 || item.offset != '0) fail("event end with record fields set");
          if (in_event && !same_event(item.head)) fail("event end with another event's head");
          end_event();
        end
        OUT_RECORD: begin
          if (in_event) event_record(item);
          else outside_record(item);
        end
        default: fail($sformatf("item of unknown kind %0d", item.kind));
      endcase
    endfunction

    function void outside_record(oq_out_t item);
      if (item.offset != '0 || item.head != '0) fail("record outside an event with offset or head set");
      if (item.sorted.record.kind != REC_GAP) begin
        fail($sformatf("packet record %0d of crossing %0d outside an event",
                       record_id(item.sorted.record), item.sorted.record.crossing));
        return;
      end
      if (gaps.size() == 0) begin
        fail("gap record that was never sent");
        return;
      end
      if (item.sorted.record !== gaps[0]) fail("gap record changed or out of order");
      if (starts - gap_starts[0] > 1) begin
        fail($sformatf("gap record %0d waited for %0d event starts", record_id(gaps[0]),
                       starts - gap_starts[0]));
      end
      void'(gaps.pop_front());
      void'(gap_starts.pop_front());
      gaps_out++;
    endfunction

    function void start_event(oq_event_head_t head);
      starts++;
      if (in_event) fail("event start inside an event");
      if (events.size() == 0) begin
        fail($sformatf("event %0d of trigger crossing %0d was not expected", head.event_number,
                       head.trigger_crossing));
        in_event = 0;
        return;
      end
      current = events.pop_front();
      in_event = 1;
      head_truncated = head.truncated;
      last_offset = -1;
      offset_open = 0;
      delivered.delete();
      delivered_records.delete();
      delivered_offsets.delete();
      if (head.trigger_crossing != current.trigger_time || head.label != current.label
          || int'(head.event_number) != current.event_number) begin
        fail($sformatf("event start {number %0d, crossing %0d, label %0d}, expected {%0d, %0d, %0d}",
                       head.event_number, head.trigger_crossing, head.label,
                       current.event_number, current.trigger_time, current.label));
      end

      if (int'(head.refused) != current.refused) begin
        fail($sformatf("event %0d reports %0d refused triggers, expected %0d",
                       current.event_number, head.refused, current.refused));
      end
      head_seen = head;
    endfunction

    function bit same_event(oq_event_head_t head);
      return head.event_number == head_seen.event_number
             && head.trigger_crossing == head_seen.trigger_crossing
             && head.label == head_seen.label;
    endfunction

    function void event_record(oq_out_t item);
      int offset;
      int n;
      int id;
      offset = int'(item.offset);
      id     = record_id(item.sorted.record);
      if (item.sorted.record.kind == REC_GAP) begin
        fail("gap record inside an event");
        return;
      end
      if (!same_event(item.head)) fail($sformatf("event %0d: record with another event's head",
                                                 current.event_number));
      if (item.sorted.crossing_end || item.sorted.late) begin
        fail($sformatf("event %0d: record with crossing end or late set", current.event_number));
      end
      if (offset >= current.width) begin
        fail($sformatf("event %0d: offset %0d beyond window %0d", current.event_number, offset,
                       current.width));
        return;
      end
      if (offset < last_offset) begin
        fail($sformatf("event %0d: offset %0d after offset %0d", current.event_number, offset,
                       last_offset));
      end
      if ((offset != last_offset) != item.sorted.crossing_start) begin
        fail($sformatf("event %0d: crossing start mark %0b on offset %0d after offset %0d",
                       current.event_number, item.sorted.crossing_start, offset, last_offset));
      end
      last_offset = offset;
      n = current.first_n + offset;
      if (item.sorted.record.crossing != time_of(n)) begin
        fail($sformatf("event %0d: record %0d of crossing %0d at offset %0d, expected crossing %0d",
                       current.event_number, id, item.sorted.record.crossing, offset, time_of(n)));
      end
      if (delivered.exists(id)) begin
        fail($sformatf("event %0d: record %0d twice", current.event_number, id));
      end
      delivered[id] = offset;
      delivered_records.push_back(item.sorted.record);
      delivered_offsets.push_back(offset);
      copies_out++;
      if (!record_seen.exists(id)) begin
        record_seen[id] = 1;
        records_out++;
      end
    endfunction

    // By the end of an event every crossing of its window has been released,
    // so the expected records are all known here.
    // A bx reset drops every pending trigger whose event has not started
    function void restart();
      int dropped;
      dropped = events.size();
      events.delete();
      ended              += dropped;
      refused_total      += dropped;
      refused_unreported += dropped;
    endfunction

    function void end_event();
      int         n;
      int         expected_count;
      int         missing;
      oq_record_t rec;
      if (!in_event) begin
        fail("event end outside an event");
        return;
      end
      in_event = 0;
      ended++;
      events_out++;
      if (head_truncated) events_truncated++;
      if (head_truncated && !truncation_allowed && !current.may_truncate) begin
        fail($sformatf("event %0d (trigger crossing %0d, window from %0d) marked truncated",
                       current.event_number, current.trigger_time, time_of(current.first_n)));
      end
      if (!head_truncated && current.must_truncate) begin
        fail($sformatf("event %0d (trigger crossing %0d, window from %0d) not marked truncated, though its window starts before the first crossing record %0d after the reset",
                       current.event_number, current.trigger_time, time_of(current.first_n),
                       time_of(first_n)));
      end
      if (current.must_truncate) events_before_first++;

      expected_count = 0;
      missing        = 0;
      for (int k = 0; k < current.width; k++) begin
        n = current.first_n + k;
        if (!records.exists(n)) continue;
        for (int i = 0; i < records[n].size(); i++) begin
          rec = records[n][i];
          expected_count++;
          if (!delivered.exists(record_id(rec))) begin
            missing++;
            if (!head_truncated) begin
              fail($sformatf("event %0d (trigger crossing %0d): record %0d of crossing %0d missing",
                             current.event_number, current.trigger_time, record_id(rec),
                             rec.crossing));
            end
          end else begin
            if (delivered[record_id(rec)] != k) begin
              fail($sformatf("event %0d: record %0d at offset %0d, expected %0d",
                             current.event_number, record_id(rec), delivered[record_id(rec)], k));
            end
            delivered.delete(record_id(rec));
          end
        end
      end
      foreach (delivered[id]) begin
        fail($sformatf("event %0d (trigger crossing %0d): record %0d at offset %0d is not in its window",
                       current.event_number, current.trigger_time, id, delivered[id]));
      end
      foreach (delivered_records[i]) begin
        if (!original_record(delivered_records[i], current.first_n + delivered_offsets[i])) begin
          fail($sformatf("event %0d: record %0d changed on its way", current.event_number,
                         record_id(delivered_records[i])));
        end
      end
      if (expected_count == 0) events_empty++;
    endfunction

    function bit original_record(oq_record_t rec, int n);
      if (!records.exists(n)) return 1;
      for (int i = 0; i < records[n].size(); i++) begin
        if (record_id(records[n][i]) == record_id(rec)) return records[n][i] === rec;
      end
      return 1;
    endfunction

    // -------------------------------------------------------------------------
    // Final accounting
    // -------------------------------------------------------------------------

    // Packets of final crossings that no event sent, split into those in a
    // window of an accepted trigger and the others
    function void unsent_expected(int last_final_n, ref int in_window, ref int outside);
      bit covered;
      in_window = 0;
      outside   = 0;
      foreach (records[n]) begin
        if (n > last_final_n) continue;
        covered = 0;
        foreach (all_events[i]) begin
          if (n >= all_events[i].first_n && n < all_events[i].first_n + all_events[i].width) begin
            covered = 1;
            break;
          end
        end
        for (int i = 0; i < records[n].size(); i++) begin
          if (record_seen.exists(record_id(records[n][i]))) continue;
          if (covered) in_window++;
          else outside++;
        end
      end
    endfunction

    // Packets that no event sent at the first crossing of a window of the
    // largest latency, and in no other accepted window
    function int unsent_at_latency_max_start(int last_final_n);
      int count;
      bit at_start;
      bit elsewhere;
      count = 0;
      foreach (records[n]) begin
        if (n > last_final_n) continue;
        at_start  = 0;
        elsewhere = 0;
        foreach (all_events[i]) begin
          if (n < all_events[i].first_n || n >= all_events[i].first_n + all_events[i].width) continue;
          if (n == all_events[i].first_n && all_events[i].trigger_n - n == TRIG_LATENCY_MAX) at_start = 1;
          else elsewhere = 1;
        end
        if (!at_start || elsewhere) continue;
        for (int i = 0; i < records[n].size(); i++) begin
          if (!record_seen.exists(record_id(records[n][i]))) count++;
        end
      end
      return count;
    endfunction

    // Packets of final crossings in no accepted window, per column
    function void unmatched_expected(int last_final_n, ref int by_column[int], ref int total);
      bit covered;
      by_column.delete();
      total = 0;
      foreach (records[n]) begin
        if (n > last_final_n) continue;
        covered = 0;
        foreach (all_events[i]) begin
          if (n >= all_events[i].first_n && n < all_events[i].first_n + all_events[i].width) begin
            covered = 1;
            break;
          end
        end
        if (covered) continue;
        for (int i = 0; i < records[n].size(); i++) begin
          if (!by_column.exists(int'(records[n][i].column))) by_column[int'(records[n][i].column)] = 0;
          by_column[int'(records[n][i].column)]++;
          total++;
        end
      end
    endfunction

  endclass

endpackage

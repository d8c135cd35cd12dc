// =============================================================================
// tb_lane_rx.sv : lane receiver and merge self-test
// =============================================================================

module tb_lane_rx;

  import oq_lane_pkg::*;

  localparam int HITMAP_BITS = 16;
  localparam int LANES       = 2;
  localparam int CROSSINGS   = 400;
  localparam int WATCHDOG    = 400000;

  // ---------------------------------------------------------------------------
  // Behavioral transmitter
  // ---------------------------------------------------------------------------

  class lane_tx;
    bit      stream[$];
    bit [57:0] history;
    int      nibbles[$];
    int      tx_epoch;
    int      tx_label;
    bit      tx_valid;

    function void put_block(bit control, bit [63:0] payload);
      bit scrambled;
      stream.push_back(control ? 1'b1 : 1'b0);
      stream.push_back(control ? 1'b0 : 1'b1);
      for (int i = 0; i < 64; i++) begin
        scrambled = payload[i] ^ history[38] ^ history[57];
        history   = {history[56:0], scrambled};
        stream.push_back(scrambled);
      end
    endfunction

    function void idle();
      bit [63:0] payload;
      payload        = '0;
      payload[7:0]   = 8'h1E;
      payload[11:8]  = {tx_valid, 1'b0, 2'(tx_epoch)};
      for (int i = 0; i < 4; i++) payload[12+4*i+:4] = 4'(tx_label >> (12 - 4 * i));
      put_block(1'b1, payload);
    endfunction

    function void put_nibbles_field(int value, int count);
      for (int i = count - 1; i >= 0; i--) nibbles.push_back((value >> (4 * i)) & 15);
    endfunction

    // ToT and fine-time sums of the packets queued since they were cleared
    int tot_sum;
    int fine_sum;

    // Queues a packet token with a random hitmap, as PACKET_FT with a fine
    // time after each ToT when asked, and returns its hits
    function int packet(int column, int station, bit fine = 1'b0);
      bit [15:0] hitmap;
      int        value;
      hitmap = 16'($urandom_range(1, 65535));
      nibbles.push_back(fine ? 4 : 1);
      put_nibbles_field(column, 2);
      put_nibbles_field(station, 2);
      put_nibbles_field(hitmap, 4);
      for (int b = 0; b < 16; b++) begin
        if (hitmap[b]) begin
          value = $urandom_range(1, 15);
          nibbles.push_back(value);
          tot_sum += value;
          if (fine) begin
            value = $urandom_range(0, 15);
            nibbles.push_back(value);
            fine_sum += value;
          end
        end
      end
      return $countones(hitmap);
    endfunction

    // The crossing's tokens are queued in nibbles, then framed here
    function void crossing(int epoch, int label, bit late, bit gap);
      bit [63:0] payload;
      int position;
      nibbles.push_back(15);
      while ((nibbles.size() + 7) % 16 != 0) nibbles.push_back(0);
      payload       = '0;
      payload[7:0]  = 8'h78;
      payload[11:8] = {gap, late, 2'(epoch)};
      for (int i = 0; i < 4; i++) payload[12+4*i+:4] = 4'(label >> (12 - 4 * i));
      position = 0;
      for (int i = 7; i < 16; i++) payload[4*i+:4] = 4'(nibbles[position++]);
      put_block(1'b1, payload);
      while (position < nibbles.size()) begin
        for (int i = 0; i < 16; i++) payload[4*i+:4] = 4'(nibbles[position++]);
        put_block(1'b0, payload);
      end
      nibbles.delete();
    endfunction

    // An event with its tokens queued in nibbles, and a fill block after the
    // first data block when asked
    function void event_start(int epoch, int label, int number, int refused, bit truncated,
                              bit fill);
      bit [63:0] payload;
      int position;
      nibbles.push_back(15);
      while ((nibbles.size() + 13) % 16 != 0) nibbles.push_back(0);
      payload       = '0;
      payload[7:0]  = 8'h33;
      payload[11:8] = {truncated, 1'b0, 2'(epoch)};
      for (int i = 0; i < 4; i++) payload[12+4*i+:4] = 4'(label >> (12 - 4 * i));
      for (int i = 0; i < 4; i++) payload[28+4*i+:4] = 4'(number >> (12 - 4 * i));
      for (int i = 0; i < 2; i++) payload[44+4*i+:4] = 4'(refused >> (4 - 4 * i));
      position = 0;
      for (int i = 13; i < 16; i++) payload[4*i+:4] = 4'(nibbles[position++]);
      put_block(1'b1, payload);
      while (position < nibbles.size()) begin
        for (int i = 0; i < 16; i++) payload[4*i+:4] = 4'(nibbles[position++]);
        put_block(1'b0, payload);
        if (fill && position < nibbles.size()) begin
          put_block(1'b1, 64'h2D);
          fill = 1'b0;
        end
      end
      nibbles.delete();
    endfunction
  endclass

  // ---------------------------------------------------------------------------
  // Test
  // ---------------------------------------------------------------------------

  lane_tx tx[LANES];
  oq_lane_rx rx[];
  oq_lane_merge merge;
  int expected_packets[$];
  int expected_hits;
  int received_hits;
  int errors;
  int label;
  int epoch;
  int lane;
  int packets;
  int event_offsets[$];
  int event_sizes[$];
  int event_index;
  int offset_index;
  int crossing_index;
  int return_word;

  // Packet format, ToT sum and fine-time sum of each crossing and event in
  // merge order, and the crossing that mixes both packet tokens
  bit unit_fine[$];
  int unit_tot[$];
  int unit_fine_sum[$];
  int unit_index;
  int got_tot;
  int got_fine;
  bit got_all_fine;
  bit got_any_fine;

  localparam int MIXED_AT = 200;

  function automatic bit fine_crossing(int c);
    return c % 3 == 1;
  endfunction

  task automatic note_unit(int lane, bit fine);
    unit_fine.push_back(fine);
    unit_tot.push_back(tx[lane].tot_sum);
    unit_fine_sum.push_back(tx[lane].fine_sum);
    tx[lane].tot_sum  = 0;
    tx[lane].fine_sum = 0;
  endtask

  localparam int EVENTS    = 60;
  localparam int RETURNED  = 40;
  localparam int TRIGGER_X = 500;

  initial begin
    rx = new[LANES];
    merge = new(LANES);
    errors = 0;
    expected_hits = 0;
    for (int i = 0; i < LANES; i++) begin
      tx[i] = new();
      tx[i].history = 58'($urandom()) << 20 ^ 58'($urandom());
      rx[i] = new(i, HITMAP_BITS);
      // the mixed crossing's format error is counted, not raised
      rx[i].strict = 1'b0;
    end

    // training, then shift lane 1 by a few bits
    for (int i = 0; i < LANES; i++) repeat (128) tx[i].idle();
    repeat (7) tx[1].stream.push_front(1'b0);

    label = 3560;
    epoch = 0;
    for (int c = 0; c < CROSSINGS; c++) begin
      lane = (tx[0].stream.size() <= tx[1].stream.size()) ? 0 : 1;
      if (c == 100 || c == 250) begin
        epoch = (epoch + 1) % 4;
        label = 0;
      end
      packets = 1 + $urandom_range(0, 6) + (c == MIXED_AT);
      for (int p = 0; p < packets; p++) begin
        expected_hits += tx[lane].packet(p, c % 64, fine_crossing(c) || (c == MIXED_AT && p > 0));
      end
      note_unit(lane, fine_crossing(c));
      tx[lane].crossing(epoch, label, 1'b0, 1'b0);
      for (int i = 0; i < LANES; i++) begin
        tx[i].tx_valid = 1'b1;
        tx[i].tx_epoch = epoch;
        tx[i].tx_label = label;
        while (tx[i].stream.size() < tx[lane].stream.size()) tx[i].idle();
      end
      label = (label + 1) % 16384;
      expected_packets.push_back(packets);
    end

    // events after the crossings, one of them empty and some with a fill
    // block, which only an event larger than the lane queue can hold
    for (int e = 0; e < EVENTS; e++) begin
      int offsets;
      bit with_fill;
      lane = (tx[0].stream.size() <= tx[1].stream.size()) ? 0 : 1;
      offsets = 0;
      with_fill = (e % 3 == 0) && (e % 7 != 3);
      for (int offset = 0; offset < 8 && e % 7 != 3; offset++) begin
        if (!with_fill && $urandom_range(0, 1) == 0) continue;
        offsets++;
        tx[lane].nibbles.push_back(3);
        tx[lane].nibbles.push_back(offset);
        packets = with_fill ? 4 + $urandom_range(0, 3) : 1 + $urandom_range(0, 3);
        for (int p = 0; p < packets; p++) begin
          expected_hits += tx[lane].packet(p, e % 64, e % 2 == 1);
          event_offsets.push_back(offset);
        end
      end
      note_unit(lane, e % 2 == 1);
      event_sizes.push_back(offsets);
      tx[lane].event_start(epoch, label, e, e % 5, e % 4 == 1, with_fill);
      for (int i = 0; i < LANES; i++) begin
        tx[i].tx_epoch = epoch;
        tx[i].tx_label = label;
        while (tx[i].stream.size() < tx[lane].stream.size()) tx[i].idle();
      end
      label = (label + 1 + $urandom_range(0, 20)) % 16384;
    end
    for (int i = 0; i < LANES; i++) repeat (4) tx[i].idle();

    // Return to triggerless mode. The idle blocks named a crossing far ahead
    // in trigger mode, and lane 1 starts the first crossing after the change
    // with no idle block naming the stepped-back label in between.
    for (int i = 0; i < LANES; i++) begin
      tx[i].tx_label = (label + TRIGGER_X) % 16384;
      repeat (8) tx[i].idle();
    end
    return_word = tx[0].stream.size() / 16;
    for (int c = 0; c < RETURNED; c++) begin
      lane = (c == 0) ? 1 : (tx[0].stream.size() <= tx[1].stream.size()) ? 0 : 1;
      packets = 1 + $urandom_range(0, 6);
      for (int p = 0; p < packets; p++) begin
        expected_hits += tx[lane].packet(p, c % 64, fine_crossing(c));
      end
      note_unit(lane, fine_crossing(c));
      tx[lane].crossing(epoch, label, 1'b0, 1'b0);
      for (int i = 0; i < LANES; i++) begin
        tx[i].tx_label = label;
        while (tx[i].stream.size() < tx[lane].stream.size()) tx[i].idle();
      end
      label = (label + 1) % 16384;
      expected_packets.push_back(packets);
    end
    for (int i = 0; i < LANES; i++) repeat (4) tx[i].idle();

    // feed 16-bit words on both lanes and merge as it goes
    for (int w = 0; w < WATCHDOG; w++) begin
      bit any;
      any = 1'b0;
      if (w == return_word) merge.mode_return(rx);
      for (int i = 0; i < LANES; i++) begin
        logic [15:0] word;
        if (tx[i].stream.size() >= 16) begin
          for (int b = 0; b < 16; b++) word[b] = tx[i].stream.pop_front();
          rx[i].push_word(word);
          any = 1'b1;
        end
      end
      merge.add(rx);
      if (!any) break;
    end
    merge.flush(rx);

    received_hits = 0;
    foreach (merge.merged[i]) received_hits += merge.merged[i].hits();
    if (merge.merged.size() != CROSSINGS + EVENTS + RETURNED) begin
      $error("merged %0d crossings and events, expected %0d", merge.merged.size(),
             CROSSINGS + EVENTS + RETURNED);
      errors++;
    end else begin
      event_index    = 0;
      offset_index   = 0;
      crossing_index = 0;
      unit_index = 0;
      foreach (merge.merged[i]) begin
        got_tot      = 0;
        got_fine     = 0;
        got_all_fine = 1'b1;
        got_any_fine = 1'b0;
        foreach (merge.merged[i].packets[p]) begin
          foreach (merge.merged[i].packets[p].tot[h]) got_tot += merge.merged[i].packets[p].tot[h];
          foreach (merge.merged[i].packets[p].fine[h]) got_fine += merge.merged[i].packets[p].fine[h];
          if (merge.merged[i].packets[p].has_fine) got_any_fine = 1'b1;
          else got_all_fine = 1'b0;
          if (merge.merged[i].packets[p].has_fine &&
              merge.merged[i].packets[p].fine.size() != merge.merged[i].packets[p].tot.size()) begin
            $error("unit %0d: packet %0d with %0d ToT and %0d fine times", unit_index, p,
                   merge.merged[i].packets[p].tot.size(), merge.merged[i].packets[p].fine.size());
            errors++;
          end
        end
        if (!merge.merged[i].is_event && crossing_index == MIXED_AT) begin
          if (!got_any_fine || got_all_fine) begin
            $error("crossing %0d does not mix both packet tokens", crossing_index);
            errors++;
          end
        end else if (merge.merged[i].packets.size() != 0 &&
                     (got_all_fine != unit_fine[unit_index] || got_any_fine != unit_fine[unit_index])) begin
          $error("unit %0d: packets with fine time %0b, sent %0b", unit_index, got_any_fine,
                 unit_fine[unit_index]);
          errors++;
        end
        if (got_tot != unit_tot[unit_index] || got_fine != unit_fine_sum[unit_index]) begin
          $error("unit %0d: ToT sum %0d and fine-time sum %0d, sent %0d and %0d", unit_index,
                 got_tot, got_fine, unit_tot[unit_index], unit_fine_sum[unit_index]);
          errors++;
        end
        unit_index++;
        if (merge.merged[i].is_event) begin
          if (merge.merged[i].event_number != event_index ||
              merge.merged[i].refused != event_index % 5 ||
              merge.merged[i].truncated != (event_index % 4 == 1)) begin
            $error("event %0d: %s", event_index, merge.merged[i].sprint());
            errors++;
          end
          foreach (merge.merged[i].packets[p]) begin
            if (merge.merged[i].packets[p].offset != event_offsets[offset_index++]) begin
              $error("event %0d: packet %0d at offset %0d", event_index, p,
                     merge.merged[i].packets[p].offset);
              errors++;
            end
          end
          event_index++;
        end else if ((crossing_index >= CROSSINGS) != (event_index == EVENTS)) begin
          $error("crossing %0d among the events", crossing_index);
          errors++;
        end else if (merge.merged[i].packets.size() != expected_packets[crossing_index]) begin
          $error("crossing %0d: %0d packets, expected %0d", crossing_index,
                 merge.merged[i].packets.size(), expected_packets[crossing_index]);
          errors++;
        end
        if (!merge.merged[i].is_event) crossing_index++;
      end
    end
    if (received_hits != expected_hits) begin
      $error("received %0d hits, expected %0d", received_hits, expected_hits);
      errors++;
    end
    // The crossing that mixes both packet tokens is the one format error
    for (int i = 0; i < LANES; i++) begin
      if (!rx[i].locked || rx[i].header_errors != 0) begin
        $error("lane %0d: locked %0b header errors %0d", i, rx[i].locked, rx[i].header_errors);
        errors++;
      end
    end
    if (rx[0].format_errors + rx[1].format_errors != 1) begin
      $error("%0d format errors, expected 1", rx[0].format_errors + rx[1].format_errors);
      errors++;
    end
    if (merge.order_errors != 0) errors++;
    if (rx[0].behind_released + rx[1].behind_released != 0) begin
      $error("%0d crossings behind the released label", rx[0].behind_released + rx[1].behind_released);
      errors++;
    end
    if (rx[0].fill_blocks + rx[1].fill_blocks == 0) begin
      $error("no fill block seen");
      errors++;
    end

    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

endmodule

// =============================================================================
// tb_fastcmd.sv : fast-command unit testbench
// =============================================================================

`timescale 1ns / 1ps

module tb_fastcmd;
  import oq_pkg::*;

  // ---------------------------------------------------------------------------
  // Settings
  // ---------------------------------------------------------------------------

  localparam real CLK_PERIOD = 25.0;
  localparam int RECORD_DELAY = 2;
  localparam int LOCK_DELAY = 2;
  localparam int LOCK_BOUND = 4;
  localparam int WATCHDOG = 200000;
  localparam int RANDOM_RUNS = 12;

  // The crossing FIFO's write side is reset one edge after an edge at which
  // the bx reset and the periphery reset, seen PER_SYNC_STAGES edges late in
  // the bx domain, are both asserted. A bx reset alone leaves the FIFO ready,
  // and the path is then open from crossing PATH_OPEN_CROSSING. After a reset
  // of the periphery, the model FIFO opens FIFO_OPEN_CYCLES bx cycles after
  // both of its sides have left their resets.
  localparam int PER_SYNC_STAGES = 2;
  localparam int FIFO_OPEN_CYCLES = 7;
  localparam int PATH_OPEN_CROSSING = 0;

  // SYNC runs before each command, long enough for the last commands to act
  // after the FIFO has opened
  localparam int RESET_COMMAND_SYNCS = 10;
  localparam int RANDOM_LENGTH = 2500;
  localparam int MAX_CROSSINGS = 4096;
  localparam int PER_SYNC_EDGES = 3;
  localparam int CLEAR_EDGES = 4;

  // ---------------------------------------------------------------------------
  // Clock, reset and DUT
  // ---------------------------------------------------------------------------

  logic                   clk;
  logic                   rst_n;
  logic                   per_rst_n;
  logic     [        7:0] fastcmd;
  logic     [        7:0] lock_count;
  logic     [        7:0] unlock_count;
  logic     [LABEL_W-1:0] bcr_value;
  oq_time_t               crossing;
  oq_base_t               base;
  logic                   xing_valid;
  oq_xing_t               xing;
  logic                   xing_ready;
  logic                   xing_rst_n;
  logic                   locked;
  logic                   cal;
  logic                   corrected_inc;
  logic                   dropped_inc;
  logic                   trigger_inc;
  logic                   bcr_inc;
  logic                   ecr_inc;
  logic                   upset;

  initial clk = 1'b0;
  always #(CLK_PERIOD / 2) clk = ~clk;

  oq_fastcmd u_dut (
      .i_clk            (clk),
      .i_rst_n          (rst_n),
      .i_per_rst_n      (per_rst_n),
      .i_fastcmd        (fastcmd),
      .i_lock_count     (lock_count),
      .i_unlock_count   (unlock_count),
      .i_bcr_value      (bcr_value),
      .o_crossing       (crossing),
      .o_base           (base),
      .o_xing_valid     (xing_valid),
      .o_xing           (xing),
      .i_xing_ready     (xing_ready),
      .o_xing_rst_n     (xing_rst_n),
      .o_locked         (locked),
      .o_cal            (cal),
      .o_corrected_inc  (corrected_inc),
      .o_dropped_inc    (dropped_inc),
      .o_trigger_inc    (trigger_inc),
      .o_bcr_inc        (bcr_inc),
      .o_ecr_inc        (ecr_inc),
      .o_upset          (upset)
  );

  // ---------------------------------------------------------------------------
  // Error accounting
  // ---------------------------------------------------------------------------

  int errors;
  int cycles;

  task automatic fail(string message);
    errors++;
    $error("%s", message);
  endtask

  always @(posedge clk) begin
    cycles++;
    if (cycles > WATCHDOG) begin
      $display("TEST FAILED: watchdog after %0d cycles", cycles);
      $fatal(1, "watchdog");
    end
  end

  // ---------------------------------------------------------------------------
  // Reference model
  // ---------------------------------------------------------------------------

  typedef struct {
    oq_xing_t    record;
    logic        cal;
    logic [31:0] corrected;
    logic [31:0] dropped;
  } expect_t;

  // Model state after the last crossing it processed
  bit               m_locked;
  int               m_candidate;
  int               m_lock_run;
  int               m_unlock_run;
  int               m_index;
  logic      [ 7:0] m_prev_word;
  oq_label_t        m_label_next;
  int               m_event_next;
  logic      [31:0] m_corrected;
  logic      [31:0] m_dropped;
  oq_base_t         m_base;
  bit               m_restart_pending;
  bit               m_path_open;
  bit               per_closed;
  bit               m_locked_hist         [$];
  expect_t          expect_q              [$];

  // Coverage of the model's events
  int               seen_lock;
  int               seen_unlock;
  int               seen_move;
  int               seen_corrected;
  int               seen_dropped_locked;
  int               seen_dropped_unlocked;
  int               seen_trigger;
  int               seen_bcr;
  int               seen_ecr;
  int               seen_cal;
  int               seen_restart_held;
  int               seen_base_step;

  // Injected upsets
  int               upset_window;
  int               upsets_injected;
  int               upsets_flagged;
  bit               upset_seen;
  int               upset_pulses;
  int               cal_upsets_high;
  int               cal_upsets_low;
  int               sync_upsets;
  int               record_upsets;

  // Symbol counts summed from the increment strobes, as the counter bank does
  logic      [31:0] corrected_count;
  logic      [31:0] dropped_count;

  // Nearest codeword by exhaustive search, independent of the syndrome logic
  task automatic model_decode(input logic [7:0] word, output int distance, output logic [3:0] data);
    distance = 9;
    data     = '0;
    for (int value = 0; value < 16; value++) begin
      int d;
      d = $countones(word ^ cmd_encode(4'(value)));
      if (d < distance) begin
        distance = d;
        data     = 4'(value);
      end
    end
  endtask

  task automatic model_reset();
    m_locked     = 0;
    m_candidate  = 0;
    m_lock_run   = 0;
    m_unlock_run = 0;
    m_index      = 0;
    m_prev_word  = '0;
    m_label_next = '0;
    m_event_next = 0;
    m_corrected  = '0;
    m_dropped    = '0;
    m_path_open  = 0;
    per_closed   = 0;
    m_locked_hist.delete();
    expect_q.delete();
  endtask

  task automatic model_step(input logic [7:0] word);
    logic    [14:0] window;
    logic    [ 7:0] symbol;
    int             distance;
    logic    [ 3:0] data;
    int             lock_target;
    int             unlock_target;
    int             lowest;
    bit             was_locked;
    bit             acting;
    bit             command;
    expect_t        entry;

    window        = {word[6:0], m_prev_word};
    m_prev_word   = word;
    symbol        = window[m_candidate+:8];
    lock_target   = (lock_count == 0) ? 1 : int'(lock_count);
    unlock_target = (unlock_count == 0) ? 1 : int'(unlock_count);
    was_locked    = m_locked;
    acting        = m_locked && m_path_open;
    model_decode(symbol, distance, data);
    command = (distance <= 1) && (data inside {CMD_TRIGGER, CMD_BCR, CMD_ECR, CMD_CAL});

    entry = '{default: '0};
    entry.record.crossing = oq_time_t'(m_index);
    entry.record.restart = (m_index == 0);

    // Commands and counters use the state before this symbol. The unit counts
    // itself locked only once the FIFO has been ready after the reset.
    if (acting) begin
      if (distance == 1) begin
        m_corrected++;
        seen_corrected++;
      end
      if (distance >= 2) begin
        m_dropped++;
        seen_dropped_locked++;
      end
      if (command) begin
        entry.record.trigger = (data == CMD_TRIGGER);
        entry.record.bcr     = (data == CMD_BCR);
        entry.record.ecr     = (data == CMD_ECR);
        entry.cal            = (data == CMD_CAL);
      end
    end else if (command) begin
      m_dropped++;
      seen_dropped_unlocked++;
    end

    entry.record.label = entry.record.bcr ? bcr_value : m_label_next;
    m_label_next       = entry.record.label + 1'b1;
    if (entry.record.ecr) begin
      m_event_next = 0;
    end
    entry.record.event_number = EVENT_W'(m_event_next);
    if (entry.record.trigger) begin
      m_event_next++;
    end
    entry.corrected = m_corrected;
    entry.dropped   = m_dropped;

    seen_trigger += int'(entry.record.trigger);
    seen_bcr += int'(entry.record.bcr);
    seen_ecr += int'(entry.record.ecr);
    seen_cal += int'(entry.cal);

    // Alignment
    if (!was_locked) begin
      lowest = -1;
      for (int k = 7; k >= 0; k--) begin
        if (window[k+:8] == cmd_encode(CMD_SYNC)) begin
          lowest = k;
        end
      end
      if (lowest >= 0 && window[m_candidate+:8] == cmd_encode(CMD_SYNC)) begin
        m_lock_run++;
      end else if (lowest >= 0) begin
        m_candidate = lowest;
        m_lock_run  = 1;
        seen_move++;
      end else begin
        m_lock_run = 0;
      end
      if (m_lock_run >= lock_target) begin
        m_locked     = 1;
        m_lock_run   = 0;
        m_unlock_run = 0;
        seen_lock++;
      end
    end else if (distance >= 2) begin
      m_unlock_run++;
      if (m_unlock_run >= unlock_target) begin
        m_locked     = 0;
        m_lock_run   = 0;
        m_unlock_run = 0;
        seen_unlock++;
      end
    end else begin
      m_unlock_run = 0;
    end

    expect_q.push_back(entry);
    m_locked_hist.push_back(m_locked && (m_path_open || path_opens()));
    m_index++;
  endtask

  // ---------------------------------------------------------------------------
  // Crossing FIFO
  // ---------------------------------------------------------------------------

  // o_xing_rst_n must follow the model of the write reset. Ready is low while
  // either side is in reset, and rises fifo_open_cycles bx cycles after both
  // have left it. A periphery reset under an open path closes the FIFO and
  // drops the records of a decoder that stays locked, which per_closed
  // excuses until the FIFO reopens.
  logic per_seen[PER_SYNC_STAGES];
  logic wr_rst_model;
  int   fifo_open_cycles;
  int   fifo_wait;

  initial begin
    for (int i = 0; i < PER_SYNC_STAGES; i++) begin
      per_seen[i] = 1'b0;
    end
    wr_rst_model = 1'b0;
    per_closed   = 0;
  end

  always @(posedge clk) begin
    if (cycles > PER_SYNC_STAGES + 2 && xing_rst_n !== wr_rst_model) begin
      fail($sformatf("o_xing_rst_n %0b, expected %0b", xing_rst_n, wr_rst_model));
    end
    wr_rst_model <= rst_n || per_seen[PER_SYNC_STAGES-1];
    for (int i = PER_SYNC_STAGES - 1; i > 0; i--) begin
      per_seen[i] <= per_seen[i-1];
    end
    per_seen[0] <= per_rst_n;
  end

  always @(negedge clk) begin
    if (!per_rst_n && m_path_open) begin
      per_closed = 1;
    end
    if (!wr_rst_model || !per_rst_n) begin
      xing_ready = 1'b0;
      fifo_wait  = 0;
    end else if (!xing_ready) begin
      if (fifo_wait >= fifo_open_cycles) begin
        xing_ready = 1'b1;
        per_closed = 0;
      end else begin
        fifo_wait++;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Model stepping and output checks
  // ---------------------------------------------------------------------------

  // Records of the current run by crossing, for the directed checks
  oq_xing_t       got_record   [MAX_CROSSINGS];
  logic           got_locked   [MAX_CROSSINGS];
  int             got_count;
  int             edge_index;
  int             first_locked_edge;
  int             path_open_crossing;
  logic     [7:0] pending_word;

  // The path opens at the first edge out of the bx reset and the FIFO's
  // write reset that samples ready, and acts from the crossing of that edge
  function automatic bit path_opens();
    return wr_rst_model === 1'b1 && xing_ready === 1'b1;
  endfunction

  // Records of the last two crossings of a time base, offered at the two
  // edges after the bx reset. The counter bank is cleared at the first of
  // them, so no count increment may follow it.
  expect_t        tail_q       [$];
  int             tail_edges;
  oq_base_t       tail_base;
  int             tail_records;
  int             tail_commands_written;

  task automatic check_tail();
    expect_t entry;
    if (tail_q.size() > 2) begin
      fail($sformatf("%0d records pending at a bx reset", tail_q.size()));
    end
    if (tail_q.size() >= tail_edges) begin
      entry                = tail_q.pop_front();
      entry.record.restart = m_restart_pending;
      entry.record.base    = tail_base;
      tail_records++;
      if (xing_valid !== 1'b1) begin
        fail($sformatf("record of crossing %0d lost at the bx reset", entry.record.crossing));
      end else if (xing !== entry.record) begin
        fail($sformatf("record %p at the bx reset, expected %p", xing, entry.record));
      end else if (xing_ready === 1'b1) begin
        tail_commands_written += int'(xing.trigger || xing.bcr || xing.ecr);
      end
      if (xing_ready === 1'b1) begin
        m_restart_pending = 0;
      end
      if (tail_edges == 2) begin
        corrected_count += 32'(corrected_inc);
        dropped_count += 32'(dropped_inc);
        if (cal !== entry.cal || corrected_count !== entry.corrected ||
            dropped_count !== entry.dropped) begin
          fail($sformatf("o_cal or counters differ at crossing %0d", entry.record.crossing));
        end
        if (trigger_inc !== entry.record.trigger || bcr_inc !== entry.record.bcr ||
            ecr_inc !== entry.record.ecr) begin
          fail("command count strobes differ from the record");
        end
      end
    end else if (xing_valid !== 1'b0) begin
      fail("record offered after the last crossing of a time base");
    end

    // The edge after the first reset edge
    if (tail_edges == 1) begin
      if (trigger_inc !== 1'b0 || bcr_inc !== 1'b0 || ecr_inc !== 1'b0 ||
          corrected_inc !== 1'b0 || dropped_inc !== 1'b0 || cal !== 1'b0) begin
        fail("count increment or o_cal after the bx reset edge");
      end
      m_restart_pending = 1;
    end
    tail_edges--;
  endtask

  always @(posedge clk) begin
    bit tail_edge;

    tail_edge = (tail_edges > 0);
    if (tail_edge) begin
      check_tail();
    end else if (!rst_n && cycles > RECORD_DELAY + 2 && xing_valid !== 1'b0) begin
      fail("record offered in the bx reset");
    end

    if (rst_n) begin
      expect_t entry;

      // Outputs seen here were registered at the previous edge
      corrected_count += 32'(corrected_inc);
      dropped_count += 32'(dropped_inc);
      if (edge_index > 0 && crossing !== oq_time_t'(edge_index)) begin
        fail($sformatf("o_crossing %0d after edge %0d", crossing, edge_index - 1));
      end
      if (edge_index >= LOCK_DELAY) begin
        if (locked !== m_locked_hist[edge_index-LOCK_DELAY]) begin
          fail($sformatf(
               "o_locked %0b, model %0b at edge %0d",
               locked,
               m_locked_hist[edge_index-LOCK_DELAY],
               edge_index
               ));
        end
      end else if (locked !== 1'b0) begin
        fail("o_locked set right after reset");
      end

      if (locked === 1'b1 && first_locked_edge < 0) begin
        first_locked_edge = edge_index;
      end

      // The open flag seen here was loaded at the edge of the crossing before
      if (edge_index > 0 && path_open_crossing < 0 && u_dut.path_open_r === 1'b1) begin
        path_open_crossing = edge_index - 1;
      end
      if (edge_index > 0 && (u_dut.path_open_r === 1'b1) !== m_path_open) begin
        fail($sformatf("crossing path %0b at crossing %0d, model %0b", u_dut.path_open_r,
                       edge_index - 1, m_path_open));
      end

      if (tail_edge) begin
        // Checked above
      end else if (xing_valid !== (edge_index >= RECORD_DELAY)) begin
        fail($sformatf("o_xing_valid %0b at edge %0d", xing_valid, edge_index));
      end else if (xing_valid === 1'b1) begin
        if (expect_q.size() == 0) begin
          fail("record with no expected record");
        end else begin
          entry = expect_q.pop_front();

          // The restart flag stays until a record is taken
          entry.record.restart = m_restart_pending;
          entry.record.base    = m_base;
          seen_restart_held += int'(m_restart_pending && entry.record.crossing != 0);
          if (xing_ready === 1'b1) begin
            m_restart_pending = 0;
          end
          if (xing !== entry.record) begin
            fail($sformatf("record %p, expected %p", xing, entry.record));
          end
          if (cal !== entry.cal) begin
            fail($sformatf(
                 "o_cal %0b, expected %0b at crossing %0d", cal, entry.cal, entry.record.crossing));
          end
          if (corrected_count !== entry.corrected || dropped_count !== entry.dropped) begin
            fail($sformatf(
                 "counters %0d/%0d, expected %0d/%0d at crossing %0d",
                 corrected_count,
                 dropped_count,
                 entry.corrected,
                 entry.dropped,
                 entry.record.crossing
                 ));
          end
          if (got_count < MAX_CROSSINGS) begin
            // o_locked here belongs to the same crossing as the record
            got_record[got_count] = xing;
            got_locked[got_count] = locked;
            got_count++;
          end
        end
      end else if (cal !== 1'b0 || corrected_inc !== 1'b0 || dropped_inc !== 1'b0) begin
        fail("o_cal or a count increment without a record");
      end
      if (!tail_edge && (trigger_inc !== (xing_valid && xing.trigger) ||
                         bcr_inc !== (xing_valid && xing.bcr) ||
                         ecr_inc !== (xing_valid && xing.ecr))) begin
        fail("command count strobes differ from the record");
      end
      if (base !== m_base) begin
        fail($sformatf("o_base %0d, expected %0d", base, m_base));
      end
      if (upset === 1'b1) begin
        if (upset_window > 0) begin
          upsets_flagged += int'(!upset_seen);
          upset_seen = 1'b1;
          upset_pulses++;
        end else begin
          fail("o_upset with no injected upset");
        end
      end

      // Registers are read at the edge after the word, where the unit decides
      if (edge_index > 0) begin
        model_step(pending_word);
      end
      m_path_open = m_path_open || path_opens();
      pending_word = fastcmd;
      edge_index++;
    end
  end

  // ---------------------------------------------------------------------------
  // Upset injection
  // ---------------------------------------------------------------------------

  // One copy of a triplicated register is flipped for one edge. The records
  // must not change, and o_upset must be raised for exactly one cycle within
  // the window.
  localparam int UPSET_WINDOW = 4;

  localparam int BASE_STATE_W = $bits(oq_base_t) + 1;

  // Record register of the decoder: valid, crossing, label, time-base number,
  // event number, then the restart, trigger, BCR and ECR flags
  localparam int RECORD_W = 1 + $bits(oq_time_t) + $bits(oq_label_t) + $bits(oq_base_t)
                          + EVENT_W + 4;
  localparam int RECORD_VALID_BIT = RECORD_W - 1;
  localparam int RECORD_RESTART_BIT = 3;
  localparam int RECORD_BCR_BIT = 1;

  logic [            13:0] upset_crossing;
  logic [            19:0] upset_align;
  logic [            31:0] upset_sequence;
  logic [BASE_STATE_W-1:0] upset_base;
  logic                    upset_restart;
  logic                    upset_cal;
  logic [    RECORD_W-1:0] upset_record;
  logic                    upset_path;
  int                      path_upsets;
  logic                    upset_delay;
  int                      delay_upsets;

  always @(posedge clk) begin
    if (upset_window > 0) begin
      upset_window--;
      if (upset_window == 0 && !upset_seen) begin
        fail("injected upset not flagged on o_upset");
      end
      if (upset_window == 0 && upset_pulses > 1) begin
        fail($sformatf("one injected upset gave %0d cycles of o_upset", upset_pulses));
      end
    end
  end

  // CAL is flipped either at once, mostly while it is low, where an upset
  // would start a test-pulse sequence, or while a pulse is on its way out
  task automatic inject_upset();
    int which;
    int waited;
    which = $urandom_range(0, 7);
    @(negedge clk);
    if (which == 6) begin
      waited = 0;
      while (cal !== 1'b1 && waited < 400) begin
        @(negedge clk);
        waited++;
      end
    end
    upset_window = UPSET_WINDOW;
    upset_seen   = 1'b0;
    upset_pulses = 0;
    upsets_injected++;
    upset_crossing = u_dut.u_crossing.copy1_r ^ (14'd1 << $urandom_range(0, 13));
    upset_align    = u_dut.u_align.copy2_r ^ (20'd1 << $urandom_range(0, 19));
    upset_sequence = u_dut.u_sequence.copy0_r ^ (32'd1 << $urandom_range(0, 31));
    upset_base     = u_dut.u_base.copy1_r ^ (BASE_STATE_W'(1) << $urandom_range(0, BASE_STATE_W - 1));
    upset_restart  = ~u_dut.u_restart.copy2_r;
    upset_cal      = ~u_dut.u_cal.copy0_r;
    case (which)
      0: force u_dut.u_crossing.copy1_r = upset_crossing;
      1: force u_dut.u_align.copy2_r = upset_align;
      2: force u_dut.u_sequence.copy0_r = upset_sequence;
      3: force u_dut.u_base.copy1_r = upset_base;
      4: force u_dut.u_restart.copy2_r = upset_restart;
      7: begin
        inject_sync_upset();
      end
      default: begin
        force u_dut.u_cal.copy0_r = upset_cal;
        cal_upsets_high += int'(cal === 1'b1);
        cal_upsets_low += int'(cal === 1'b0);
      end
    endcase

    // A released variable keeps the forced value until the next edge loads it
    #1;
    release_upsets();
  endtask

  task automatic release_upsets();
    release u_dut.u_crossing.copy1_r;
    release u_dut.u_align.copy2_r;
    release u_dut.u_sequence.copy0_r;
    release u_dut.u_base.copy1_r;
    release u_dut.u_restart.copy2_r;
    release u_dut.u_cal.copy0_r;
    release u_dut.u_record.copy0_r;
    release u_dut.u_record.copy1_r;
    release u_dut.u_record.copy2_r;
    release u_dut.u_per_rst_sync.sync1;
    release u_dut.u_path.copy1_r;
    release u_dut.u_record_rst.copy0_r;
    release u_dut.u_xing_rst.copy2_r;
  endtask

  // The last stage of one copy of the periphery-reset synchronizer reads
  // reset for one edge. The number must keep its value and the upset must be
  // counted.
  task automatic inject_sync_upset();
    sync_upsets++;
    force u_dut.u_per_rst_sync.sync1 = 1'b0;
    @(negedge clk);
  endtask

  task automatic inject_upsets(int count);
    repeat (count) begin
      repeat ($urandom_range(20, 300)) @(negedge clk);
      inject_upset();
    end
  endtask

  // ---------------------------------------------------------------------------
  // Stream building
  // ---------------------------------------------------------------------------

  bit         stream      [$];
  int         symbol_start[$];
  logic [3:0] symbol_data [$];

  task automatic stream_clear(int offset);
    stream.delete();
    symbol_start.delete();
    symbol_data.delete();
    for (int i = 0; i < offset; i++) begin
      stream.push_back(1'b0);
    end
  endtask

  task automatic push_symbol(logic [3:0] data, logic [7:0] flips = '0);
    logic [7:0] word;
    word = cmd_encode(data) ^ flips;
    symbol_start.push_back(stream.size());
    symbol_data.push_back(data);
    for (int i = 0; i < 8; i++) begin
      stream.push_back(word[i]);
    end
  endtask

  task automatic push_idles(int count);
    for (int i = 0; i < count; i++) begin
      push_symbol(CMD_IDLE);
    end
  endtask

  task automatic push_slip(int bits);
    for (int i = 0; i < bits; i++) begin
      stream.push_back(1'($urandom_range(0, 1)));
    end
  endtask

  function automatic logic [7:0] random_flips(int count);
    logic [7:0] flips;
    flips = '0;
    while ($countones(
        flips
    ) < count) begin
      flips[$urandom_range(0, 7)] = 1'b1;
    end
    return flips;
  endfunction

  // ---------------------------------------------------------------------------
  // Running a stream
  // ---------------------------------------------------------------------------

  // The time base steps at the first edge of a bx reset, and a periphery
  // reset held through it for five edges or more clears the time base. With
  // the periphery reset, the FIFO opens ready_hold cycles after it.
  task automatic apply_reset(int length, bit periphery = 0, int ready_hold = 0);
    @(negedge clk);
    hold_reset(length, periphery, ready_hold);
  endtask

  // Starts at a negedge. The word sampled at the edge before still forms a
  // record, which is offered with the one before it after the reset edge.
  task automatic hold_reset(int length, bit periphery = 0, int ready_hold = 0);
    if (rst_n) begin
      if (edge_index > 0) begin
        model_step(pending_word);
      end
      tail_q     = expect_q;
      tail_base  = m_base;
      tail_edges = 2;
      m_base++;
      seen_base_step++;
    end
    rst_n            = 1'b0;
    per_rst_n        = !periphery;
    fastcmd          = 8'($urandom());
    fifo_open_cycles = ready_hold;
    repeat (length + (periphery ? CLEAR_EDGES : 0)) @(negedge clk);
    if (periphery) begin
      m_base = '0;
    end
    per_rst_n = 1'b1;
    model_reset();
    got_count          = 0;
    edge_index         = 0;
    first_locked_edge  = -1;
    path_open_crossing = -1;
    corrected_count    = '0;
    dropped_count      = '0;
    rst_n              = 1'b1;
  endtask

  // Drives word n before the edge of crossing n, bit 0 first
  task automatic drive_stream(int tail_words);
    drive_words((stream.size() + 7) / 8 + tail_words);
  endtask

  // Ends at the negedge after the edge of crossing words-1
  task automatic drive_words(int words);
    for (int n = 0; n < words; n++) begin
      logic [7:0] word;
      for (int i = 0; i < 8; i++) begin
        word[i] = (8 * n + i < stream.size()) ? stream[8*n+i] : 1'b0;
      end
      fastcmd = word;
      @(negedge clk);
    end
  endtask

  // ---------------------------------------------------------------------------
  // Directed: isolated commands at every offset
  // ---------------------------------------------------------------------------

  oq_xing_t reference_record[MAX_CROSSINGS];
  int       reference_count;

  function automatic oq_xing_t without_base(oq_xing_t record);
    record.base = '0;
    return record;
  endfunction

  task automatic isolated_commands();
    logic [3:0] commands    [4] = '{CMD_TRIGGER, CMD_BCR, CMD_ECR, CMD_CAL};
    int         lock_symbol;
    int         cal_seen;

    lock_count   = 8'd4;
    unlock_count = 8'd4;
    bcr_value    = 14'd100;

    for (int offset = 0; offset < 8; offset++) begin
      stream_clear(offset);
      push_idles(5);
      push_symbol(CMD_TRIGGER);
      push_idles(3);
      push_symbol(CMD_CAL);
      push_idles(3);
      for (int i = 0; i < 4; i++) begin
        push_symbol(CMD_SYNC);
      end
      lock_symbol = symbol_data.size() - 1;
      for (int round = 0; round < 2; round++) begin
        foreach (commands[c]) begin
          push_idles(3);
          push_symbol(commands[c]);
        end
      end
      push_idles(3);
      push_symbol(CMD_TRIGGER);
      push_symbol(CMD_TRIGGER);
      push_idles(8);

      apply_reset(1 + offset % 3);
      cal_seen = 0;
      fork
        drive_stream(4);
        begin
          while (rst_n) begin
            @(posedge clk);
            cal_seen += int'(cal === 1'b1);
          end
        end
      join_any
      disable fork;

      // Symbol m acts at crossing m+1, and only after the lock
      for (int m = 0; m < symbol_data.size(); m++) begin
        bit       active;
        oq_xing_t record;
        if (m + 1 >= got_count) begin
          fail($sformatf("offset %0d: no record for crossing %0d", offset, m + 1));
          break;
        end
        record = got_record[m+1];
        active = (m > lock_symbol);
        if (record.trigger !== (active && symbol_data[m] == CMD_TRIGGER) ||
            record.bcr !== (active && symbol_data[m] == CMD_BCR) ||
            record.ecr !== (active && symbol_data[m] == CMD_ECR)) begin
          fail($sformatf(
               "offset %0d: crossing %0d carries %0b%0b%0b for symbol %0h",
               offset,
               m + 1,
               record.trigger,
               record.bcr,
               record.ecr,
               symbol_data[m]
               ));
        end
      end
      if (cal_seen != 2) begin
        fail($sformatf("offset %0d: %0d CAL pulses, expected 2", offset, cal_seen));
      end

      // Every offset gives the same records
      if (offset == 0) begin
        reference_count = got_count;
        for (int i = 0; i < got_count; i++) begin
          reference_record[i] = got_record[i];
        end
      end else begin
        for (int i = 0; i < got_count && i < reference_count; i++) begin
          // The time base steps at every reset
          if (without_base(got_record[i]) !== without_base(reference_record[i])) begin
            fail($sformatf("offset %0d: record %0d differs from offset 0", offset, i));
          end
        end
      end
    end
  endtask

  // ---------------------------------------------------------------------------
  // Directed: labels and event numbers
  // ---------------------------------------------------------------------------

  task automatic labels_and_events();
    int        bcr_crossing;
    oq_label_t bcr_label;
    int        ecr_crossing;

    lock_count   = 8'd1;
    unlock_count = 8'd2;
    stream_clear(3);
    push_symbol(CMD_SYNC);
    push_idles(2);
    push_symbol(CMD_TRIGGER);
    push_symbol(CMD_TRIGGER);
    push_idles(2);
    push_symbol(CMD_BCR);
    bcr_crossing = symbol_data.size();
    push_idles(2);
    push_symbol(CMD_TRIGGER);
    push_symbol(CMD_ECR);
    ecr_crossing = symbol_data.size();
    push_idles(2);
    push_symbol(CMD_TRIGGER);
    push_symbol(CMD_TRIGGER);
    push_idles(6);

    bcr_label = 14'(16383 - 2);
    bcr_value = bcr_label;
    apply_reset(2);
    drive_stream(4);

    for (int t = 0; t < got_count; t++) begin
      oq_label_t expected_label;
      expected_label = (t < bcr_crossing) ? oq_label_t'(t)
                                          : oq_label_t'(int'(bcr_label) + t - bcr_crossing);
      if (got_record[t].label !== expected_label) begin
        fail($sformatf(
             "label %0d at crossing %0d, expected %0d", got_record[t].label, t, expected_label));
      end
      if (got_record[t].restart !== (t == 0)) begin
        fail($sformatf("restart %0b at crossing %0d", got_record[t].restart, t));
      end
    end
    if (!(got_record[4].trigger && got_record[4].event_number == 0 &&
          got_record[5].trigger && got_record[5].event_number == 1 &&
          got_record[6].event_number == 2 &&
          got_record[ecr_crossing-1].trigger && got_record[ecr_crossing-1].event_number == 2 &&
          got_record[ecr_crossing].ecr && got_record[ecr_crossing].event_number == 0 &&
          got_record[ecr_crossing+3].trigger && got_record[ecr_crossing+3].event_number == 0 &&
          got_record[ecr_crossing+4].trigger && got_record[ecr_crossing+4].event_number == 1)) begin
      fail("event numbers across ECR");
    end
  endtask

  // ---------------------------------------------------------------------------
  // Directed: loss of lock and relock at a new offset
  // ---------------------------------------------------------------------------

  // Crossing at which a symbol acts, from the stream bit where it starts
  function automatic int act_crossing(int index);
    return symbol_start[index] / 8 + 1;
  endfunction

  task automatic expect_lock_change(int crossing, bit value, string what);
    if (crossing < 1 || crossing >= got_count) begin
      fail($sformatf("%s: crossing %0d not recorded", what, crossing));
    end else if (got_locked[crossing-1] !== !value || got_locked[crossing] !== value) begin
      fail($sformatf(
           "%s: o_locked %0b then %0b at crossing %0d",
           what,
           got_locked[crossing-1],
           got_locked[crossing],
           crossing
           ));
    end
  endtask

  task automatic expect_trigger(int index, bit value, string what);
    int crossing;
    crossing = act_crossing(index);
    if (crossing >= got_count || got_record[crossing].trigger !== value) begin
      fail($sformatf("%s: trigger at crossing %0d is not %0b", what, crossing, value));
    end
  endtask

  task automatic unlock_and_relock();
    int lock_symbol;
    int unlock_symbol;
    int relock_symbol;
    int first_trigger;
    int lost_trigger;
    int last_trigger;

    lock_count   = 8'd3;
    unlock_count = 8'd2;
    stream_clear(3);
    push_idles(4);
    repeat (3) push_symbol(CMD_SYNC);
    lock_symbol = symbol_data.size() - 1;
    push_idles(2);
    push_symbol(CMD_TRIGGER);
    first_trigger = symbol_data.size() - 1;
    push_idles(2);
    push_symbol(CMD_IDLE, 8'h81);
    push_symbol(CMD_IDLE, 8'h01);
    push_symbol(CMD_IDLE, 8'h18);
    push_symbol(CMD_IDLE, 8'h42);
    unlock_symbol = symbol_data.size() - 1;
    push_idles(2);
    push_symbol(CMD_TRIGGER);
    lost_trigger = symbol_data.size() - 1;
    push_slip(5);
    push_idles(2);
    repeat (3) push_symbol(CMD_SYNC);
    relock_symbol = symbol_data.size() - 1;
    push_idles(2);
    push_symbol(CMD_TRIGGER);
    last_trigger = symbol_data.size() - 1;
    push_idles(6);

    apply_reset(2);
    drive_stream(4);

    expect_lock_change(act_crossing(lock_symbol), 1'b1, "lock");
    expect_lock_change(act_crossing(unlock_symbol), 1'b0, "unlock");
    expect_lock_change(act_crossing(relock_symbol), 1'b1, "relock");
    expect_trigger(first_trigger, 1'b1, "locked trigger");
    expect_trigger(lost_trigger, 1'b0, "trigger while unlocked");
    expect_trigger(last_trigger, 1'b1, "trigger after relock");
    if (u_dut.align_r.candidate !== 3'(3 + 5)) begin
      fail($sformatf("relocked at offset %0d, expected %0d", u_dut.align_r.candidate, 3'(3 + 5)));
    end
  endtask

  // ---------------------------------------------------------------------------
  // Directed: upsets of the record register
  // ---------------------------------------------------------------------------

  // One bit of one copy of the record is flipped for one edge at a negedge.
  // The records must match the model and o_upset must pulse once.
  task automatic flip_record(int copy, int bit_index);
    upset_window = UPSET_WINDOW;
    upset_seen   = 1'b0;
    upset_pulses = 0;
    upsets_injected++;
    record_upsets++;
    case (copy)
      0: begin
        upset_record = u_dut.u_record.copy0_r ^ (RECORD_W'(1) << bit_index);
        force u_dut.u_record.copy0_r = upset_record;
      end
      1: begin
        upset_record = u_dut.u_record.copy1_r ^ (RECORD_W'(1) << bit_index);
        force u_dut.u_record.copy1_r = upset_record;
      end
      default: begin
        upset_record = u_dut.u_record.copy2_r ^ (RECORD_W'(1) << bit_index);
        force u_dut.u_record.copy2_r = upset_record;
      end
    endcase
    #1;
    release_upsets();
  endtask

  // One copy of the open flag of the crossing path is cleared for one edge
  task automatic flip_path();
    upset_window = UPSET_WINDOW;
    upset_seen   = 1'b0;
    upset_pulses = 0;
    upsets_injected++;
    path_upsets++;
    upset_path = ~u_dut.u_path.copy1_r;
    force u_dut.u_path.copy1_r = upset_path;
    #1;
    release_upsets();
  endtask

  // One copy of the record's reset delay or of the FIFO's write reset is
  // flipped for one edge
  task automatic flip_reset_delay(bit fifo);
    upset_window = UPSET_WINDOW;
    upset_seen   = 1'b0;
    upset_pulses = 0;
    upsets_injected++;
    delay_upsets++;
    if (fifo) begin
      upset_delay = ~u_dut.u_xing_rst.copy2_r;
      force u_dut.u_xing_rst.copy2_r = upset_delay;
    end else begin
      upset_delay = ~u_dut.u_record_rst.copy0_r;
      force u_dut.u_record_rst.copy0_r = upset_delay;
    end
    #1;
    release_upsets();
  endtask

  // The restart flag is set in each copy in a running time base, and the
  // valid flag of one copy is cleared in the crossing of a BCR
  task automatic record_upsets_directed();
    int bcrs_seen;

    lock_count   = 8'd1;
    unlock_count = 8'd2;
    bcr_value    = 14'd2000;
    stream_clear(5);
    push_symbol(CMD_SYNC);
    push_idles(60);
    push_symbol(CMD_BCR);
    push_idles(10);
    push_symbol(CMD_TRIGGER);
    push_idles(10);
    push_symbol(CMD_BCR);
    push_idles(40);

    apply_reset(2);
    bcrs_seen = 0;
    fork
      drive_stream(4);
      begin
        repeat (RECORD_DELAY + 4) @(negedge clk);
        for (int copy = 0; copy < 3; copy++) begin
          if (xing_valid !== 1'b1 || xing.restart !== 1'b0) begin
            fail("record upsets: time base not running when the restart flag is flipped");
          end
          flip_record(copy, RECORD_RESTART_BIT);
          repeat (UPSET_WINDOW + 4) @(negedge clk);
        end

        // A BCR record, its valid flag cleared in copy 2, then the BCR flag of
        // the next BCR record cleared in copy 0
        while (!(xing_valid === 1'b1 && xing.bcr === 1'b1)) @(negedge clk);
        flip_record(2, RECORD_VALID_BIT);
        bcrs_seen++;
        repeat (UPSET_WINDOW + 4) @(negedge clk);
        while (!(xing_valid === 1'b1 && xing.bcr === 1'b1)) @(negedge clk);
        flip_record(0, RECORD_BCR_BIT);
        bcrs_seen++;

        // One copy of the open flag of the crossing path
        repeat (UPSET_WINDOW + 4) @(negedge clk);
        if (u_dut.path_open_r !== 1'b1) begin
          fail("record upsets: crossing path not open when its flag is flipped");
        end
        flip_path();

        // The record and FIFO resets, which must not drop a record or close
        // the FIFO
        for (int fifo = 0; fifo < 2; fifo++) begin
          repeat (UPSET_WINDOW + 4) @(negedge clk);
          flip_reset_delay(1'(fifo));
        end
        repeat (UPSET_WINDOW + 2) @(negedge clk);
      end
    join
    if (bcrs_seen != 2) begin
      fail($sformatf("record upsets: %0d BCR records upset, expected 2", bcrs_seen));
    end
  endtask

  // ---------------------------------------------------------------------------
  // Directed: commands right after a bx reset
  // ---------------------------------------------------------------------------

  // A command that acts must reach the periphery with its record, or be
  // counted as dropped, also while the FIFO finishes its reset handshake
  int commands_acted;
  int commands_lost;
  int commands_dropped;
  int per_records_dropped;

  // The streams hold no damaged symbol, so every count is a dropped command.
  // Only a periphery reset alone may close the FIFO under a locked decoder.
  always @(posedge clk) begin
    commands_dropped += int'(rst_n && dropped_inc === 1'b1);
    per_records_dropped += int'(rst_n && xing_valid === 1'b1 && xing_ready !== 1'b1 && per_closed);
    if (rst_n && xing_valid === 1'b1 && (xing.trigger || xing.bcr || xing.ecr)) begin
      commands_acted++;
      if (xing_ready !== 1'b1 && dropped_inc !== 1'b1 && !per_closed) begin
        commands_lost++;
        fail($sformatf("command of crossing %0d neither written nor counted as dropped",
                       xing.crossing));
      end
    end
  end

  // A bx reset alone leaves the FIFO open, so no command may be dropped after
  // it. Both resets together reset the FIFO, and the path then opens only at
  // the first edge that samples it ready, also when the periphery reset is
  // held PERIPHERY_HOLD cycles past the bx reset. A bx reset alone that falls
  // while the FIFO restarts after a periphery reset alone closes the path
  // until the FIFO is ready.
  localparam int PERIPHERY_HOLD = 10;

  typedef enum int {
    RESET_BX_ALONE,
    RESET_BOTH,
    RESET_PERIPHERY_HELD,
    RESET_BX_IN_RESTART
  } reset_case_e;

  int path_crossing[reset_case_e];

  task automatic commands_after_reset();
    logic [3:0] commands[3] = '{CMD_TRIGGER, CMD_BCR, CMD_ECR};
    reset_case_e reset_case;
    reset_case = reset_case.first();
    forever begin
      for (int count = 1; count <= RESET_COMMAND_SYNCS; count++) begin
        foreach (commands[i]) begin
          int dropped_before;
          int ready_hold;
          int least;
          lock_count   = 8'(count);
          unlock_count = 8'd4;
          stream_clear(count + i);
          repeat (count) push_symbol(CMD_SYNC);
          push_symbol(commands[i]);
          push_idles(12);
          dropped_before = commands_dropped;

          // The synchronized periphery reset ends before the bx reset starts
          if (reset_case == RESET_BX_IN_RESTART) begin
            fifo_open_cycles = FIFO_OPEN_CYCLES;
            per_rst_n        = 1'b0;
            repeat (2) @(negedge clk);
            per_rst_n = 1'b1;
            repeat (PER_SYNC_STAGES + 1) @(negedge clk);
          end

          ready_hold = (reset_case == RESET_BX_IN_RESTART) ? 2 * FIFO_OPEN_CYCLES
                                                           : FIFO_OPEN_CYCLES;
          apply_reset(2, reset_case inside {RESET_BOTH, RESET_PERIPHERY_HELD}, ready_hold);
          if (reset_case == RESET_PERIPHERY_HELD) begin
            per_rst_n = 1'b0;
          end
          fork
            drive_stream(4);
            if (reset_case == RESET_PERIPHERY_HELD) begin
              repeat (PERIPHERY_HOLD) @(negedge clk);
              per_rst_n = 1'b1;
            end
          join

          least = (reset_case == RESET_PERIPHERY_HELD) ? PERIPHERY_HOLD + 1
                                                       : PATH_OPEN_CROSSING + 1;
          if (reset_case == RESET_BX_ALONE) begin
            if (commands_dropped != dropped_before) begin
              fail($sformatf("command dropped after a bx reset alone, %0d SYNCs", count));
            end
            if (path_open_crossing != PATH_OPEN_CROSSING) begin
              fail($sformatf("crossing path open at crossing %0d after a bx reset alone",
                             path_open_crossing));
            end
          end else if (path_open_crossing < least) begin
            fail($sformatf("crossing path open at crossing %0d in case %s", path_open_crossing,
                           reset_case.name()));
          end
          path_crossing[reset_case] = path_open_crossing;
        end
      end
      if (reset_case == reset_case.last()) break;
      reset_case = reset_case.next();
    end
  endtask

  // ---------------------------------------------------------------------------
  // Directed: commands in the last two crossings of a time base
  // ---------------------------------------------------------------------------

  // A command that acts at the last crossing sampled before the bx reset, or
  // at the one before it, belongs to the running time base. Its record must
  // be written with the old number and without the restart flag, and the
  // first record of the new time base must carry both.
  int tail_runs;

  task automatic tail_commands();
    logic [3:0] commands[3] = '{CMD_TRIGGER, CMD_BCR, CMD_ECR};
    int lengths[4] = '{1, 2, 3, 7};
    foreach (lengths[l]) begin
      int length;
      length = lengths[l];
      foreach (commands[c]) begin
        for (int early = 0; early < 2; early++) begin
          int       offset;
          int       act;
          int       written;
          oq_base_t old_base;

          offset       = (3 * length + 2 * c + early) % 8;
          lock_count   = 8'd2;
          unlock_count = 8'd4;
          bcr_value    = 14'(1000 + 100 * c);

          // Running time base, with the command at crossing R - early
          stream_clear(offset);
          repeat (2) push_symbol(CMD_SYNC);
          push_idles(PATH_OPEN_CROSSING + 2);
          push_symbol(CMD_TRIGGER);
          push_idles(3);
          push_symbol(commands[c]);
          act = act_crossing(symbol_data.size() - 1);
          push_idles(2);
          apply_reset(2, 0, FIFO_OPEN_CYCLES);
          drive_words(act + early + 1);
          check_early_lock(length);

          old_base = m_base;
          written  = tail_commands_written;
          hold_reset(length, 0, FIFO_OPEN_CYCLES);

          // New time base
          stream_clear(offset);
          repeat (2) push_symbol(CMD_SYNC);
          push_idles(PATH_OPEN_CROSSING + 2);
          push_symbol(CMD_TRIGGER);
          push_idles(4);
          drive_stream(4);

          if (tail_commands_written != written + 1) begin
            fail($sformatf("tail: %0d written records of command %0h at crossing R-%0d, reset %0d",
                           tail_commands_written - written, commands[c], early, length));
          end
          if (got_count == 0 || got_record[0].restart !== 1'b1 ||
              got_record[0].base !== oq_base_t'(old_base + 1'b1)) begin
            fail("tail: first record of the new time base without the restart flag or number");
          end
          check_early_lock(length);
          tail_runs++;
        end
      end
    end
    $display("tail runs %0d, path open at crossing %0d", tail_runs, path_open_crossing);
  endtask

  // The FIFO stays open through a bx reset alone, so the path is open from
  // PATH_OPEN_CROSSING, and the lock of the two SYNCs that start the stream
  // takes effect at once
  task automatic check_early_lock(int length);
    if (path_open_crossing != PATH_OPEN_CROSSING) begin
      fail($sformatf("tail: crossing path open at crossing %0d after a reset of %0d, expected %0d",
                     path_open_crossing, length, PATH_OPEN_CROSSING));
    end
    if (first_locked_edge != act_crossing(1) + LOCK_DELAY) begin
      fail($sformatf("tail: o_locked at edge %0d after a reset of %0d, expected %0d",
                     first_locked_edge, length, act_crossing(1) + LOCK_DELAY));
    end
  endtask

  // ---------------------------------------------------------------------------
  // Directed: periphery reset alone
  // ---------------------------------------------------------------------------

  // The number is kept through a periphery reset alone, while records flow
  // and after a bx reset, and through a periphery reset that overlaps a bx
  // reset for one cycle only. The number is checked every cycle against the
  // model, which steps it at each bx reset and clears it only at an overlap
  // of four cycles.
  int per_resets_alone;
  int base_kept_nonzero;

  // A locked decoder stays locked, with its path open, while the FIFO is
  // closed by the periphery reset and until the FIFO reopens
  int per_paths_checked;

  task automatic periphery_pulse(int delay, int length);
    bit was_locked;
    repeat (delay) @(negedge clk);
    was_locked       = (rst_n === 1'b1 && locked === 1'b1);
    fifo_open_cycles = FIFO_OPEN_CYCLES;
    per_rst_n        = 1'b0;
    repeat (length) @(negedge clk);
    per_rst_n = 1'b1;
    per_resets_alone++;
    base_kept_nonzero += int'(m_base != '0);
    if (was_locked) begin
      do begin
        if (locked !== 1'b1 || u_dut.path_open_r !== 1'b1) begin
          fail("periphery reset alone: decoder unlocked or crossing path closed");
        end
        @(negedge clk);
      end while (xing_ready !== 1'b1);
      per_paths_checked++;
    end
  endtask

  task automatic periphery_reset_alone();
    lock_count   = 8'd2;
    unlock_count = 8'd4;
    bcr_value    = 14'd7;

    for (int pass = 0; pass < 4; pass++) begin
      stream_clear(pass);
      repeat (4) push_symbol(CMD_SYNC);
      repeat (30) begin
        push_symbol(CMD_TRIGGER);
        push_idles(2);
      end
      apply_reset(2);
      fork
        drive_stream(4);
        periphery_pulse(10 + 5 * pass, 1 + 6 * pass);
      join
    end

    // One cycle of overlap
    stream_clear(0);
    repeat (4) push_symbol(CMD_SYNC);
    push_idles(40);
    fork
      apply_reset(4);
      periphery_pulse(2, 1);
    join
    drive_stream(4);

    // One synchronizer upset in every run, besides the drawn ones
    stream_clear(0);
    repeat (4) push_symbol(CMD_SYNC);
    push_idles(30);
    apply_reset(2);
    fork
      drive_stream(4);
      begin
        repeat (10) @(negedge clk);
        upset_window = UPSET_WINDOW;
        upset_seen   = 1'b0;
        upset_pulses = 0;
        upsets_injected++;
        inject_sync_upset();
        #1;
        release_upsets();
      end
    join
  endtask

  // ---------------------------------------------------------------------------
  // Random: errors, slips, unlock and relock, resets
  // ---------------------------------------------------------------------------

  task automatic random_stream(int run);
    int offset;
    offset = $urandom_range(0, 7);
    stream_clear(offset);
    lock_count   = 8'($urandom_range(0, 6));
    unlock_count = 8'($urandom_range(0, 6));
    bcr_value    = 14'($urandom());
    if (run % 4 == 3) begin
      lock_count   = 8'($urandom_range(100, 255));
      unlock_count = 8'($urandom_range(0, 2));
    end

    while (symbol_data.size() < RANDOM_LENGTH) begin
      int choice;
      choice = $urandom_range(0, 99);
      if (choice < 4) begin
        repeat ($urandom_range(1, 10)) push_symbol(CMD_SYNC);
      end else if (choice < 6) begin
        push_slip($urandom_range(1, 7));
      end else if (choice < 10) begin
        push_symbol(4'($urandom()), random_flips(2));
      end else if (choice < 12) begin
        repeat ($urandom_range(1, 8)) push_symbol(4'($urandom()), random_flips(2));
      end else if (choice < 17) begin
        push_symbol(4'($urandom()), random_flips(1));
      end else if (choice < 30) begin
        push_symbol(4'($urandom()));
      end else if (choice < 40) begin
        logic [3:0] commands[4] = '{CMD_TRIGGER, CMD_BCR, CMD_ECR, CMD_CAL};
        push_symbol(commands[$urandom_range(0, 3)]);
      end else begin
        push_idles($urandom_range(1, 4));
      end
    end

    apply_reset($urandom_range(1, 6), run % 4 == 2, (run % 2 == 1) ? $urandom_range(1, 8) : 0);
    fork
      begin
        repeat ($urandom_range(
            1, 30
        )) begin
          repeat ($urandom_range(50, 400)) @(negedge clk);
          bcr_value = 14'($urandom());
        end
      end
      if (run % 2 == 0) begin
        inject_upsets(6);

        // Drawn from the run number, so that the other draws stay as they were
        repeat (100 + 10 * run) @(negedge clk);
        flip_record(run % 3, (13 * run + 5) % RECORD_W);
      end
    join_none
    drive_stream(4);
    disable fork;
    release_upsets();

    // A short reset in the middle of traffic
    if (run % 3 == 1) begin
      apply_reset(1);
      stream_clear(offset);
      repeat (6) push_symbol(CMD_SYNC);
      push_symbol(CMD_TRIGGER);
      push_idles(4);
      drive_stream(4);
    end
  endtask

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------

  initial begin
    errors       = 0;
    cycles       = 0;
    rst_n        = 1'b0;
    per_rst_n    = 1'b0;
    xing_ready   = 1'b0;
    m_base       = '0;
    m_restart_pending = 1;
    tail_edges   = 0;
    fifo_open_cycles = 0;
    fastcmd      = '0;
    lock_count   = 8'd4;
    unlock_count = 8'd4;
    bcr_value    = '0;
    edge_index   = 0;
    model_reset();
    repeat (PER_SYNC_EDGES + 1) @(negedge clk);
    per_rst_n = 1'b1;

    // The directed tests start from a bx reset alone, so the periphery leaves
    // the power-up reset first and the FIFO opens before the bx domain runs
    if ($test$plusargs("tail_commands") || $test$plusargs("reset_commands")) begin
      while (xing_ready !== 1'b1) @(negedge clk);
    end

    if ($test$plusargs("tail_commands")) begin
      tail_commands();
      apply_reset(2);
      repeat (2) @(negedge clk);
      if (tail_runs != 24 || tail_records < 2 * tail_runs) begin
        fail($sformatf("%0d tail runs with %0d records after the reset edge", tail_runs,
                       tail_records));
      end
      $display(errors == 0 ? "TEST PASSED" : $sformatf("TEST FAILED: %0d mismatches", errors));
      $finish;
    end

    if ($test$plusargs("reset_commands")) begin
      commands_after_reset();
      $display("commands after a bx reset %0d, lost %0d, counted as dropped %0d", commands_acted,
               commands_lost, commands_dropped);
      foreach (path_crossing[c]) begin
        $display("crossing path open at crossing %0d in case %s", path_crossing[c], c.name());
      end
      if (commands_acted == 0) fail("no command acted after a bx reset");
      if (commands_dropped == 0) fail("no command counted as dropped before the FIFO opened");
      if (path_crossing.num() != 4) fail("a reset case was not run");
      $display(errors == 0 ? "TEST PASSED" : $sformatf("TEST FAILED: %0d mismatches", errors));
      $finish;
    end

    isolated_commands();
    labels_and_events();
    unlock_and_relock();
    periphery_reset_alone();
    for (int run = 0; run < RANDOM_RUNS; run++) begin
      random_stream(run);
    end
    record_upsets_directed();

    apply_reset(2);
    repeat (2) @(negedge clk);

    $display("periphery resets alone %0d, with a nonzero number %0d, synchronizer upsets %0d",
             per_resets_alone, base_kept_nonzero, sync_upsets);
    $display("record upsets %0d, path upsets %0d, reset delay upsets %0d", record_upsets,
             path_upsets, delay_upsets);
    $display("records after a bx reset edge %0d", tail_records);
    $display("periphery resets alone with the path checked %0d, records dropped by the FIFO %0d",
             per_paths_checked, per_records_dropped);
    $display("locks %0d unlocks %0d moves %0d corrected %0d dropped %0d/%0d", seen_lock,
             seen_unlock, seen_move, seen_corrected, seen_dropped_locked, seen_dropped_unlocked);
    $display("triggers %0d BCR %0d ECR %0d CAL %0d", seen_trigger, seen_bcr, seen_ecr, seen_cal);
    $display("upsets injected %0d, flagged %0d, CAL flipped high %0d and low %0d", upsets_injected,
             upsets_flagged, cal_upsets_high, cal_upsets_low);
    $display("time-base steps %0d, records with the restart flag held %0d", seen_base_step,
             seen_restart_held);

    if (seen_lock == 0 || seen_unlock == 0 || seen_move == 0 || seen_corrected == 0 ||
        seen_dropped_locked == 0 || seen_dropped_unlocked == 0 || seen_trigger == 0 ||
        seen_bcr == 0 || seen_ecr == 0 || seen_cal == 0 || upsets_injected == 0 ||
        seen_restart_held == 0 || seen_base_step < 4 || cal_upsets_high == 0 || cal_upsets_low == 0) begin
      fail("a scenario was not reached");
    end
    if (sync_upsets == 0 || per_resets_alone < 3 || base_kept_nonzero == 0 ||
        per_paths_checked < 4 || per_records_dropped == 0) begin
      fail("a periphery-reset scenario was not reached");
    end
    if (record_upsets < 5) begin
      fail($sformatf("%0d record upsets, expected 5 or more", record_upsets));
    end
    if (path_upsets == 0) begin
      fail("no upset of the open flag of the crossing path");
    end
    if (delay_upsets != 2) begin
      fail($sformatf("%0d upsets of the reset delays, expected 2", delay_upsets));
    end
    if (tail_records == 0) begin
      fail("no record offered after a bx reset edge");
    end
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED: %0d mismatches", errors);
    end
    $finish;
  end

  initial begin
    assert (LOCK_DELAY <= LOCK_BOUND)
    else $fatal(1, "lock delay beyond the specified bound");
  end

endmodule

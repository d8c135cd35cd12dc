// =============================================================================
// oq_fastcmd.sv : fast-command aligner, decoder and time base
// =============================================================================

module oq_fastcmd
  import oq_pkg::*;
(
    input  logic                   i_clk,
    input  logic                   i_rst_n,
    input  logic                   i_per_rst_n,
    input  logic     [        7:0] i_fastcmd,
    input  logic     [        7:0] i_lock_count,
    input  logic     [        7:0] i_unlock_count,
    input  logic     [LABEL_W-1:0] i_bcr_value,
    output oq_time_t               o_crossing,
    output oq_base_t               o_base,
    output logic                   o_xing_valid,
    output oq_xing_t               o_xing,
    input  logic                   i_xing_ready,
    output logic                   o_xing_rst_n,
    output logic                   o_locked,
    output logic                   o_cal,
    output logic                   o_corrected_inc,
    output logic                   o_dropped_inc,
    output logic                   o_trigger_inc,
    output logic                   o_bcr_inc,
    output logic                   o_ecr_inc,
    output logic                   o_upset
);

  // ---------------------------------------------------------------------------
  // Constants and types
  // ---------------------------------------------------------------------------

  localparam int SYMBOL_W = 8;
  localparam int OFFSETS = 8;
  localparam int ALIGN_OFFSET_W = 3;
  localparam int SPAN_W = SYMBOL_W + OFFSETS - 1;
  localparam int RUN_W = 8;

  localparam logic [SYMBOL_W-1:0] SYNC_WORD = cmd_encode(CMD_SYNC);

  typedef struct packed {
    logic                locked;
    logic [ALIGN_OFFSET_W-1:0] candidate;
    logic [RUN_W-1:0]    lock_run;
    logic [RUN_W-1:0]    unlock_run;
  } align_t;

  typedef struct packed {
    logic               started;
    logic               restart;
    oq_label_t          label;
    logic [EVENT_W-1:0] event_number;
  } sequence_t;

  typedef struct packed {
    logic     running;
    oq_base_t base;
  } base_state_t;

  localparam align_t ALIGN_RESET = '0;
  localparam sequence_t SEQUENCE_RESET = '{started: 1'b0, restart: 1'b1, default: '0};

  // Symbol decode
  typedef struct packed {
    logic       corrected;
    logic       uncorrectable;
    logic [3:0] data;
  } decoded_t;

  function automatic decoded_t secded_decode(logic [SYMBOL_W-1:0] word);
    decoded_t       result;
    logic     [2:0] syndrome;
    logic           parity;

    syndrome[0]          = word[1] ^ word[3] ^ word[5] ^ word[7];
    syndrome[1]          = word[2] ^ word[3] ^ word[6] ^ word[7];
    syndrome[2]          = word[4] ^ word[5] ^ word[6] ^ word[7];
    parity               = ^word;

    // A single error flips the bit the syndrome points at, or the parity bit
    result.corrected     = parity;
    result.uncorrectable = (syndrome != '0) && !parity;
    result.data[0]       = word[3] ^ (parity && (syndrome == 3'd3));
    result.data[1]       = word[5] ^ (parity && (syndrome == 3'd5));
    result.data[2]       = word[6] ^ (parity && (syndrome == 3'd6));
    result.data[3]       = word[7] ^ (parity && (syndrome == 3'd7));
    return result;
  endfunction

  // ---------------------------------------------------------------------------
  // Triplicated state
  // ---------------------------------------------------------------------------

  oq_time_t  crossing_r;
  oq_time_t  crossing_nxt;
  align_t    align_r;
  align_t    align_nxt;
  sequence_t sequence_r;
  sequence_t sequence_nxt;
  logic      crossing_mismatch;
  logic      align_mismatch;
  logic      sequence_mismatch;

  oq_tmr_reg #(
      .WIDTH       (TIME_W),
      .RESET_VALUE ('0),
      .SELF_CORRECT(1'b1)
  ) u_crossing (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_load    (1'b1),
      .i_d       (crossing_nxt),
      .o_value   (crossing_r),
      .o_mismatch(crossing_mismatch)
  );

  oq_tmr_reg #(
      .WIDTH       ($bits(align_t)),
      .RESET_VALUE (ALIGN_RESET),
      .SELF_CORRECT(1'b1)
  ) u_align (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_load    (1'b1),
      .i_d       (align_nxt),
      .o_value   (align_r),
      .o_mismatch(align_mismatch)
  );

  oq_tmr_reg #(
      .WIDTH       ($bits(sequence_t)),
      .RESET_VALUE (SEQUENCE_RESET),
      .SELF_CORRECT(1'b1)
  ) u_sequence (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_load    (1'b1),
      .i_d       (sequence_nxt),
      .o_value   (sequence_r),
      .o_mismatch(sequence_mismatch)
  );

  assign crossing_nxt = crossing_r + oq_time_t'(1);

  // ---------------------------------------------------------------------------
  // Input words
  // ---------------------------------------------------------------------------

  logic [SYMBOL_W-1:0] word_r;
  logic [SYMBOL_W-1:0] word_prev_r;
  logic [  SPAN_W-1:0] window;

  // Words sampled in reset read as IDLE, which is the all-zero codeword
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      word_r      <= '0;
      word_prev_r <= '0;
    end else begin
      word_r      <= i_fastcmd;
      word_prev_r <= word_r;
    end
  end

  assign window = {word_r[SYMBOL_W-2:0], word_prev_r};

  // ---------------------------------------------------------------------------
  // SYNC search over all offsets
  // ---------------------------------------------------------------------------

  logic [ OFFSETS-1:0] sync_hit;
  logic                sync_any;
  logic [ALIGN_OFFSET_W-1:0] sync_lowest;

  always_comb begin
    for (int k = 0; k < OFFSETS; k++) begin
      sync_hit[k] = (window[k+:SYMBOL_W] == SYNC_WORD);
    end

    sync_any    = |sync_hit;
    sync_lowest = '0;
    for (int k = OFFSETS - 1; k >= 0; k--) begin
      if (sync_hit[k]) begin
        sync_lowest = ALIGN_OFFSET_W'(k);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Decode at the candidate offset
  // ---------------------------------------------------------------------------

  logic     [SYMBOL_W-1:0] symbol;
  decoded_t                decoded;
  logic                    is_command;

  assign symbol  = window[{1'b0, align_r.candidate}+:SYMBOL_W];
  assign decoded = secded_decode(symbol);

  always_comb begin
    case (decoded.data)
      CMD_TRIGGER, CMD_BCR, CMD_ECR, CMD_CAL: is_command = !decoded.uncorrectable;
      default:                                is_command = 1'b0;
    endcase
  end

  // ---------------------------------------------------------------------------
  // Lock and unlock
  // ---------------------------------------------------------------------------

  logic [RUN_W:0] lock_target;
  logic [RUN_W:0] unlock_target;
  logic [RUN_W:0] lock_run_inc;
  logic [RUN_W:0] unlock_run_inc;

  assign lock_target    = (i_lock_count == '0) ? (RUN_W + 1)'(1) : {1'b0, i_lock_count};
  assign unlock_target  = (i_unlock_count == '0) ? (RUN_W + 1)'(1) : {1'b0, i_unlock_count};
  assign lock_run_inc   = {1'b0, align_r.lock_run} + (RUN_W + 1)'(1);
  assign unlock_run_inc = {1'b0, align_r.unlock_run} + (RUN_W + 1)'(1);

  always_comb begin
    align_nxt = align_r;

    if (!align_r.locked) begin
      if (sync_hit[align_r.candidate]) begin
        if (lock_run_inc >= lock_target) begin
          align_nxt.locked     = 1'b1;
          align_nxt.lock_run   = '0;
          align_nxt.unlock_run = '0;
        end else begin
          align_nxt.lock_run = lock_run_inc[RUN_W-1:0];
        end
      end else if (sync_any) begin
        // The SYNC that moves the candidate is the first of the new run
        align_nxt.candidate = sync_lowest;
        if (lock_target == (RUN_W + 1)'(1)) begin
          align_nxt.locked     = 1'b1;
          align_nxt.lock_run   = '0;
          align_nxt.unlock_run = '0;
        end else begin
          align_nxt.lock_run = RUN_W'(1);
        end
      end else begin
        align_nxt.lock_run = '0;
      end
    end else if (decoded.uncorrectable) begin
      if (unlock_run_inc >= unlock_target) begin
        align_nxt.locked     = 1'b0;
        align_nxt.lock_run   = '0;
        align_nxt.unlock_run = '0;
      end else begin
        align_nxt.unlock_run = unlock_run_inc[RUN_W-1:0];
      end
    end else begin
      align_nxt.unlock_run = '0;
    end
  end

  // ---------------------------------------------------------------------------
  // Record and FIFO resets
  // ---------------------------------------------------------------------------

  // The record register takes the bx reset one edge after the rest of the
  // unit, so that it still forms the record of the crossing sampled at the
  // first reset edge. The delay is voted, because an upset would drop a record.
  logic record_rst_n;
  logic record_rst_mismatch;

  oq_tmr_reg #(
      .WIDTH       (1),
      .RESET_VALUE (1'b0),
      .SELF_CORRECT(1'b1)
  ) u_record_rst (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_load    (1'b1),
      .i_d       (1'b1),
      .o_value   (record_rst_n),
      .o_mismatch(record_rst_mismatch)
  );

  // Periphery reset in the bx domain
  logic per_rst_n;
  logic per_rst_mismatch;
  logic both_reset;

  oq_tmr_reset_sync #(
      .STAGES(2)
  ) u_per_rst_sync (
      .i_clk     (i_clk),
      .i_d       (i_per_rst_n),
      .o_value   (per_rst_n),
      .o_mismatch(per_rst_mismatch)
  );

  assign both_reset = !i_rst_n && !per_rst_n;

  // The FIFO's write side is reset only while both resets are asserted. The
  // records carry their own time-base number and restart flag, so a bx reset
  // alone leaves the FIFO open, and a periphery reset restarts it from the
  // read side. The reset is registered so that its tree starts from a flop,
  // and voted because an upset would close the FIFO.
  logic overlap_rst_n;
  logic xing_rst_n;
  logic xing_rst_mismatch;

  assign overlap_rst_n = !both_reset;

  oq_tmr_reg #(
      .WIDTH       (1),
      .RESET_VALUE (1'b0),
      .SELF_CORRECT(1'b1)
  ) u_xing_rst (
      .i_clk     (i_clk),
      .i_rst_n   (overlap_rst_n),
      .i_load    (1'b1),
      .i_d       (1'b1),
      .o_value   (xing_rst_n),
      .o_mismatch(xing_rst_mismatch)
  );

  assign o_xing_rst_n = xing_rst_n;

  // ---------------------------------------------------------------------------
  // Crossing path
  // ---------------------------------------------------------------------------

  // The decoder counts itself locked only once the FIFO has been ready since
  // the bx reset and the FIFO's own write reset, so that a command before
  // then is counted as dropped. After a bx reset alone the FIFO is still
  // ready and the path opens at the first edge out of reset.
  logic path_open_r;
  logic path_open_nxt;
  logic path_rst_n;
  logic path_mismatch;
  logic locked;

  assign path_open_nxt = path_open_r || i_xing_ready;
  assign path_rst_n    = i_rst_n && xing_rst_n;

  oq_tmr_reg #(
      .WIDTH       (1),
      .RESET_VALUE (1'b0),
      .SELF_CORRECT(1'b1)
  ) u_path (
      .i_clk     (i_clk),
      .i_rst_n   (path_rst_n),
      .i_load    (1'b1),
      .i_d       (path_open_nxt),
      .o_value   (path_open_r),
      .o_mismatch(path_mismatch)
  );

  assign locked = align_r.locked && path_open_r;

  // ---------------------------------------------------------------------------
  // Command of this crossing
  // ---------------------------------------------------------------------------

  logic     act_trigger;
  logic     act_bcr;
  logic     act_ecr;
  logic     act_cal;
  logic     count_corrected;
  logic     count_dropped;
  oq_time_t window_crossing;

  assign act_trigger = locked && is_command && (decoded.data == CMD_TRIGGER);
  assign act_bcr = locked && is_command && (decoded.data == CMD_BCR);
  assign act_ecr = locked && is_command && (decoded.data == CMD_ECR);
  assign act_cal = locked && is_command && (decoded.data == CMD_CAL);

  assign count_corrected = sequence_r.started && locked && decoded.corrected;
  assign count_dropped = sequence_r.started && (locked ? decoded.uncorrectable : is_command);

  // The window was sampled one edge ago, so its crossing is one behind the counter
  assign window_crossing = crossing_r - oq_time_t'(1);

  // ---------------------------------------------------------------------------
  // Label and event number
  // ---------------------------------------------------------------------------

  oq_label_t               label;
  logic      [EVENT_W-1:0] event_number;

  always_comb begin
    sequence_nxt         = sequence_r;
    sequence_nxt.started = 1'b1;

    label                = act_bcr ? i_bcr_value : sequence_r.label;
    event_number         = act_ecr ? '0 : sequence_r.event_number;

    if (sequence_r.started) begin
      sequence_nxt.restart      = 1'b0;
      sequence_nxt.label        = label + oq_label_t'(1);
      sequence_nxt.event_number = act_trigger ? event_number + EVENT_W'(1) : event_number;
    end
  end

  // ---------------------------------------------------------------------------
  // Time-base number
  // ---------------------------------------------------------------------------

  // The number counts bx resets, so it is kept through the bx reset, and
  // through a periphery reset alone as the start queues and gaps of the ends
  // of column are, so that a kept record cannot take the number of a later
  // time base. Only CLEAR_OVERLAP cycles of overlap of both resets clear it.
  // An end of column clears its kept state after one cycle of overlap, and
  // its own synchronizer can see an overlap up to two cycles shorter than
  // this one does, so the number is never cleared without that state.
  localparam int CLEAR_OVERLAP = 3;

  logic [CLEAR_OVERLAP-2:0] overlap_r;
  logic                     base_rst_n;
  base_state_t              base_r;
  base_state_t              base_nxt;
  logic                     base_mismatch;

  // Overlap history, settled like the synchronizer inside the power-up reset
  always_ff @(posedge i_clk) begin
    overlap_r <= {overlap_r[CLEAR_OVERLAP-3:0], both_reset};
  end

  assign base_rst_n = !(both_reset && (&overlap_r));

  // Steps in the first cycle of every bx reset
  always_comb begin
    base_nxt         = base_r;
    base_nxt.running = i_rst_n;
    if (!i_rst_n && base_r.running) begin
      base_nxt.base = base_r.base + 1'b1;
    end
  end

  oq_tmr_reg #(
      .WIDTH       ($bits(base_state_t)),
      .RESET_VALUE ('0),
      .SELF_CORRECT(1'b1)
  ) u_base (
      .i_clk     (i_clk),
      .i_rst_n   (base_rst_n),
      .i_load    (1'b1),
      .i_d       (base_nxt),
      .o_value   (base_r),
      .o_mismatch(base_mismatch)
  );

  assign o_base = base_r.base;

  // ---------------------------------------------------------------------------
  // Record and count increments
  // ---------------------------------------------------------------------------

  // The record steers the time base of the periphery, so it is voted like the
  // state. It carries its own time-base number, because the number steps at
  // the edge that forms the record of the last crossing.
  typedef struct packed {
    logic               valid;
    oq_time_t           crossing;
    oq_label_t          label;
    oq_base_t           base;
    logic [EVENT_W-1:0] event_number;
    logic               restart;
    logic               trigger;
    logic               bcr;
    logic               ecr;
  } record_t;

  record_t record_nxt;
  record_t record_r;
  logic    record_mismatch;
  logic    cal_mismatch;

  always_comb begin
    record_nxt.valid        = sequence_r.started;
    record_nxt.crossing     = window_crossing;
    record_nxt.label        = label;
    record_nxt.base         = base_r.base;
    record_nxt.event_number = event_number;
    record_nxt.restart      = sequence_r.restart;
    record_nxt.trigger      = act_trigger;
    record_nxt.bcr          = act_bcr;
    record_nxt.ecr          = act_ecr;
  end

  oq_tmr_reg #(
      .WIDTH       ($bits(record_t)),
      .RESET_VALUE ('0),
      .SELF_CORRECT(1'b1)
  ) u_record (
      .i_clk     (i_clk),
      .i_rst_n   (record_rst_n),
      .i_load    (1'b1),
      .i_d       (record_nxt),
      .o_value   (record_r),
      .o_mismatch(record_mismatch)
  );

  assign o_xing_valid = record_r.valid;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_corrected_inc <= 1'b0;
      o_dropped_inc   <= 1'b0;
    end else begin
      o_corrected_inc <= count_corrected;
      o_dropped_inc   <= count_dropped;
    end
  end

  // CAL starts a test-pulse sequence, so it is voted like the state
  oq_tmr_reg #(
      .WIDTH       (1),
      .RESET_VALUE (1'b0),
      .SELF_CORRECT(1'b1)
  ) u_cal (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_load    (1'b1),
      .i_d       (act_cal),
      .o_value   (o_cal),
      .o_mismatch(cal_mismatch)
  );

  // The record formed at the first reset edge is not counted, because the
  // counter bank is cleared at that edge and can leave its reset at the next
  assign o_trigger_inc = record_r.valid && record_r.trigger && record_rst_n;
  assign o_bcr_inc     = record_r.valid && record_r.bcr && record_rst_n;
  assign o_ecr_inc     = record_r.valid && record_r.ecr && record_rst_n;
  assign o_crossing    = crossing_r;
  assign o_locked      = locked;

  // ---------------------------------------------------------------------------
  // Restart flag
  // ---------------------------------------------------------------------------

  // The flag is held until a record is written, because the FIFO can still be
  // closed by a periphery reset or its handshake when the first record of a
  // time base is offered. It is set by the record reset, after the last record
  // of the old time base has been formed.
  logic restart_pending_r;
  logic restart_pending_nxt;
  logic restart_mismatch;

  assign restart_pending_nxt = restart_pending_r && !(o_xing_valid && i_xing_ready);

  oq_tmr_reg #(
      .WIDTH       (1),
      .RESET_VALUE (1'b1),
      .SELF_CORRECT(1'b1)
  ) u_restart (
      .i_clk     (i_clk),
      .i_rst_n   (record_rst_n),
      .i_load    (1'b1),
      .i_d       (restart_pending_nxt),
      .o_value   (restart_pending_r),
      .o_mismatch(restart_mismatch)
  );

  always_comb begin
    o_xing.crossing     = record_r.crossing;
    o_xing.label        = record_r.label;
    o_xing.base         = record_r.base;
    o_xing.event_number = record_r.event_number;
    o_xing.restart      = record_r.restart || restart_pending_r;
    o_xing.trigger      = record_r.trigger;
    o_xing.bcr          = record_r.bcr;
    o_xing.ecr          = record_r.ecr;
  end

  // ---------------------------------------------------------------------------
  // Upsets
  // ---------------------------------------------------------------------------

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_upset <= 1'b0;
    end else begin
      o_upset <= crossing_mismatch || align_mismatch || sequence_mismatch || base_mismatch
               || per_rst_mismatch || restart_mismatch || cal_mismatch || record_mismatch
               || path_mismatch || record_rst_mismatch || xing_rst_mismatch;
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  // First-edge guard
  logic past_valid;

  oq_assert_start u_assert_start (
      .i_clk       (i_clk),
      .o_past_valid(past_valid)
  );

  // The periphery-reset synchronizer has no reset, so the FIFO's write reset
  // is known only from the fourth edge
  localparam int SETTLE_EDGES = 4;

  logic [SETTLE_EDGES-1:0] settled;

  logic write_checked;

  oq_assert_start #(
      .EDGES(SETTLE_EDGES)
  ) u_settle_start (
      .i_clk       (i_clk),
      .o_past_valid(settled)
  );

  assign write_checked = xing_rst_n && settled[SETTLE_EDGES-1];

  // The record checks run while the FIFO's write side is out of reset, which
  // a bx reset alone leaves open. The record register is cleared at an edge
  // that samples record_rst_n low, so a record is followed by the next only
  // where it is high.
  property p_one_command;
    @(posedge i_clk) disable iff (!$sampled(write_checked) || !xing_rst_n)
      $onehot0(
        {o_xing.trigger, o_xing.bcr, o_xing.ecr, o_cal}
    );
  endproperty
  a_one_command :
  assert property (p_one_command)
  else $error("oq_fastcmd: more than one command in a crossing");

  property p_record_every_crossing;
    @(posedge i_clk) disable iff (!$sampled(write_checked) || !xing_rst_n)
      o_xing_valid && record_rst_n |=> o_xing_valid && (o_xing.crossing == $past(
        o_xing.crossing
    ) + oq_time_t'(1));
  endproperty
  a_record_every_crossing :
  assert property (p_record_every_crossing)
  else $error("oq_fastcmd: crossing records not consecutive");

  // The counter is read one edge back, because it is cleared at the edge that
  // forms the record of the last crossing of a time base
  property p_fixed_latency;
    @(posedge i_clk) disable iff (!$sampled(write_checked) || !xing_rst_n)
      o_xing_valid |-> (o_xing.crossing == $past(crossing_r) - oq_time_t'(1));
  endproperty
  a_fixed_latency :
  assert property (p_fixed_latency)
  else $error("oq_fastcmd: record latency changed");

  property p_label_step;
    @(posedge i_clk) disable iff (!$sampled(write_checked) || !xing_rst_n)
      o_xing_valid && record_rst_n && !o_xing.bcr |=> o_xing.bcr
                                      || (o_xing.label == $past(
        o_xing.label
    ) + oq_label_t'(1));
  endproperty
  a_label_step :
  assert property (p_label_step)
  else $error("oq_fastcmd: label did not step by one");

  property p_restart_once;
    @(posedge i_clk) disable iff (!$sampled(write_checked) || !xing_rst_n)
      o_xing_valid && i_xing_ready && record_rst_n |=> !o_xing.restart;
  endproperty
  a_restart_once :
  assert property (p_restart_once)
  else $error("oq_fastcmd: restart flag after the first written record");

  // A record offered in the two edges after the bx reset keeps the number of
  // its time base, and carries the restart flag only as the first record of
  // that time base or behind one that was not written
  property p_tail_record;
    @(posedge i_clk) disable iff (!$sampled(write_checked) || !xing_rst_n)
      o_xing_valid && !(i_rst_n && record_rst_n) |-> (o_xing.base == $past(o_base))
        && (!o_xing.restart || (o_xing.crossing == '0) || $past(o_xing_valid && o_xing.restart));
  endproperty
  a_tail_record :
  assert property (p_tail_record)
  else $error("oq_fastcmd: last record of a time base changed by the bx reset");

  property p_tail_not_counted;
    @(posedge i_clk) disable iff (!$sampled(past_valid))
      !record_rst_n |-> !(o_trigger_inc || o_bcr_inc || o_ecr_inc);
  endproperty
  a_tail_not_counted :
  assert property (p_tail_not_counted)
  else $error("oq_fastcmd: count increment after the bx reset");

  property p_write_reset_overlap;
    @(posedge i_clk) disable iff (!$sampled(settled[SETTLE_EDGES-1]))
      xing_rst_n == !$past(both_reset);
  endproperty
  a_write_reset_overlap :
  assert property (p_write_reset_overlap)
  else $error("oq_fastcmd: FIFO write reset outside an overlap of both resets");

  property p_path_from_ready;
    @(posedge i_clk) disable iff (!$sampled(past_valid))
      $rose(path_open_r) |-> $past(i_xing_ready && i_rst_n && xing_rst_n);
  endproperty
  a_path_from_ready :
  assert property (p_path_from_ready)
  else $error("oq_fastcmd: crossing path opened without a ready FIFO out of reset");

  property p_commands_only_locked;
    @(posedge i_clk) disable iff (!$sampled(i_rst_n) || !i_rst_n || !$sampled(past_valid))
      (act_trigger || act_bcr || act_ecr || act_cal) |-> align_r.locked && path_open_r;
  endproperty
  a_commands_only_locked :
  assert property (p_commands_only_locked)
  else $error("oq_fastcmd: command taken while unlocked or before the FIFO opened");

  // A periphery reset alone neither steps nor clears the number
  property p_base_kept;
    @(posedge i_clk) disable iff (!$sampled(i_rst_n) || !i_rst_n || !$sampled(past_valid)) $past(i_rst_n) |-> $stable(o_base);
  endproperty
  a_base_kept :
  assert property (p_base_kept)
  else $error("oq_fastcmd: time-base number changed outside a bx reset");
`endif

endmodule

// =============================================================================
// oq_pulse_seq.sv : test-pulse sequencer
// =============================================================================

module oq_pulse_seq
  import oq_pkg::*;
(
    input  logic                     i_clk,
    input  logic                     i_rst_n,
    input  logic                     i_cal,
    input  logic                     i_start,
    input  logic                     i_stop,
    input  logic [PULSE_COUNT_W-1:0] i_delay,
    input  logic [PULSE_COUNT_W-1:0] i_count,
    input  logic [PULSE_WIDTH_W-1:0] i_width,
    input  logic [PULSE_COUNT_W-1:0] i_period,
    output logic                     o_test_pulse,
    output logic                     o_busy,
    output logic                     o_mismatch
);

  localparam int TIMER_W = PULSE_COUNT_W;

  typedef enum logic [1:0] {
    SEQ_IDLE  = 2'd0,
    SEQ_DELAY = 2'd1,
    SEQ_RUN   = 2'd2
  } seq_state_e;

  // The timer counts down the delay, then the crossings of each period
  typedef struct packed {
    seq_state_e               state;
    logic                     pulse;
    logic [TIMER_W-1:0]       timer;
    logic [PULSE_COUNT_W-1:0] left;
    logic [PULSE_WIDTH_W-1:0] width;
    logic [PULSE_COUNT_W-1:0] period;
  } seq_t;

  localparam seq_t SEQ_RESET = '{state: SEQ_IDLE, default: '0};

  // ---------------------------------------------------------------------------
  // Triplicated state
  // ---------------------------------------------------------------------------

  seq_t seq_r;
  seq_t seq_nxt;

  oq_tmr_reg #(
      .WIDTH       ($bits(seq_t)),
      .RESET_VALUE (SEQ_RESET),
      .SELF_CORRECT(1'b1)
  ) u_state (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_load    (1'b1),
      .i_d       (seq_nxt),
      .o_value   (seq_r),
      .o_mismatch(o_mismatch)
  );

  // ---------------------------------------------------------------------------
  // Settings in use
  // ---------------------------------------------------------------------------

  logic [PULSE_WIDTH_W-1:0] width_used;
  logic [  PULSE_WIDTH_W:0] period_least;
  logic [PULSE_COUNT_W-1:0] period_used;

  assign width_used = (i_width == '0) ? PULSE_WIDTH_W'(1) : i_width;
  assign period_least = {1'b0, width_used} + (PULSE_WIDTH_W + 1)'(1);
  assign period_used  = (i_period < PULSE_COUNT_W'(period_least)) ? PULSE_COUNT_W'(period_least)
                      : i_period;

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------

  logic             start;
  logic [TIMER_W:0] phase_nxt;
  logic             period_done;

  assign start       = (i_cal || i_start) && !i_stop && (i_count != '0);
  assign phase_nxt   = {1'b0, seq_r.timer} + (TIMER_W + 1)'(1);
  assign period_done = (phase_nxt == {1'b0, seq_r.period});

  always_comb begin
    seq_nxt = seq_r;

    case (seq_r.state)
      SEQ_IDLE: begin
        seq_nxt.pulse = 1'b0;
        if (start) begin
          seq_nxt.left   = i_count;
          seq_nxt.width  = width_used;
          seq_nxt.period = period_used;
          if (i_delay == '0) begin
            seq_nxt.state = SEQ_RUN;
            seq_nxt.timer = '0;
            seq_nxt.pulse = 1'b1;
          end else begin
            seq_nxt.state = SEQ_DELAY;
            seq_nxt.timer = i_delay - TIMER_W'(1);
          end
        end
      end

      SEQ_DELAY: begin
        if (i_stop) begin
          seq_nxt.state = SEQ_IDLE;
        end else if (seq_r.timer == '0) begin
          seq_nxt.state = SEQ_RUN;
          seq_nxt.pulse = 1'b1;
        end else begin
          seq_nxt.timer = seq_r.timer - TIMER_W'(1);
        end
      end

      SEQ_RUN: begin
        if (i_stop) begin
          seq_nxt.state = SEQ_IDLE;
          seq_nxt.pulse = 1'b0;
        end else if (period_done) begin
          seq_nxt.timer = '0;
          if (seq_r.left == PULSE_COUNT_W'(1)) begin
            seq_nxt.state = SEQ_IDLE;
            seq_nxt.pulse = 1'b0;
          end else begin
            seq_nxt.left  = seq_r.left - PULSE_COUNT_W'(1);
            seq_nxt.pulse = 1'b1;
          end
        end else begin
          seq_nxt.timer = phase_nxt[TIMER_W-1:0];
          seq_nxt.pulse = (phase_nxt < (TIMER_W + 1)'(seq_r.width));
        end
      end

      default: begin
        seq_nxt = SEQ_RESET;
      end
    endcase
  end

  assign o_test_pulse = seq_r.pulse;
  assign o_busy       = (seq_r.state != SEQ_IDLE);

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

  a_pulse_only_running :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n) || !i_rst_n || !$sampled(past_valid))
    o_test_pulse |-> (seq_r.state == SEQ_RUN))
  else $error("oq_pulse_seq: pulse outside a running sequence");

  a_state_legal :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n) || !i_rst_n || !$sampled(past_valid))
    seq_r.state inside {SEQ_IDLE, SEQ_DELAY, SEQ_RUN})
  else $error("oq_pulse_seq: illegal state");

  a_period_covers_width :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n) || !i_rst_n || !$sampled(past_valid))
    (seq_r.state != SEQ_IDLE) |-> (seq_r.period > PULSE_COUNT_W'(seq_r.width))
                                  && (seq_r.width != '0) && (seq_r.left != '0))
  else
    $error(
        "oq_pulse_seq: period %0d, width %0d, %0d pulses left",
        seq_r.period,
        seq_r.width,
        seq_r.left
    );

  a_pulse_width :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n) || !i_rst_n || !$sampled(past_valid))
    o_test_pulse |-> (seq_r.timer < TIMER_W'(seq_r.width)))
  else $error("oq_pulse_seq: pulse beyond its width");

  a_stop_ends :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n) || !i_rst_n || !$sampled(past_valid)) i_stop |=> !o_busy && !o_test_pulse)
  else $error("oq_pulse_seq: sequence runs on after a stop");
`endif

endmodule

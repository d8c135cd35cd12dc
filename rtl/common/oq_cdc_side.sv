// =============================================================================
// oq_cdc_side.sv : dual-clock FIFO pointer and reset handshake
// =============================================================================

// A restart moves a pointer by several Gray bits at once, so a pointer is
// cleared only while the far side is closed, in the same edge as the
// handshake signal that the far side waits for. Each side reopens a cycle
// after that signal, when every bit of the far pointer has crossed.
//
// With DRAIN set, this side answers a restart request of the far side only
// once it has taken every entry up to the far pointer, which is frozen while
// the request is held. With KEEP_SESSION set, the session survives the reset
// of this side, because the pointer does too, and it is cleared by
// i_session_rst_n instead. It ends at the first restart, so one flush is
// counted from it, even when the answer falls in the first cycle of this
// side's reset. The answer of a draining far side can follow its last pointer
// step by one far cycle, so while a flush is to be counted this side takes
// that answer one cycle after it first sees it, when the step has crossed.
module oq_cdc_side #(
  parameter int PTR_W        = 5,
  parameter bit DRAIN        = 1'b0,
  parameter bit KEEP_SESSION = 1'b0
) (
  input  logic             i_clk,
  input  logic             i_rst_n,
  /* verilator lint_off UNUSEDSIGNAL */
  input  logic             i_session_rst_n,  // read with KEEP_SESSION only
  /* verilator lint_on UNUSEDSIGNAL */
  input  logic             i_advance,
  input  logic             i_empty,

  // Own copies to the far side
  output logic [PTR_W-1:0] o_ptr_copy0,
  output logic [PTR_W-1:0] o_ptr_copy1,
  output logic [PTR_W-1:0] o_ptr_copy2,
  output logic             o_req_copy0,
  output logic             o_req_copy1,
  output logic             o_req_copy2,
  output logic             o_ack_copy0,
  output logic             o_ack_copy1,
  output logic             o_ack_copy2,

  // Far copies
  input  logic [PTR_W-1:0] i_far_ptr_copy0,
  input  logic [PTR_W-1:0] i_far_ptr_copy1,
  input  logic [PTR_W-1:0] i_far_ptr_copy2,
  input  logic             i_far_req_copy0,
  input  logic             i_far_req_copy1,
  input  logic             i_far_req_copy2,
  input  logic             i_far_ack_copy0,
  input  logic             i_far_ack_copy1,
  input  logic             i_far_ack_copy2,

  // Local view
  output logic [PTR_W-1:0] o_ptr_bin,
  output logic [PTR_W-1:0] o_far_ptr_bin,
  output logic             o_open,
  output logic             o_restart,
  output logic             o_session,
  output logic             o_mismatch
);

  // ---------------------------------------------------------------------------
  // Gray code
  // ---------------------------------------------------------------------------

  function automatic logic [PTR_W-1:0] gray_to_bin(logic [PTR_W-1:0] gray);
    logic [PTR_W-1:0] bin;
    bin[PTR_W-1] = gray[PTR_W-1];
    for (int i = PTR_W - 2; i >= 0; i--) begin
      bin[i] = bin[i+1] ^ gray[i];
    end
    return bin;
  endfunction

  function automatic logic [PTR_W-1:0] bin_to_gray(logic [PTR_W-1:0] bin);
    return bin ^ (bin >> 1);
  endfunction

  // ---------------------------------------------------------------------------
  // Local handshake state
  // ---------------------------------------------------------------------------

  typedef struct packed {
    logic done_wait;
    logic check_zero;
    logic open;
    logic ack_seen;
    logic session;
    logic armed;
  } state_t;

  localparam int STATE_W = $bits(state_t);

  state_t           state;
  state_t           state_nxt;
  logic             state_mismatch;

  logic [PTR_W-1:0] ptr_gray;
  logic [PTR_W-1:0] ptr_nxt;
  logic             ptr_mismatch;
  logic             req;
  logic             req_nxt;
  logic             req_mismatch;
  logic             ack;
  logic             ack_mismatch;

  logic [PTR_W-1:0] far_ptr_gray;
  logic             far_req;
  logic             far_ack;
  logic             far_zero;

  logic             request_done;
  logic             echo_done;
  logic             clear;
  logic             restart;

  logic             request_seen;
  logic             seen_mismatch;
  logic             kept_session;
  logic             answer_seen;
  logic             kept_mismatch;
  logic             draining;
  logic             drained;
  logic             ack_nxt;
  logic             session;

  // ---------------------------------------------------------------------------
  // Far side
  // ---------------------------------------------------------------------------

  oq_tmr_sync #(
    .WIDTH(PTR_W)
  ) u_far_ptr (
    .i_clk  (i_clk),
    .i_rst_n(i_rst_n),
    .i_copy0(i_far_ptr_copy0),
    .i_copy1(i_far_ptr_copy1),
    .i_copy2(i_far_ptr_copy2),
    .o_value (far_ptr_gray)
  );

  oq_tmr_sync #(
    .WIDTH(1)
  ) u_far_req (
    .i_clk  (i_clk),
    .i_rst_n(i_rst_n),
    .i_copy0(i_far_req_copy0),
    .i_copy1(i_far_req_copy1),
    .i_copy2(i_far_req_copy2),
    .o_value (far_req)
  );

  oq_tmr_sync #(
    .WIDTH(1)
  ) u_far_ack (
    .i_clk  (i_clk),
    .i_rst_n(i_rst_n),
    .i_copy0(i_far_ack_copy0),
    .i_copy1(i_far_ack_copy1),
    .i_copy2(i_far_ack_copy2),
    .o_value (far_ack)
  );

  assign far_zero = (far_ptr_gray == '0);

  // ---------------------------------------------------------------------------
  // Handshake events
  // ---------------------------------------------------------------------------

  assign request_done = i_rst_n && req && far_ack && (!kept_session || answer_seen);
  assign echo_done    = ack && !far_req;
  assign clear        = request_done || echo_done;

  // ---------------------------------------------------------------------------
  // Pointer, request and echo
  // ---------------------------------------------------------------------------

  always_comb begin
    if (clear) begin
      ptr_nxt = '0;
    end else if (i_advance) begin
      ptr_nxt = bin_to_gray(gray_to_bin(ptr_gray) + PTR_W'(1));
    end else begin
      ptr_nxt = ptr_gray;
    end
  end

  assign req_nxt = req && !request_done;

  // Entries up to the frozen far pointer are taken before the answer. The
  // emptiness is looked at from the second cycle of the request, so that a
  // pointer step just ahead of it has crossed.
  assign draining = DRAIN && i_rst_n && far_req && !ack && !req && state.session;
  assign drained  = !state.session || (request_seen && i_empty);
  assign ack_nxt  = DRAIN ? (far_req && (ack || drained)) : far_req;

  // The pointer is not cleared by the reset of this side: the far side may
  // still be open, and a jump of several Gray bits would reach it unordered.
  // The handshake that follows every reset clears it instead.
  oq_tmr_src #(
    .WIDTH(PTR_W)
  ) u_ptr (
    .i_clk     (i_clk),
    .i_rst_n   (1'b1),
    .i_d       (ptr_nxt),
    .o_copy0   (o_ptr_copy0),
    .o_copy1   (o_ptr_copy1),
    .o_copy2   (o_ptr_copy2),
    .o_value   (ptr_gray),
    .o_mismatch(ptr_mismatch)
  );

  oq_tmr_src #(
    .WIDTH      (1),
    .RESET_VALUE(1'b1)
  ) u_req (
    .i_clk     (i_clk),
    .i_rst_n   (i_rst_n),
    .i_d       (req_nxt),
    .o_copy0   (o_req_copy0),
    .o_copy1   (o_req_copy1),
    .o_copy2   (o_req_copy2),
    .o_value   (req),
    .o_mismatch(req_mismatch)
  );

  oq_tmr_src #(
    .WIDTH(1)
  ) u_ack (
    .i_clk     (i_clk),
    .i_rst_n   (i_rst_n),
    .i_d       (ack_nxt),
    .o_copy0   (o_ack_copy0),
    .o_copy1   (o_ack_copy1),
    .o_copy2   (o_ack_copy2),
    .o_value   (ack),
    .o_mismatch(ack_mismatch)
  );

  // ---------------------------------------------------------------------------
  // Local state
  // ---------------------------------------------------------------------------

  always_comb begin
    state_nxt            = state;
    state_nxt.done_wait  = request_done || (state.done_wait && far_ack);
    state_nxt.check_zero = echo_done || (state.check_zero && !far_zero);
    state_nxt.open       = !req && !state.done_wait && !far_req && !ack
                        && (!state.check_zero || far_zero);
    state_nxt.ack_seen   = ack;
    state_nxt.session    = !clear && (state.session || state.open);
    state_nxt.armed      = state.armed || clear;
  end

  oq_tmr_reg #(
    .WIDTH       (STATE_W),
    .RESET_VALUE ('0),
    .SELF_CORRECT(1'b1)
  ) u_state (
    .i_clk     (i_clk),
    .i_rst_n   (i_rst_n),
    .i_load    (1'b1),
    .i_d       (state_nxt),
    .o_value   (state),
    .o_mismatch(state_mismatch)
  );

  // ---------------------------------------------------------------------------
  // Drain and kept session
  // ---------------------------------------------------------------------------

  if (DRAIN) begin : g_drain
    oq_tmr_reg #(
      .WIDTH       (1),
      .RESET_VALUE (1'b0),
      .SELF_CORRECT(1'b1)
    ) u_request_seen (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_load    (1'b1),
      .i_d       (far_req),
      .o_value   (request_seen),
      .o_mismatch(seen_mismatch)
    );
  end else begin : g_no_drain
    assign request_seen  = 1'b0;
    assign seen_mismatch = 1'b0;
  end

  if (KEEP_SESSION) begin : g_keep_session
    typedef struct packed {
      logic answer_seen;
      logic session;
    } kept_t;

    kept_t kept;
    kept_t kept_nxt;

    assign kept_nxt = '{
        answer_seen: i_rst_n && far_ack,
        session: !clear && !restart && (kept.session || state.open)
    };

    oq_tmr_reg #(
      .WIDTH       ($bits(kept_t)),
      .RESET_VALUE ('0),
      .SELF_CORRECT(1'b1)
    ) u_session (
      .i_clk     (i_clk),
      .i_rst_n   (i_session_rst_n),
      .i_load    (1'b1),
      .i_d       (kept_nxt),
      .o_value   (kept),
      .o_mismatch(kept_mismatch)
    );

    assign kept_session = kept.session;
    assign answer_seen  = kept.answer_seen;
  end else begin : g_own_session
    assign kept_session  = 1'b0;
    assign answer_seen   = 1'b0;
    assign kept_mismatch = 1'b0;
  end

  assign session = KEEP_SESSION ? kept_session : state.session;

  // ---------------------------------------------------------------------------
  // Outputs
  // ---------------------------------------------------------------------------

  // The far side may act on an answer sent just before this side's reset, so
  // with a kept session the restart of that answer is taken in the reset too
  assign restart       = ((i_rst_n || KEEP_SESSION) && ack && !state.ack_seen) || request_done;
  assign o_ptr_bin     = gray_to_bin(ptr_gray);
  assign o_far_ptr_bin = gray_to_bin(far_ptr_gray);
  assign o_open        = i_rst_n && ((state.open && !far_req) || draining);
  assign o_restart     = restart;
  assign o_session     = session;

  // Before the first clear the pointer copies hold no defined value
  assign o_mismatch    = state.armed
                      && (ptr_mismatch || req_mismatch || ack_mismatch || state_mismatch
                          || seen_mismatch || kept_mismatch);

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

  // verilog_format: off
`ifndef SYNTHESIS
  logic past_valid;

  logic reset_seen;

  oq_assert_start u_assert_start (
    .i_clk       (i_clk),
    .o_past_valid(past_valid)
  );

  oq_assert_reset_seen u_reset_seen (
    .i_clk  (i_clk),
    .i_rst_n(i_rst_n),
    .o_seen (reset_seen)
  );

  // Sampled rather than in disable iff, so an unknown pointer before the
  // first restart is never compared
  property p_gray_step;
    @(posedge i_clk) disable iff (!$sampled(i_rst_n) || !i_rst_n || !$sampled(reset_seen))
    past_valid && state.armed && !$past(clear) |-> (ptr_gray == $past(ptr_gray))
                                  || (ptr_gray == bin_to_gray(gray_to_bin($past(ptr_gray)) + PTR_W'(1)));
  endproperty
  a_gray_step :
  assert property (p_gray_step)
  else $error("oq_cdc_side: Gray pointer moved more than one step");

  property p_clear_to_zero;
    @(posedge i_clk) disable iff (!$sampled(reset_seen)) past_valid && $past(clear) |-> (ptr_gray == '0);
  endproperty
  a_clear_to_zero :
  assert property (p_clear_to_zero)
  else $error("oq_cdc_side: pointer not zero after a restart");

  property p_frozen_while_closed;
    @(posedge i_clk) disable iff (!$sampled(reset_seen)) !o_open |-> !i_advance;
  endproperty
  a_frozen_while_closed :
  assert property (p_frozen_while_closed)
  else $error("oq_cdc_side: pointer advanced while the port is closed");

  if (DRAIN) begin : g_drain_checks
    property p_answer_after_drain;
      @(posedge i_clk) disable iff (!i_rst_n || !$sampled(reset_seen))
      !ack && ack_nxt && state.session |-> i_empty && request_seen;
    endproperty
    a_answer_after_drain :
    assert property (p_answer_after_drain)
    else $error("oq_cdc_side: restart answered before the entries were taken");
  end

  if (KEEP_SESSION) begin : g_session_checks
    property p_one_flush_per_session;
      @(posedge i_clk) disable iff (!i_session_rst_n || !$sampled(reset_seen))
        restart |=> !session;
    endproperty
    a_one_flush_per_session :
    assert property (p_one_flush_per_session)
    else $error("oq_cdc_side: session kept past a restart");
  end
`endif
  // verilog_format: on

endmodule

// =============================================================================
// oq_bridge.sv : register image bridge into the periphery
// =============================================================================

module oq_bridge
  import oq_pkg::*;
(
    input  logic        i_bx_clk,
    input  logic        i_bx_rst_n,
    input  oq_per_cfg_t i_cfg,
    output logic        o_bx_per_ready,
    output logic        o_bx_upset,
    input  logic        i_per_clk,
    input  logic        i_per_rst_n,
    output oq_per_cfg_t o_per_cfg,
    output logic        o_per_cfg_valid,
    output logic        o_per_upset
);

  // ---------------------------------------------------------------------------
  // Types
  // ---------------------------------------------------------------------------

  localparam int CFG_W = $bits(oq_per_cfg_t);

  localparam oq_per_cfg_t CFG_RESET = '{
      fine_time: 1'b0,
      trigger_mode: 1'b0,
      lanes: LANES_RESET,
      age_limit: AGE_LIMIT_RESET,
      trigger_latency: LATENCY_RESET,
      trigger_window: WINDOW_RESET
  };

  // Reset handshake states
  typedef enum logic [1:0] {
    LINK_REQUEST = 2'd0,
    LINK_RELEASE = 2'd1,
    LINK_OPEN    = 2'd2
  } link_e;

  typedef enum logic [2:0] {
    XFER_IDLE     = 3'd0,
    XFER_LOAD     = 3'd1,
    XFER_DATA_REQ = 3'd2,
    XFER_DATA_END = 3'd3,
    XFER_EOI_REQ  = 3'd4,
    XFER_EOI_END  = 3'd5
  } xfer_e;

  typedef struct packed {
    link_e link;
    logic  peer_ack;
    xfer_e xfer;
    logic  pending;
    logic  delivered;
  } bx_state_t;

  typedef struct packed {
    link_e link;
    logic  peer_ack;
    logic  ack;
    logic  shadow_full;
    logic  valid;
  } per_state_t;

  localparam bx_state_t BX_RESET = '{
      link: LINK_REQUEST,
      peer_ack: 1'b0,
      xfer: XFER_IDLE,
      pending: 1'b1,
      delivered: 1'b0
  };

  localparam per_state_t PER_RESET = '{
      link: LINK_REQUEST,
      peer_ack: 1'b0,
      ack: 1'b0,
      shadow_full: 1'b0,
      valid: 1'b0
  };

  // ---------------------------------------------------------------------------
  // Crossing signals
  // ---------------------------------------------------------------------------

  // bx to periphery
  logic        bx_req;
  logic        bx_eoi;
  logic        bx_rst_req;
  logic        bx_peer_ack;
  oq_per_cfg_t bx_snapshot;

  // periphery to bx
  logic        per_ack;
  logic        per_rst_req;
  logic        per_peer_ack;
  logic        per_valid;

  // ---------------------------------------------------------------------------
  // bx side
  // ---------------------------------------------------------------------------

  logic        bx_ack_s;
  logic        bx_per_rst_req_s;
  logic        bx_per_peer_ack_s;
  logic        bx_per_valid_s;
  bx_state_t   bx_r;
  bx_state_t   bx_nxt;
  logic        bx_load;
  logic        bx_state_mismatch;
  logic        bx_snapshot_mismatch;
  logic        bx_open;

  oq_sync #(
      .WIDTH (4),
      .STAGES(2)
  ) u_bx_sync (
      .i_clk  (i_bx_clk),
      .i_rst_n(i_bx_rst_n),
      .i_d    ({per_ack, per_rst_req, per_peer_ack, per_valid}),
      .o_value ({bx_ack_s, bx_per_rst_req_s, bx_per_peer_ack_s, bx_per_valid_s})
  );

  oq_tmr_reg #(
      .WIDTH       ($bits(bx_state_t)),
      .RESET_VALUE (BX_RESET),
      .SELF_CORRECT(1'b1)
  ) u_bx_state (
      .i_clk     (i_bx_clk),
      .i_rst_n   (i_bx_rst_n),
      .i_load    (1'b1),
      .i_d       (bx_nxt),
      .o_value   (bx_r),
      .o_mismatch(bx_state_mismatch)
  );

  oq_tmr_reg #(
      .WIDTH       (CFG_W),
      .RESET_VALUE (CFG_RESET),
      .SELF_CORRECT(1'b1)
  ) u_bx_snapshot (
      .i_clk     (i_bx_clk),
      .i_rst_n   (i_bx_rst_n),
      .i_load    (bx_load),
      .i_d       (i_cfg),
      .o_value   (bx_snapshot),
      .o_mismatch(bx_snapshot_mismatch)
  );

  assign bx_open = (bx_r.link == LINK_OPEN) && !bx_r.peer_ack && !bx_per_rst_req_s;
  assign bx_load = (bx_r.xfer == XFER_IDLE) && bx_nxt.xfer == XFER_LOAD;

  always_comb begin
    bx_nxt = bx_r;

    // Own reset request
    case (bx_r.link)
      LINK_REQUEST: if (bx_per_peer_ack_s) bx_nxt.link = LINK_RELEASE;
      LINK_RELEASE: if (!bx_per_peer_ack_s) bx_nxt.link = LINK_OPEN;
      default:      bx_nxt.link = LINK_OPEN;
    endcase

    // A periphery reset aborts the transfer and asks for a new image
    if (bx_per_rst_req_s && !bx_r.peer_ack) begin
      bx_nxt.peer_ack  = 1'b1;
      bx_nxt.pending   = 1'b1;
      bx_nxt.delivered = 1'b0;
    end else if (!bx_per_rst_req_s && bx_r.peer_ack) begin
      bx_nxt.peer_ack = 1'b0;
    end

    if (!bx_open) begin
      bx_nxt.xfer = XFER_IDLE;
    end else begin
      case (bx_r.xfer)
        XFER_IDLE: begin
          if (!bx_ack_s && (bx_r.pending || i_cfg != bx_snapshot)) begin
            bx_nxt.xfer    = XFER_LOAD;
            bx_nxt.pending = 1'b0;
          end
        end
        XFER_LOAD:     bx_nxt.xfer = XFER_DATA_REQ;
        XFER_DATA_REQ: if (bx_ack_s) bx_nxt.xfer = XFER_DATA_END;
        XFER_DATA_END: if (!bx_ack_s) bx_nxt.xfer = XFER_EOI_REQ;
        XFER_EOI_REQ:  if (bx_ack_s) bx_nxt.xfer = XFER_EOI_END;
        XFER_EOI_END: begin
          if (!bx_ack_s) begin
            bx_nxt.xfer      = XFER_IDLE;
            bx_nxt.delivered = 1'b1;
          end
        end
        default:       bx_nxt.xfer = XFER_IDLE;
      endcase
    end
  end

  // The kind flag turns to end of image while the request is low, one bx cycle
  // before the request that carries it, like the snapshot in XFER_LOAD
  assign bx_req = (bx_r.xfer == XFER_DATA_REQ) || (bx_r.xfer == XFER_EOI_REQ);
  assign bx_eoi         = (bx_r.xfer == XFER_DATA_END) || (bx_r.xfer == XFER_EOI_REQ)
                        || (bx_r.xfer == XFER_EOI_END);
  assign bx_rst_req = (bx_r.link == LINK_REQUEST);
  assign bx_peer_ack = bx_r.peer_ack;
  assign o_bx_per_ready = bx_r.delivered && bx_per_valid_s;

  // ---------------------------------------------------------------------------
  // Periphery side
  // ---------------------------------------------------------------------------

  logic        per_req_s;
  logic        per_bx_rst_req_s;
  logic        per_bx_peer_ack_s;
  per_state_t  per_r;
  per_state_t  per_nxt;
  logic        per_open;
  logic        per_capture;
  logic        per_apply;
  oq_per_cfg_t per_shadow;
  logic        per_state_mismatch;
  logic        per_shadow_mismatch;
  logic        per_cfg_mismatch;

  oq_sync #(
      .WIDTH (3),
      .STAGES(2)
  ) u_per_sync (
      .i_clk  (i_per_clk),
      .i_rst_n(i_per_rst_n),
      .i_d    ({bx_req, bx_rst_req, bx_peer_ack}),
      .o_value ({per_req_s, per_bx_rst_req_s, per_bx_peer_ack_s})
  );

  oq_tmr_reg #(
      .WIDTH       ($bits(per_state_t)),
      .RESET_VALUE (PER_RESET),
      .SELF_CORRECT(1'b1)
  ) u_per_state (
      .i_clk     (i_per_clk),
      .i_rst_n   (i_per_rst_n),
      .i_load    (1'b1),
      .i_d       (per_nxt),
      .o_value   (per_r),
      .o_mismatch(per_state_mismatch)
  );

  // The snapshot and its kind are held by the bx side from before the request
  // rises until the acknowledge is seen, so they are sampled here unsynchronized
  oq_tmr_reg #(
      .WIDTH       (CFG_W),
      .RESET_VALUE (CFG_RESET),
      .SELF_CORRECT(1'b1)
  ) u_per_shadow (
      .i_clk     (i_per_clk),
      .i_rst_n   (i_per_rst_n),
      .i_load    (per_capture && !bx_eoi),
      .i_d       (bx_snapshot),
      .o_value   (per_shadow),
      .o_mismatch(per_shadow_mismatch)
  );

  oq_tmr_reg #(
      .WIDTH       (CFG_W),
      .RESET_VALUE (CFG_RESET),
      .SELF_CORRECT(1'b1)
  ) u_per_cfg (
      .i_clk     (i_per_clk),
      .i_rst_n   (i_per_rst_n),
      .i_load    (per_apply),
      .i_d       (per_shadow),
      .o_value   (o_per_cfg),
      .o_mismatch(per_cfg_mismatch)
  );

  assign per_open    = (per_r.link == LINK_OPEN) && !per_r.peer_ack && !per_bx_rst_req_s;
  assign per_capture = per_open && per_req_s && !per_r.ack;
  assign per_apply   = per_capture && bx_eoi && per_r.shadow_full;

  always_comb begin
    per_nxt = per_r;

    // Own reset request
    case (per_r.link)
      LINK_REQUEST: if (per_bx_peer_ack_s) per_nxt.link = LINK_RELEASE;
      LINK_RELEASE: if (!per_bx_peer_ack_s) per_nxt.link = LINK_OPEN;
      default:      per_nxt.link = LINK_OPEN;
    endcase

    // A bx reset discards a partial image and the validity of the last one
    if (per_bx_rst_req_s && !per_r.peer_ack) begin
      per_nxt.peer_ack    = 1'b1;
      per_nxt.ack         = 1'b0;
      per_nxt.shadow_full = 1'b0;
      per_nxt.valid       = 1'b0;
    end else if (!per_bx_rst_req_s && per_r.peer_ack) begin
      per_nxt.peer_ack = 1'b0;
    end

    if (per_capture) begin
      per_nxt.ack         = 1'b1;
      per_nxt.shadow_full = !bx_eoi;
      if (per_apply) begin
        per_nxt.valid = 1'b1;
      end
    end else if (per_r.ack && !per_req_s) begin
      per_nxt.ack = 1'b0;
    end
  end

  assign per_ack         = per_r.ack;
  assign per_rst_req     = (per_r.link == LINK_REQUEST);
  assign per_peer_ack    = per_r.peer_ack;
  assign per_valid       = per_r.valid;
  assign o_per_cfg_valid = per_r.valid;

  // ---------------------------------------------------------------------------
  // Upsets, one flag per domain
  // ---------------------------------------------------------------------------

  always_ff @(posedge i_bx_clk) begin
    if (!i_bx_rst_n) begin
      o_bx_upset <= 1'b0;
    end else begin
      o_bx_upset <= bx_state_mismatch || bx_snapshot_mismatch;
    end
  end

  always_ff @(posedge i_per_clk) begin
    if (!i_per_rst_n) begin
      o_per_upset <= 1'b0;
    end else begin
      o_per_upset <= per_state_mismatch || per_shadow_mismatch || per_cfg_mismatch;
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  logic bx_past_valid;
  logic per_past_valid;

  oq_assert_start u_bx_assert_start (
    .i_clk       (i_bx_clk),
    .o_past_valid(bx_past_valid)
  );

  oq_assert_start u_per_assert_start (
    .i_clk       (i_per_clk),
    .o_past_valid(per_past_valid)
  );

  // Request rises only after the last acknowledge has dropped
  property p_bx_request_after_ack_low;
    @(posedge i_bx_clk) disable iff (!$sampled(i_bx_rst_n) || !i_bx_rst_n) bx_past_valid && $rose(
        bx_req
    ) |-> !bx_ack_s;
  endproperty
  a_bx_request_after_ack_low :
  assert property (p_bx_request_after_ack_low)
  else $error("oq_bridge: request raised while acknowledge high");

  property p_bx_snapshot_stable;
    @(posedge i_bx_clk) disable iff (!$sampled(i_bx_rst_n) || !i_bx_rst_n)
      bx_past_valid && (bx_r.xfer != XFER_IDLE) && (bx_r.xfer != XFER_LOAD) |-> $stable(
        bx_snapshot
    );
  endproperty
  a_bx_snapshot_stable :
  assert property (p_bx_snapshot_stable)
  else $error("oq_bridge: snapshot changed during an image");

  property p_bx_kind_stable;
    @(posedge i_bx_clk) disable iff (!$sampled(i_bx_rst_n) || !i_bx_rst_n) bx_past_valid && bx_req && $past(
        bx_req
    ) |-> $stable(
        bx_eoi
    );
  endproperty
  a_bx_kind_stable :
  assert property (p_bx_kind_stable)
  else $error("oq_bridge: transfer kind changed under a request");

  property p_per_ack_needs_request;
    @(posedge i_per_clk) disable iff (!$sampled(i_per_rst_n) || !i_per_rst_n) per_past_valid && $rose(
        per_r.ack
    ) |-> $past(
        per_req_s
    );
  endproperty
  a_per_ack_needs_request :
  assert property (p_per_ack_needs_request)
  else $error("oq_bridge: acknowledge without a request");

  property p_per_cfg_only_at_eoi;
    @(posedge i_per_clk) disable iff (!$sampled(i_per_rst_n) || !i_per_rst_n) per_past_valid && !$stable(
        o_per_cfg
    ) |-> $past(
        per_apply
    ) || $past(
        !i_per_rst_n
    );
  endproperty
  a_per_cfg_only_at_eoi :
  assert property (p_per_cfg_only_at_eoi)
  else $error("oq_bridge: periphery image changed away from an end of image");

  property p_per_closed_in_handshake;
    @(posedge i_per_clk) disable iff (!$sampled(i_per_rst_n) || !i_per_rst_n)
      (per_r.link != LINK_OPEN) |-> !per_r.ack && !per_r.valid;
  endproperty
  a_per_closed_in_handshake :
  assert property (p_per_closed_in_handshake)
  else $error("oq_bridge: periphery open during its reset handshake");
`endif

endmodule

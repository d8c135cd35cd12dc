// =============================================================================
// oq_pixel.sv : pixel sampling, time over threshold and configuration
// =============================================================================

module oq_pixel
  import oq_pkg::*;
(
    input  logic                 i_clk,
    input  logic                 i_rst_n,
    input  logic                 i_discriminator,
    input  logic [FINE_BITS-1:0] i_fine_time,
    input  logic                 i_test_pulse,
    input  logic                 i_cfg_we,
    input  logic                 i_cfg_mask,
    input  logic                 i_cfg_tp_enable,
    output logic                 o_cfg_mask,
    output logic                 o_cfg_tp_enable,
    output logic                 o_cfg_mismatch,
    output logic                 o_state_mismatch,
    output logic                 o_hit,
    output logic                 o_done,
    output logic [ TOT_BITS-1:0] o_tot,
    output logic [FINE_BITS-1:0] o_fine_time,
    input  logic                 i_release,
    output logic                 o_lost
);

  typedef enum logic [1:0] {
    PIX_IDLE  = 2'd0,
    PIX_COUNT = 2'd1,
    PIX_DONE  = 2'd2
  } pixel_state_e;

  typedef struct packed {
    logic tp_enable;
    logic mask;
  } pixel_config_t;

  localparam int STATE_W = $bits(pixel_state_e);
  localparam int CONFIG_W = $bits(pixel_config_t);
  localparam logic [TOT_BITS-1:0] TOT_LAST = TOT_BITS'(TOT_MAX - 1);

  // ---------------------------------------------------------------------------
  // Configuration
  // ---------------------------------------------------------------------------

  pixel_config_t config_d;
  pixel_config_t config_r;

  assign config_d.mask      = i_cfg_mask;
  assign config_d.tp_enable = i_cfg_tp_enable;

  oq_tmr_reg #(
      .WIDTH       (CONFIG_W),
      .RESET_VALUE ('0),
      .SELF_CORRECT(1'b0)
  ) u_config (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_load    (i_cfg_we),
      .i_d       (config_d),
      .o_value   (config_r),
      .o_mismatch(o_cfg_mismatch)
  );

  assign o_cfg_mask      = config_r.mask;
  assign o_cfg_tp_enable = config_r.tp_enable;

  // ---------------------------------------------------------------------------
  // Sampling
  // ---------------------------------------------------------------------------

  // The discriminator feeds a single flop and edges are found from the
  // registered samples, so that an input changing near the clock edge cannot be
  // seen two ways. Both samples reset high, which keeps a pixel unarmed until it
  // has seen its discriminator low.
  //
  // The discriminator is also kept without the test pulse, which tells a
  // pulse-only hit, whose TDC saw no edge, from a real one.
  logic sample_r;
  logic previous_r;
  logic discriminator_r;
  logic rise;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sample_r        <= 1'b1;
      previous_r      <= 1'b1;
      discriminator_r <= 1'b0;
    end else begin
      sample_r        <= i_discriminator | (i_test_pulse & o_cfg_tp_enable);
      previous_r      <= sample_r;
      discriminator_r <= i_discriminator;
    end
  end

  assign rise = sample_r && !previous_r && !o_cfg_mask;

  // ---------------------------------------------------------------------------
  // State and time over threshold
  // ---------------------------------------------------------------------------

  pixel_state_e                 state;
  pixel_state_e                 state_nxt;
  logic         [  STATE_W-1:0] state_r;
  logic         [ TOT_BITS-1:0] tot_r;
  logic         [ TOT_BITS-1:0] tot_nxt;
  logic         [FINE_BITS-1:0] fine_r;
  logic         [FINE_BITS-1:0] fine_nxt;

  oq_tmr_reg #(
      .WIDTH       (STATE_W),
      .RESET_VALUE (PIX_IDLE),
      .SELF_CORRECT(1'b1)
  ) u_state (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_load    (1'b1),
      .i_d       (state_nxt),
      .o_value   (state_r),
      .o_mismatch(o_state_mismatch)
  );

  assign state = pixel_state_e'(state_r);

  always_comb begin
    state_nxt = state;
    tot_nxt   = tot_r;
    fine_nxt  = fine_r;

    case (state)
      PIX_IDLE: begin
        // A hit released in its own cycle belongs to a lost group. The edge
        // that accepts a hit of crossing T samples crossing T+1, in which the
        // TDC presents the hit's fine time.
        if (rise && !i_release) begin
          state_nxt = PIX_COUNT;
          tot_nxt   = TOT_BITS'(1);
          fine_nxt  = discriminator_r ? i_fine_time : '0;
        end
      end

      PIX_COUNT: begin
        if (!sample_r) begin
          state_nxt = PIX_DONE;
        end else if (tot_r == TOT_LAST) begin
          state_nxt = PIX_DONE;
          tot_nxt   = TOT_BITS'(TOT_MAX);
        end else begin
          tot_nxt = tot_r + TOT_BITS'(1);
        end
      end

      PIX_DONE: begin
        if (i_release) begin
          state_nxt = PIX_IDLE;
        end
      end

      default: begin
        state_nxt = PIX_IDLE;
      end
    endcase
  end

  // Data flops, not triplicated
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tot_r  <= '0;
      fine_r <= '0;
    end else begin
      tot_r  <= tot_nxt;
      fine_r <= fine_nxt;
    end
  end

  // ---------------------------------------------------------------------------
  // Outputs
  // ---------------------------------------------------------------------------

  assign o_hit       = rise && (state == PIX_IDLE);
  assign o_lost      = rise && (state != PIX_IDLE);
  assign o_done      = (state == PIX_DONE);
  assign o_tot       = tot_r;
  assign o_fine_time = fine_r;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

  // The column asserts the pixel properties of all of its pixels at once
  // (oq_station_checks), from the ports and this decode
`ifndef SYNTHESIS
  logic state_legal;
  logic busy;

  assign state_legal = state inside {PIX_IDLE, PIX_COUNT, PIX_DONE};
  assign busy        = (state != PIX_IDLE);
`endif

endmodule

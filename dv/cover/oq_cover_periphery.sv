// =============================================================================
// oq_cover_periphery.sv : cover groups of the sorter and trigger matcher
// =============================================================================

// -----------------------------------------------------------------------------
// Sorter
// -----------------------------------------------------------------------------

module oq_cover_sorter
  import oq_pkg::*;
(
  input logic     i_clk,
  input logic     i_rst_n,
  input oq_time_t i_now,
  input logic     i_now_valid,
  input oq_time_t i_released,
  input logic     i_released_valid,
  input logic     i_restart,
  input logic     i_holding
);

  // A released crossing taken from the old time base after a bx reset can
  // also read above now, so only a lag within a quarter of the time range
  // counts as a wrap
  localparam int WRAP_LAG_MAX = 4096;

  oq_time_t now_r;
  logic     now_seen_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      now_seen_r <= 1'b0;
    end else if (i_now_valid) begin
      now_r      <= i_now;
      now_seen_r <= 1'b1;
    end
  end

  logic wrapped;

  assign wrapped = now_seen_r && i_released_valid && (i_released > now_r)
                && (int'(age_of(now_r, i_released)) < WRAP_LAG_MAX);

  covergroup cg_sorter @(posedge i_clk);
    option.per_instance = 0;
    time_wrap : coverpoint wrapped iff (i_rst_n) {
      bins inside_window = {1'b1};
    }
    bx_reset : coverpoint (i_restart && i_holding) iff (i_rst_n) {
      bins packets_held = {1'b1};
    }
  endgroup

  cg_sorter sorter = new;

endmodule

// -----------------------------------------------------------------------------
// Trigger matcher
// -----------------------------------------------------------------------------

module oq_cover_trigger
  import oq_pkg::*;
(
  input logic                 i_clk,
  input logic                 i_rst_n,
  input logic                 i_trigger_path,
  input logic [LATENCY_W-1:0] i_latency,
  input logic [          3:0] i_width,
  input logic                 i_xing_valid,
  input oq_xing_t             i_xing,
  input logic                 i_refused,
  input logic                 i_truncated,
  input logic                 i_out_take,
  input oq_out_kind_e         i_out_kind
);

  // ---------------------------------------------------------------------------
  // Triggers
  // ---------------------------------------------------------------------------

  logic     trigger;
  logic     overlap;
  oq_time_t last_trigger_r;
  logic     last_valid_r;

  assign trigger = i_xing_valid && i_xing.trigger && i_trigger_path;
  assign overlap = trigger && last_valid_r && !i_xing.restart
                && (int'(age_of(i_xing.crossing, last_trigger_r)) < int'(i_width));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || (i_xing_valid && i_xing.restart)) begin
      last_valid_r <= 1'b0;
    end else if (trigger) begin
      last_trigger_r <= i_xing.crossing;
      last_valid_r   <= 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Events
  // ---------------------------------------------------------------------------

  oq_out_kind_e last_kind_r;
  logic         empty_event;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      last_kind_r <= OUT_RECORD;
    end else if (i_out_take) begin
      last_kind_r <= i_out_kind;
    end
  end

  assign empty_event = i_out_take && (i_out_kind == OUT_EVENT_END) && (last_kind_r == OUT_EVENT_START);

  covergroup cg_trigger @(posedge i_clk);
    option.per_instance = 0;
    time_wrap : coverpoint (trigger && (int'(i_xing.crossing) < int'(i_latency))) iff (i_rst_n) {
      bins inside_latency = {1'b1};
    }
    windows : coverpoint overlap iff (i_rst_n) {
      bins overlapping = {1'b1};
    }
    trigger_refused : coverpoint i_refused iff (i_rst_n) {
      bins pending_full = {1'b1};
    }
    event_truncated : coverpoint i_truncated iff (i_rst_n) {
      bins truncated = {1'b1};
    }
    event_empty : coverpoint empty_event iff (i_rst_n) {
      bins empty = {1'b1};
    }
  endgroup

  cg_trigger trigger_events = new;

endmodule

bind oq_sorter oq_cover_sorter u_cover (
  .i_clk           (i_clk),
  .i_rst_n         (i_rst_n),
  .i_now           (i_now),
  .i_now_valid     (i_now_valid),
  .i_released      (o_released),
  .i_released_valid(o_released_valid),
  .i_restart       (i_restart),
  .i_holding       (held_packets_r != '0)
);

bind oq_trigger oq_cover_trigger u_cover (
  .i_clk         (i_clk),
  .i_rst_n       (i_rst_n),
  .i_trigger_path(trigger_path),
  .i_latency     (latency),
  .i_width       (width),
  .i_xing_valid  (i_xing_valid),
  .i_xing        (i_xing),
  .i_refused     (o_refused_inc != '0),
  .i_truncated   (o_truncated_inc),
  .i_out_take    (o_valid && i_ready),
  .i_out_kind    (o_data.kind)
);

// =============================================================================
// oq_periphery.sv : periphery with merge, sorter, trigger matcher and framer
// =============================================================================

module oq_periphery
  import oq_pkg::*;
(
  input  logic                   i_clk,
  input  logic                   i_rst_n,

  // End-of-column streams
  input  logic [N_SP_COLS-1:0]   i_eoc_valid,
  input  oq_record_t             i_eoc_record[N_SP_COLS],
  output logic [N_SP_COLS-1:0]   o_eoc_ready,

  // Crossing records
  input  logic                   i_xing_valid,
  input  oq_xing_t               i_xing,
  output logic                   o_xing_ready,

  // Register image
  input  oq_per_cfg_t            i_cfg,
  input  logic                   i_cfg_valid,

  output logic [LANE_W-1:0]      o_lane_data[N_LANES],

  // Counter increments
  output logic                                o_late_inc,
  output logic [COL_W-1:0]                    o_late_column,
  output logic                                o_loss_inc,
  output logic [GAP_COUNT_W-1:0]              o_loss_packets,
  output logic [GAP_COUNT_W-1:0]              o_loss_hits,
  output logic                                o_frame_loss_inc,
  output logic [GAP_COUNT_W-1:0]              o_frame_loss_packets,
  output logic [GAP_COUNT_W-1:0]              o_frame_loss_hits,
  output logic [1:0]                          o_upset_inc,
  output logic                                o_merge_upset,
  output logic                                o_trigger_upset,
  output logic                                o_framer_upset,
  output logic                                o_upset,
  output logic                                o_trigger_accepted_inc,
  output logic [$clog2(TRIG_PENDING + 1)-1:0] o_trigger_refused_inc,
  output logic                                o_unmatched_inc,
  output logic [COL_W-1:0]                    o_unmatched_column,
  output logic                                o_truncated_inc,
  output logic                                o_truncated_packets_inc
);

  // ---------------------------------------------------------------------------
  // Internal reset
  // ---------------------------------------------------------------------------

  // The periphery stays in reset until a complete register image has arrived,
  // so that no record meets the reset defaults of mode or lane count. The
  // bridge also drops its valid flag for a bx reset alone, which must not
  // flush the periphery, so only the periphery reset closes it again.
  logic run_rst_n;
  logic run_mismatch;
  logic ports_open;
  logic ports_mismatch;

  oq_tmr_reg #(
    .WIDTH       (1),
    .RESET_VALUE (1'b0),
    .SELF_CORRECT(1'b1)
  ) u_run_reset (
    .i_clk     (i_clk),
    .i_rst_n   (i_rst_n),
    .i_load    (i_cfg_valid),
    .i_d       (1'b1),
    .o_value   (run_rst_n),
    .o_mismatch(run_mismatch)
  );

  // The input gates take a second register of the same value, so that the
  // buffer tree of the voted reset stays off the paths to the ports
  oq_tmr_reg #(
    .WIDTH       (1),
    .RESET_VALUE (1'b0),
    .SELF_CORRECT(1'b1)
  ) u_ports_open (
    .i_clk     (i_clk),
    .i_rst_n   (i_rst_n),
    .i_load    (i_cfg_valid),
    .i_d       (1'b1),
    .o_value   (ports_open),
    .o_mismatch(ports_mismatch)
  );

  // ---------------------------------------------------------------------------
  // Time base
  // ---------------------------------------------------------------------------

  typedef struct packed {
    logic xing_valid;
    logic restart;
  } flags_t;

  typedef struct packed {
    oq_time_t now;
    logic     now_valid;
  } now_t;

  logic     xing_take;
  flags_t   flags_nxt;
  flags_t   flags_r;
  now_t     now_r;
  oq_xing_t xing_r;
  oq_time_t now;
  logic     now_valid;
  logic     restart;
  logic     xing_valid;
  logic     flags_mismatch;
  logic     now_mismatch;
  logic     xing_mismatch;

  // Records are drained and discarded during the internal reset
  assign o_xing_ready = 1'b1;
  assign xing_take    = i_xing_valid && ports_open;

  // The sorter closes the old window from the now it sees with the restart
  // flag, so now moves to a record's crossing one cycle after the record and
  // still holds the last crossing of the old time base beside the flag.
  assign flags_nxt.xing_valid = xing_take;
  assign flags_nxt.restart    = xing_take && now_valid && i_xing.restart;

  oq_tmr_reg #(
    .WIDTH       ($bits(flags_t)),
    .RESET_VALUE ('0),
    .SELF_CORRECT(1'b1)
  ) u_flags (
    .i_clk     (i_clk),
    .i_rst_n   (run_rst_n),
    .i_load    (1'b1),
    .i_d       (flags_nxt),
    .o_value   (flags_r),
    .o_mismatch(flags_mismatch)
  );

  oq_tmr_reg #(
    .WIDTH       (XING_W),
    .RESET_VALUE ('0),
    .SELF_CORRECT(1'b1)
  ) u_xing (
    .i_clk     (i_clk),
    .i_rst_n   (run_rst_n),
    .i_load    (xing_take),
    .i_d       (i_xing),
    .o_value   (xing_r),
    .o_mismatch(xing_mismatch)
  );

  oq_tmr_reg #(
    .WIDTH       ($bits(now_t)),
    .RESET_VALUE ('0),
    .SELF_CORRECT(1'b1)
  ) u_now (
    .i_clk     (i_clk),
    .i_rst_n   (run_rst_n),
    .i_load    (xing_valid),
    .i_d       ({xing_r.crossing, 1'b1}),
    .o_value   (now_r),
    .o_mismatch(now_mismatch)
  );

  assign xing_valid = flags_r.xing_valid;
  assign restart    = flags_r.restart;
  assign now        = now_r.now;
  assign now_valid  = now_r.now_valid;

  // ---------------------------------------------------------------------------
  // Upsets
  // ---------------------------------------------------------------------------

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_upset <= 1'b0;
    end else begin
      o_upset <= run_mismatch || ports_mismatch || flags_mismatch || xing_mismatch || now_mismatch;
    end
  end

  // ---------------------------------------------------------------------------
  // Merge
  // ---------------------------------------------------------------------------

  logic       merge_valid;
  oq_record_t merge_record;
  logic       merge_ready;
  logic       column_valid[N_SP_COLS];
  logic       column_ready[N_SP_COLS];

  for (genvar column = 0; column < N_SP_COLS; column++) begin : g_column
    assign column_valid[column] = i_eoc_valid[column] && ports_open;
    assign o_eoc_ready[column]  = column_ready[column] && ports_open;
  end

  oq_merge #(
    .N_INPUTS(N_SP_COLS)
  ) u_merge (
    .i_clk      (i_clk),
    .i_rst_n    (run_rst_n),
    .i_now      (now),
    .i_age_limit(i_cfg.age_limit),
    .i_valid    (column_valid),
    .i_record   (i_eoc_record),
    .o_ready    (column_ready),
    .o_valid    (merge_valid),
    .o_record   (merge_record),
    .i_ready    (merge_ready),
    .o_upset    (o_merge_upset)
  );

  // ---------------------------------------------------------------------------
  // Sorter
  // ---------------------------------------------------------------------------

  logic       sorted_valid;
  oq_sorted_t sorted_data;
  logic       sorted_ready;
  oq_time_t   released;
  logic       released_valid;
  logic       released_restart;

  /* verilator lint_off PINCONNECTEMPTY */
  // The stall flag is for the testbench's statistics only
  oq_sorter #(
    .SORT_WINDOW(SORT_WINDOW),
    .STORE_DEPTH(STORE_DEPTH)
  ) u_sorter (
    .i_clk             (i_clk),
    .i_rst_n           (run_rst_n),
    .i_ram_rst_n       (i_rst_n),
    .i_now             (now),
    .i_now_valid       (now_valid),
    .i_restart         (restart),
    .i_base            (xing_r.base),
    .i_trigger_mode    (i_cfg.trigger_mode),
    .i_valid           (merge_valid),
    .i_record          (merge_record),
    .o_ready           (merge_ready),
    .o_valid           (sorted_valid),
    .o_data            (sorted_data),
    .i_ready           (sorted_ready),
    .o_released        (released),
    .o_released_valid  (released_valid),
    .o_released_restart(released_restart),
    .o_late_inc        (o_late_inc),
    .o_late_column     (o_late_column),
    .o_upset_inc       (o_upset_inc),
    .o_loss_inc        (o_loss_inc),
    .o_loss_packets    (o_loss_packets),
    .o_loss_hits       (o_loss_hits),
    .o_stall           ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // ---------------------------------------------------------------------------
  // Trigger matcher
  // ---------------------------------------------------------------------------

  logic     out_valid;
  oq_out_t  out_data;
  logic     out_ready;
  oq_time_t out_released;
  logic     out_released_valid;
  logic     out_released_restart;

  oq_trigger u_trigger (
    .i_clk             (i_clk),
    .i_rst_n           (run_rst_n),
    .i_ram_rst_n       (i_rst_n),
    .i_trigger_mode    (i_cfg.trigger_mode),
    .i_latency         (i_cfg.trigger_latency),
    .i_window          (i_cfg.trigger_window),
    .i_xing_valid      (xing_valid),
    .i_xing            (xing_r),
    .i_valid           (sorted_valid),
    .i_data            (sorted_data),
    .o_ready           (sorted_ready),
    .i_released        (released),
    .i_released_valid  (released_valid),
    .i_released_restart(released_restart),
    .o_valid           (out_valid),
    .o_data            (out_data),
    .i_ready           (out_ready),
    .o_released        (out_released),
    .o_released_valid  (out_released_valid),
    .o_released_restart(out_released_restart),
    .o_accepted_inc    (o_trigger_accepted_inc),
    .o_refused_inc     (o_trigger_refused_inc),
    .o_unmatched_inc   (o_unmatched_inc),
    .o_unmatched_column(o_unmatched_column),
    .o_truncated_inc   (o_truncated_inc),
    .o_truncated_packets_inc(o_truncated_packets_inc),
    .o_upset           (o_trigger_upset)
  );

  // ---------------------------------------------------------------------------
  // Framer
  // ---------------------------------------------------------------------------

  /* verilator lint_off PINCONNECTEMPTY */
  // Lane states wait for the status registers
  oq_framer u_framer (
    .i_clk             (i_clk),
    .i_rst_n           (run_rst_n),
    .i_lanes           (i_cfg.lanes),
    .i_fine_time       (i_cfg.fine_time),
    .i_trigger_mode    (i_cfg.trigger_mode),
    .i_valid           (out_valid),
    .i_data            (out_data),
    .o_ready           (out_ready),
    .i_released        (out_released),
    .i_released_valid  (out_released_valid),
    .i_released_restart(out_released_restart),
    .i_xing_valid      (xing_valid),
    .i_xing            (xing_r),
    .o_loss_inc        (o_frame_loss_inc),
    .o_loss_packets    (o_frame_loss_packets),
    .o_loss_hits       (o_frame_loss_hits),
    .o_lane_data       (o_lane_data),
    .o_lane_state      (),
    .o_upset           (o_framer_upset)
  );
  /* verilator lint_on PINCONNECTEMPTY */

`ifndef SYNTHESIS
  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

  logic past_valid;

  oq_assert_start u_assert_start (
    .i_clk       (i_clk),
    .o_past_valid(past_valid)
  );

  a_ports_follow_reset :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !$sampled(past_valid))
    ports_open == run_rst_n)
  else $error("oq_periphery: port gate apart from the internal reset");

  a_closed_in_reset :
  assert property (@(posedge i_clk) !run_rst_n |-> o_eoc_ready == '0)
  else $error("oq_periphery: end-of-column ready while in internal reset");

  a_now_steps :
  assert property (@(posedge i_clk) disable iff (!run_rst_n || !$sampled(past_valid))
    xing_valid && now_valid && !xing_r.restart |-> xing_r.crossing == oq_time_t'(now + 1'b1))
  else $error("oq_periphery: crossing records out of sequence");

  a_restart_old_now :
  assert property (@(posedge i_clk) disable iff (!run_rst_n || !$sampled(past_valid))
    restart |-> xing_valid && now_valid && xing_r.restart)
  else $error("oq_periphery: restart flag apart from its record");
`endif

endmodule

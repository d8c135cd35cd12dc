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
  logic run_rst_n_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      run_rst_n_r <= 1'b0;
    end else if (i_cfg_valid) begin
      run_rst_n_r <= 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Time base
  // ---------------------------------------------------------------------------

  logic     xing_take;
  oq_time_t now_r;
  logic     now_valid_r;
  logic     restart_r;
  logic     xing_valid_r;
  oq_xing_t xing_r;

  // Records are drained and discarded during the internal reset
  assign o_xing_ready = 1'b1;
  assign xing_take    = i_xing_valid && run_rst_n_r;

  // The sorter closes the old window from the now it sees with the restart
  // flag, so now moves to a record's crossing one cycle after the record and
  // still holds the last crossing of the old time base beside the flag.
  always_ff @(posedge i_clk) begin
    if (!run_rst_n_r) begin
      now_r        <= '0;
      now_valid_r  <= 1'b0;
      restart_r    <= 1'b0;
      xing_valid_r <= 1'b0;
      xing_r       <= '0;
    end else begin
      restart_r    <= xing_take && now_valid_r && i_xing.restart;
      xing_valid_r <= xing_take;
      if (xing_take) begin
        xing_r <= i_xing;
      end
      if (xing_valid_r) begin
        now_r       <= xing_r.crossing;
        now_valid_r <= 1'b1;
      end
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
    assign column_valid[column] = i_eoc_valid[column] && run_rst_n_r;
    assign o_eoc_ready[column]  = column_ready[column] && run_rst_n_r;
  end

  oq_merge #(
    .N_INPUTS(N_SP_COLS)
  ) u_merge (
    .i_clk      (i_clk),
    .i_rst_n    (run_rst_n_r),
    .i_now      (now_r),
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
    .i_rst_n           (run_rst_n_r),
    .i_ram_rst_n       (i_rst_n),
    .i_now             (now_r),
    .i_now_valid       (now_valid_r),
    .i_restart         (restart_r),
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
    .i_rst_n           (run_rst_n_r),
    .i_ram_rst_n       (i_rst_n),
    .i_trigger_mode    (i_cfg.trigger_mode),
    .i_latency         (i_cfg.trigger_latency),
    .i_window          (i_cfg.trigger_window),
    .i_xing_valid      (xing_valid_r),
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
    .i_rst_n           (run_rst_n_r),
    .i_lanes           (i_cfg.lanes),
    .i_trigger_mode    (i_cfg.trigger_mode),
    .i_valid           (out_valid),
    .i_data            (out_data),
    .o_ready           (out_ready),
    .i_released        (out_released),
    .i_released_valid  (out_released_valid),
    .i_released_restart(out_released_restart),
    .i_xing_valid      (xing_valid_r),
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

  a_closed_in_reset :
  assert property (@(posedge i_clk) !run_rst_n_r |-> o_eoc_ready == '0)
  else $error("oq_periphery: end-of-column ready while in internal reset");

  a_now_steps :
  assert property (@(posedge i_clk) disable iff (!run_rst_n_r || !$sampled(past_valid))
    xing_valid_r && now_valid_r && !xing_r.restart |-> xing_r.crossing == oq_time_t'(now_r + 1'b1))
  else $error("oq_periphery: crossing records out of sequence");

  a_restart_old_now :
  assert property (@(posedge i_clk) disable iff (!run_rst_n_r || !$sampled(past_valid))
    restart_r |-> xing_valid_r && now_valid_r && xing_r.restart)
  else $error("oq_periphery: restart flag apart from its record");
`endif

endmodule

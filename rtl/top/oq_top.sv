// =============================================================================
// oq_top.sv : Oiapoque-ROC readout block
// =============================================================================

module oq_top
  import oq_pkg::*;
(
  input  logic                      i_bx_clk,
  input  logic                      i_bx_rst_n,
  input  logic                      i_per_clk,
  input  logic                      i_per_rst_n,
  input  logic [N_ROWS*N_COLS-1:0]  i_discriminator,
  input  logic [N_ROWS*N_COLS*FINE_BITS-1:0] i_fine_time,
  input  logic [7:0]                i_fastcmd,
  input  logic [3:0]                i_chip_id,
  input  logic                      i_scl,
  input  logic                      i_sda,
  output logic                      o_sda_low,
  output logic                      o_fastcmd_locked,
  output logic [N_LANES*LANE_W-1:0] o_lane_data
);

  localparam int COLUMN_PIXELS = N_STATIONS * SP_PIXELS;
  localparam int LOST_W        = $clog2(2 * COLUMN_PIXELS + 1);
  localparam int UPSET_W       = $clog2(N_STATIONS + 2);

  // ---------------------------------------------------------------------------
  // Bx reset
  // ---------------------------------------------------------------------------

  logic bx_rst_n;
  logic bx_reset_upset;

  oq_bx_reset u_bx_reset (
    .i_clk  (i_bx_clk),
    .i_rst_n(i_bx_rst_n),
    .o_rst_n(bx_rst_n),
    .o_upset(bx_reset_upset)
  );

  // ---------------------------------------------------------------------------
  // Fast commands and time base
  // ---------------------------------------------------------------------------

  logic [7:0]      lock_count;
  logic [7:0]      unlock_count;
  oq_label_t       bcr_value;
  oq_time_t        crossing;
  oq_base_t        base;
  logic            xing_valid;
  oq_xing_t        xing;
  logic            xing_fifo_ready;
  logic            xing_wr_rst_n;
  logic            fastcmd_locked;
  logic            fastcmd_corrected;
  logic            fastcmd_dropped;
  logic            fastcmd_trigger;
  logic            fastcmd_bcr;
  logic            fastcmd_ecr;
  logic            fastcmd_cal;
  logic            fastcmd_upset;

  oq_fastcmd u_fastcmd (
    .i_clk            (i_bx_clk),
    .i_rst_n          (bx_rst_n),
    .i_per_rst_n      (i_per_rst_n),
    .i_fastcmd        (i_fastcmd),
    .i_lock_count     (lock_count),
    .i_unlock_count   (unlock_count),
    .i_bcr_value      (bcr_value),
    .o_crossing       (crossing),
    .o_base           (base),
    .o_xing_valid     (xing_valid),
    .o_xing           (xing),
    .i_xing_ready     (xing_fifo_ready),
    .o_xing_rst_n     (xing_wr_rst_n),
    .o_locked         (fastcmd_locked),
    .o_cal            (fastcmd_cal),
    .o_corrected_inc  (fastcmd_corrected),
    .o_dropped_inc    (fastcmd_dropped),
    .o_trigger_inc    (fastcmd_trigger),
    .o_bcr_inc        (fastcmd_bcr),
    .o_ecr_inc        (fastcmd_ecr),
    .o_upset          (fastcmd_upset)
  );

  assign o_fastcmd_locked = fastcmd_locked;

  // ---------------------------------------------------------------------------
  // Crossing records into the periphery
  // ---------------------------------------------------------------------------

  logic     per_xing_valid;
  oq_xing_t per_xing;
  logic     per_xing_ready;

  logic xing_wr_upset;
  logic xing_rd_upset;

  /* verilator lint_off PINCONNECTEMPTY */
  // Records offered while the FIFO is closed are dropped on purpose. The
  // decoder resets the write side only while both resets are asserted, so a
  // bx reset alone leaves the FIFO open.
  oq_xing_fifo #(
    .DEPTH(XING_FIFO_DEPTH)
  ) u_xing_fifo (
    .i_wr_clk     (i_bx_clk),
    .i_wr_rst_n   (xing_wr_rst_n),
    .i_wr_valid   (xing_valid),
    .i_wr_data    (xing),
    .o_wr_ready   (xing_fifo_ready),
    .o_wr_open    (),
    .o_wr_restart (),
    .o_wr_mismatch(xing_wr_upset),
    .i_rd_clk     (i_per_clk),
    .i_rd_rst_n   (i_per_rst_n),
    .o_rd_valid   (per_xing_valid),
    .o_rd_data    (per_xing),
    .i_rd_ready   (per_xing_ready),
    .o_rd_open    (),
    .o_rd_mismatch(xing_rd_upset)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // ---------------------------------------------------------------------------
  // Slow control and register bridge
  // ---------------------------------------------------------------------------

  oq_per_cfg_t bx_cfg;
  oq_per_cfg_t per_cfg;
  logic        per_cfg_valid;
  logic        bx_per_ready;
  logic        test_pulse;

  logic [N_SP_COLS-1:0]                    cfg_we;
  logic [STATION_W-1:0]                    cfg_station;
  logic [STATION_CFG_W-1:0]                cfg_data;
  logic [N_SP_COLS-1:0][STATION_CFG_W-1:0] cfg_rdata;

  logic                  cnt_req;
  logic                  cnt_write;
  logic [CNT_ADDR_W-1:0] cnt_addr;
  oq_reg_data_t          cnt_wdata;
  logic                  cnt_ack;
  oq_reg_data_t          cnt_rdata;

  logic        slowctrl_upset;
  logic        bridge_bx_upset;
  logic        bridge_per_upset;

  oq_slowctrl u_slowctrl (
    .i_clk            (i_bx_clk),
    .i_rst_n          (bx_rst_n),
    .i_scl            (i_scl),
    .i_sda            (i_sda),
    .o_sda_low        (o_sda_low),
    .i_chip_id        (i_chip_id),
    .o_lock_count     (lock_count),
    .o_unlock_count   (unlock_count),
    .o_bcr_value      (bcr_value),
    .o_per_cfg        (bx_cfg),
    .i_locked         (fastcmd_locked),
    .i_per_ready      (bx_per_ready),
    .i_cal            (fastcmd_cal),
    .o_test_pulse     (test_pulse),
    .o_cfg_we         (cfg_we),
    .o_cfg_station    (cfg_station),
    .o_cfg_data       (cfg_data),
    .i_cfg_rdata      (cfg_rdata),
    .o_cnt_req        (cnt_req),
    .o_cnt_write      (cnt_write),
    .o_cnt_addr       (cnt_addr),
    .o_cnt_wdata      (cnt_wdata),
    .i_cnt_ack        (cnt_ack),
    .i_cnt_rdata      (cnt_rdata),
    .o_upset          (slowctrl_upset)
  );

  oq_bridge u_bridge (
    .i_bx_clk       (i_bx_clk),
    .i_bx_rst_n     (bx_rst_n),
    .i_cfg          (bx_cfg),
    .o_bx_per_ready (bx_per_ready),
    .o_bx_upset     (bridge_bx_upset),
    .i_per_clk      (i_per_clk),
    .i_per_rst_n    (i_per_rst_n),
    .o_per_cfg      (per_cfg),
    .o_per_cfg_valid(per_cfg_valid),
    .o_per_upset    (bridge_per_upset)
  );

  // ---------------------------------------------------------------------------
  // Columns and ends of column
  // ---------------------------------------------------------------------------

  logic [N_SP_COLS-1:0] eoc_valid;
  oq_record_t           eoc_record[N_SP_COLS];
  logic [N_SP_COLS-1:0] eoc_ready;

  logic [STATION_W-1:0]                   scrub_station;
  logic [N_SP_COLS-1:0][HITS_W-1:0]       hits_inc;
  logic [N_SP_COLS-1:0][LOST_W-1:0]       lost_hits_inc;
  logic [N_SP_COLS-1:0]                   overflow_packets_inc;
  logic [N_SP_COLS-1:0][HITS_W-1:0]       overflow_hits_inc;
  logic [N_SP_COLS-1:0][UPSET_W-1:0]      column_upset_inc;
  logic [N_SP_COLS-1:0]                   eoc_upset;
  logic [N_SP_COLS-1:0]                   eoc_rd_upset;

  for (genvar column = 0; column < N_SP_COLS; column++) begin : g_column
    logic [COLUMN_PIXELS-1:0] discriminator;
    logic [COLUMN_PIXELS*FINE_BITS-1:0] fine_time;
    logic                     bus_valid;
    oq_bus_packet_t           bus_packet;

    // Station-major order inside the column
    for (genvar station = 0; station < N_STATIONS; station++) begin : g_station
      for (genvar pixel = 0; pixel < SP_PIXELS; pixel++) begin : g_pixel
        localparam int ROW = SP_ROWS * station + pixel / SP_COLS;
        localparam int COL = SP_COLS * column + pixel % SP_COLS;

        assign discriminator[station*SP_PIXELS+pixel] = i_discriminator[ROW*N_COLS+COL];
        assign fine_time[(station*SP_PIXELS+pixel)*FINE_BITS+:FINE_BITS] =
            i_fine_time[(ROW*N_COLS+COL)*FINE_BITS+:FINE_BITS];
      end
    end

    oq_column #(
      .N_STATIONS(N_STATIONS)
    ) u_column (
      .i_clk          (i_bx_clk),
      .i_rst_n        (bx_rst_n),
      .i_crossing     (crossing),
      .i_discriminator(discriminator),
      .i_fine_time    (fine_time),
      .i_test_pulse   (test_pulse),
      .i_cfg_we       (cfg_we[column]),
      .i_cfg_station  (cfg_station),
      .i_cfg_data     (cfg_data),
      .o_cfg_rdata    (cfg_rdata[column]),
      .i_scrub_station(scrub_station),
      .o_bus_valid    (bus_valid),
      .o_bus_packet   (bus_packet),
      .o_lost_hits    (lost_hits_inc[column]),
      .o_upset_inc    (column_upset_inc[column])
    );

    oq_eoc #(
      .COLUMN(column)
    ) u_eoc (
      .i_bx_clk              (i_bx_clk),
      .i_bx_rst_n            (bx_rst_n),
      .i_base                (base),
      .i_bus_valid           (bus_valid),
      .i_bus_packet          (bus_packet),
      .o_hits_inc            (hits_inc[column]),
      .o_overflow_packets_inc(overflow_packets_inc[column]),
      .o_overflow_hits_inc   (overflow_hits_inc[column]),
      .o_upset               (eoc_upset[column]),
      .i_per_clk             (i_per_clk),
      .i_per_rst_n           (i_per_rst_n),
      .o_valid               (eoc_valid[column]),
      .o_record              (eoc_record[column]),
      .i_ready               (eoc_ready[column]),
      .o_rd_upset            (eoc_rd_upset[column])
    );
  end

  // ---------------------------------------------------------------------------
  // Periphery
  // ---------------------------------------------------------------------------

  localparam int REFUSED_INC_W = $clog2(TRIG_PENDING + 1);

  logic [LANE_W-1:0]        lane_data[N_LANES];
  logic                     late_inc;
  logic [COL_W-1:0]         late_column;
  logic                     loss_inc;
  logic [GAP_COUNT_W-1:0]   loss_packets;
  logic [GAP_COUNT_W-1:0]   loss_hits;
  logic                     frame_loss_inc;
  logic [GAP_COUNT_W-1:0]   frame_loss_packets;
  logic [GAP_COUNT_W-1:0]   frame_loss_hits;
  logic [1:0]               sorter_upset_inc;
  logic                     merge_upset;
  logic                     trigger_upset;
  logic                     framer_upset;
  logic                     periphery_upset;
  logic                     trigger_accepted_inc;
  logic [REFUSED_INC_W-1:0] trigger_refused_inc;
  logic                     unmatched_inc;
  logic [COL_W-1:0]         unmatched_column;
  logic                     truncated_inc;
  logic                     truncated_packets_inc;

  oq_periphery u_periphery (
    .i_clk                 (i_per_clk),
    .i_rst_n               (i_per_rst_n),
    .i_eoc_valid           (eoc_valid),
    .i_eoc_record          (eoc_record),
    .o_eoc_ready           (eoc_ready),
    .i_xing_valid          (per_xing_valid),
    .i_xing                (per_xing),
    .o_xing_ready          (per_xing_ready),
    .i_cfg                 (per_cfg),
    .i_cfg_valid           (per_cfg_valid),
    .o_lane_data           (lane_data),
    .o_late_inc            (late_inc),
    .o_late_column         (late_column),
    .o_loss_inc            (loss_inc),
    .o_loss_packets        (loss_packets),
    .o_loss_hits           (loss_hits),
    .o_frame_loss_inc      (frame_loss_inc),
    .o_frame_loss_packets  (frame_loss_packets),
    .o_frame_loss_hits     (frame_loss_hits),
    .o_upset_inc           (sorter_upset_inc),
    .o_merge_upset         (merge_upset),
    .o_trigger_upset       (trigger_upset),
    .o_framer_upset        (framer_upset),
    .o_upset               (periphery_upset),
    .o_trigger_accepted_inc(trigger_accepted_inc),
    .o_trigger_refused_inc (trigger_refused_inc),
    .o_unmatched_inc       (unmatched_inc),
    .o_unmatched_column    (unmatched_column),
    .o_truncated_inc       (truncated_inc),
    .o_truncated_packets_inc(truncated_packets_inc)
  );

  for (genvar lane = 0; lane < N_LANES; lane++) begin : g_lane
    assign o_lane_data[lane*LANE_W+:LANE_W] = lane_data[lane];
  end

  // ---------------------------------------------------------------------------
  // Counter bank and scrubber
  // ---------------------------------------------------------------------------

  oq_seu #(
    .LOST_W           (LOST_W),
    .UPSET_W          (UPSET_W),
    .BX_UPSET_SOURCES (5),
    .PER_UPSET_SOURCES(6)
  ) u_seu (
    .i_bx_clk              (i_bx_clk),
    .i_bx_rst_n            (bx_rst_n),
    .o_scrub_station       (scrub_station),
    .i_hits_inc            (hits_inc),
    .i_lost_hits_inc       (lost_hits_inc),
    .i_overflow_packets_inc(overflow_packets_inc),
    .i_overflow_hits_inc   (overflow_hits_inc),
    .i_column_upset_inc    (column_upset_inc),
    .i_eoc_upset           (eoc_upset),
    .i_bx_upset            ({bx_reset_upset, bridge_bx_upset, fastcmd_upset, slowctrl_upset, xing_wr_upset}),
    .i_fast_corrected      (fastcmd_corrected),
    .i_fast_dropped        (fastcmd_dropped),
    .i_fast_trigger        (fastcmd_trigger),
    .i_fast_bcr            (fastcmd_bcr),
    .i_fast_ecr            (fastcmd_ecr),
    .i_fast_cal            (fastcmd_cal),
    .i_cnt_req             (cnt_req),
    .i_cnt_write           (cnt_write),
    .i_cnt_addr            (cnt_addr),
    .i_cnt_wdata           (cnt_wdata),
    .o_cnt_ack             (cnt_ack),
    .o_cnt_rdata           (cnt_rdata),
    .i_per_clk             (i_per_clk),
    .i_per_rst_n           (i_per_rst_n),
    .i_late_inc            (late_inc),
    .i_late_column         (late_column),
    .i_loss_inc            (loss_inc),
    .i_loss_packets        (loss_packets),
    .i_loss_hits           (loss_hits),
    .i_frame_loss_inc      (frame_loss_inc),
    .i_frame_loss_packets  (frame_loss_packets),
    .i_frame_loss_hits     (frame_loss_hits),
    .i_sorter_upset_inc    (sorter_upset_inc),
    .i_eoc_rd_upset        (eoc_rd_upset),
    .i_per_upset           ({periphery_upset, bridge_per_upset, framer_upset, trigger_upset, merge_upset, xing_rd_upset}),
    .i_trigger_accepted_inc(trigger_accepted_inc),
    .i_trigger_refused_inc (trigger_refused_inc),
    .i_unmatched_inc       (unmatched_inc),
    .i_unmatched_column    (unmatched_column),
    .i_truncated_inc       (truncated_inc),
    .i_truncated_packets_inc(truncated_packets_inc)
  );

endmodule

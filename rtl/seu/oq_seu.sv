// =============================================================================
// oq_seu.sv : counter bank and configuration scrubber
// =============================================================================

module oq_seu
  import oq_pkg::*;
  import oq_seu_pkg::*;
#(
    parameter int LOST_W            = 1,
    parameter int UPSET_W           = 1,
    parameter int BX_UPSET_SOURCES  = 1,
    parameter int PER_UPSET_SOURCES = 1
) (
    // ---------------------------------------------------------------------------
    // bx domain
    // ---------------------------------------------------------------------------

    input logic i_bx_clk,
    input logic i_bx_rst_n,

    // Scrubber
    output logic [STATION_W-1:0] o_scrub_station,

    // Column increments
    input logic [N_SP_COLS-1:0][ HITS_W-1:0] i_hits_inc,
    input logic [N_SP_COLS-1:0][ LOST_W-1:0] i_lost_hits_inc,
    input logic [N_SP_COLS-1:0]              i_overflow_packets_inc,
    input logic [N_SP_COLS-1:0][ HITS_W-1:0] i_overflow_hits_inc,
    input logic [N_SP_COLS-1:0][UPSET_W-1:0] i_column_upset_inc,
    input logic [N_SP_COLS-1:0]              i_eoc_upset,

    // Chip-wide increments
    input logic [BX_UPSET_SOURCES-1:0] i_bx_upset,
    input logic                        i_fast_corrected,
    input logic                        i_fast_dropped,
    input logic                        i_fast_trigger,
    input logic                        i_fast_bcr,
    input logic                        i_fast_ecr,
    input logic                        i_fast_cal,

    // Access port
    input  logic                  i_cnt_req,
    input  logic                  i_cnt_write,
    input  logic [CNT_ADDR_W-1:0] i_cnt_addr,
    input  logic [REG_DATA_W-1:0] i_cnt_wdata,
    output logic                  o_cnt_ack,
    output logic [REG_DATA_W-1:0] o_cnt_rdata,

    // ---------------------------------------------------------------------------
    // Periphery
    // ---------------------------------------------------------------------------

    input logic                              i_per_clk,
    input logic                              i_per_rst_n,
    input logic                              i_late_inc,
    input logic [                 COL_W-1:0] i_late_column,
    input logic                              i_loss_inc,
    input logic [           GAP_COUNT_W-1:0] i_loss_packets,
    input logic [           GAP_COUNT_W-1:0] i_loss_hits,
    input logic                              i_frame_loss_inc,
    input logic [           GAP_COUNT_W-1:0] i_frame_loss_packets,
    input logic [           GAP_COUNT_W-1:0] i_frame_loss_hits,
    input logic [                       1:0] i_sorter_upset_inc,
    input logic [             N_SP_COLS-1:0] i_eoc_rd_upset,
    input logic [     PER_UPSET_SOURCES-1:0] i_per_upset,
    input logic                              i_trigger_accepted_inc,
    input logic [$clog2(TRIG_PENDING+1)-1:0] i_trigger_refused_inc,
    input logic                              i_unmatched_inc,
    input logic [                 COL_W-1:0] i_unmatched_column,
    input logic                              i_truncated_inc,
    input logic                              i_truncated_packets_inc
);

  // ---------------------------------------------------------------------------
  // Scrubber
  // ---------------------------------------------------------------------------

  logic scrub_mismatch;

  oq_seu_scrubber #(
      .N_STATIONS(N_STATIONS)
  ) u_scrubber (
      .i_clk     (i_bx_clk),
      .i_rst_n   (i_bx_rst_n),
      .o_station (o_scrub_station),
      .o_mismatch(scrub_mismatch)
  );

  // ---------------------------------------------------------------------------
  // Access
  // ---------------------------------------------------------------------------

  logic                           bx_clear;
  logic                           bx_read;
  logic                           bx_read_chip;
  logic             [INDEX_W-1:0] bx_read_index;
  logic             [ KIND_W-1:0] bx_read_kind;
  oq_count_t                      bx_value;
  logic                           access_bx_mismatch;
  logic                           per_req_valid;
  oq_cnt_request_t                per_req;
  logic                           per_req_ready;
  logic                           per_resp_valid;
  oq_cnt_response_t               per_resp;
  logic                           per_resp_ready;
  logic                           access_per_mismatch;

  oq_seu_access #(
      .N_COLUMNS(N_SP_COLS)
  ) u_access (
      .i_bx_clk        (i_bx_clk),
      .i_bx_rst_n      (i_bx_rst_n),
      .i_cnt_req       (i_cnt_req),
      .i_cnt_write     (i_cnt_write),
      .i_cnt_addr      (i_cnt_addr),
      .i_cnt_wdata     (i_cnt_wdata),
      .o_cnt_ack       (o_cnt_ack),
      .o_cnt_rdata     (o_cnt_rdata),
      .o_bx_clear      (bx_clear),
      .o_bx_read       (bx_read),
      .o_bx_read_chip  (bx_read_chip),
      .o_bx_read_index (bx_read_index),
      .o_bx_read_kind  (bx_read_kind),
      .i_bx_value      (bx_value),
      .o_bx_mismatch   (access_bx_mismatch),
      .i_per_clk       (i_per_clk),
      .i_per_rst_n     (i_per_rst_n),
      .o_per_req_valid (per_req_valid),
      .o_per_req       (per_req),
      .i_per_req_ready (per_req_ready),
      .i_per_resp_valid(per_resp_valid),
      .i_per_resp      (per_resp),
      .o_per_resp_ready(per_resp_ready),
      .o_per_mismatch  (access_per_mismatch)
  );

  // ---------------------------------------------------------------------------
  // Counter banks
  // ---------------------------------------------------------------------------

  oq_seu_bx_bank #(
      .N_COLUMNS    (N_SP_COLS),
      .HITS_W       (HITS_W),
      .LOST_W       (LOST_W),
      .UPSET_W      (UPSET_W),
      .UPSET_SOURCES(BX_UPSET_SOURCES + 2)
  ) u_bx_bank (
      .i_clk                 (i_bx_clk),
      .i_rst_n               (i_bx_rst_n),
      .i_hits_inc            (i_hits_inc),
      .i_lost_hits_inc       (i_lost_hits_inc),
      .i_overflow_packets_inc(i_overflow_packets_inc),
      .i_overflow_hits_inc   (i_overflow_hits_inc),
      .i_column_upset_inc    (i_column_upset_inc),
      .i_eoc_upset           (i_eoc_upset),
      .i_upset               ({i_bx_upset, scrub_mismatch, access_bx_mismatch}),
      .i_fast_corrected      (i_fast_corrected),
      .i_fast_dropped        (i_fast_dropped),
      .i_fast_trigger        (i_fast_trigger),
      .i_fast_bcr            (i_fast_bcr),
      .i_fast_ecr            (i_fast_ecr),
      .i_fast_cal            (i_fast_cal),
      .i_clear               (bx_clear),
      .i_read                (bx_read),
      .i_read_chip           (bx_read_chip),
      .i_read_index          (bx_read_index),
      .i_read_kind           (bx_read_kind),
      .o_value               (bx_value)
  );

  oq_seu_per_bank #(
      .N_COLUMNS    (N_SP_COLS),
      .UPSET_SOURCES(PER_UPSET_SOURCES + 1)
  ) u_per_bank (
      .i_clk                  (i_per_clk),
      .i_rst_n                (i_per_rst_n),
      .i_late_inc             (i_late_inc),
      .i_late_column          (i_late_column),
      .i_loss_inc             (i_loss_inc),
      .i_loss_packets         (i_loss_packets),
      .i_loss_hits            (i_loss_hits),
      .i_frame_loss_inc       (i_frame_loss_inc),
      .i_frame_loss_packets   (i_frame_loss_packets),
      .i_frame_loss_hits      (i_frame_loss_hits),
      .i_sorter_upset_inc     (i_sorter_upset_inc),
      .i_eoc_upset            (i_eoc_rd_upset),
      .i_upset                ({i_per_upset, access_per_mismatch}),
      .i_trigger_accepted_inc (i_trigger_accepted_inc),
      .i_trigger_refused_inc  (i_trigger_refused_inc),
      .i_unmatched_inc        (i_unmatched_inc),
      .i_unmatched_column     (i_unmatched_column),
      .i_truncated_inc        (i_truncated_inc),
      .i_truncated_packets_inc(i_truncated_packets_inc),
      .i_req_valid            (per_req_valid),
      .i_req                  (per_req),
      .o_req_ready            (per_req_ready),
      .o_resp_valid           (per_resp_valid),
      .o_resp                 (per_resp),
      .i_resp_ready           (per_resp_ready)
  );

endmodule

// =============================================================================
// oq_cover_framer.sv : cover groups of the lanes and record labels
// =============================================================================

module oq_cover_framer
  import oq_pkg::*;
#(
  parameter int LANES = oq_pkg::N_LANES
) (
  input logic         i_clk,
  input logic         i_rst_n,
  input logic         i_enable[LANES],
  input logic         i_xing_valid,
  input oq_xing_t     i_xing,
  input logic         i_take,
  input oq_out_kind_e i_kind,
  input oq_sorted_t   i_sorted,
  input logic         i_take_start,
  input logic         i_fine_time,
  input logic         i_unit_fine,
  input logic         i_packet,
  input logic         i_packet_fine,
  input oq_record_t   i_packet_record
);

  localparam int LANES_MAX = 4;

  // ---------------------------------------------------------------------------
  // Lanes
  // ---------------------------------------------------------------------------

  logic [LANES_MAX-1:0] enable;
  logic [LANES_MAX-1:0] enable_r;
  logic [LANES_MAX-1:0] turned_on;
  logic [LANES_MAX-1:0] turned_off;
  logic [2:0]           in_use;

  always_comb begin
    enable = '0;
    for (int lane = 0; lane < LANES; lane++) enable[lane] = i_enable[lane];
    in_use = 3'($countones(enable));
  end

  always_ff @(posedge i_clk) begin
    enable_r <= enable;
  end

  assign turned_on  = enable & ~enable_r;
  assign turned_off = ~enable & enable_r;

  covergroup cg_lanes @(posedge i_clk);
    option.per_instance = 0;
    lanes : coverpoint in_use iff (i_rst_n) {
      bins one   = {1};
      bins two   = {2};
      bins three = {3};
      bins four  = {4};
    }
    lane_2_on : coverpoint turned_on[1] iff (i_rst_n) {
      bins change = {1'b1};
    }
    lane_3_on : coverpoint turned_on[2] iff (i_rst_n) {
      bins change = {1'b1};
    }
    lane_4_on : coverpoint turned_on[3] iff (i_rst_n) {
      bins change = {1'b1};
    }
    lane_2_off : coverpoint turned_off[1] iff (i_rst_n) {
      bins change = {1'b1};
    }
    lane_3_off : coverpoint turned_off[2] iff (i_rst_n) {
      bins change = {1'b1};
    }
    lane_4_off : coverpoint turned_off[3] iff (i_rst_n) {
      bins change = {1'b1};
    }
  endgroup

  cg_lanes lanes = new;

  // ---------------------------------------------------------------------------
  // Boundaries behind late and gap records
  // ---------------------------------------------------------------------------

  // The newest BCR and ECR of the current time base, from the crossing
  // records. A record of another time base was cut off by a bx reset.
  oq_time_t now_r;
  oq_base_t base_r;
  logic     base_valid_r;
  oq_time_t bcr_r;
  logic     bcr_valid_r;
  oq_time_t ecr_r;
  logic     ecr_valid_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      base_valid_r <= 1'b0;
      bcr_valid_r  <= 1'b0;
      ecr_valid_r  <= 1'b0;
    end else if (i_xing_valid) begin
      now_r        <= i_xing.crossing;
      base_r       <= i_xing.base;
      base_valid_r <= 1'b1;
      if (i_xing.restart || i_xing.base != base_r) begin
        bcr_valid_r <= 1'b0;
        ecr_valid_r <= 1'b0;
      end
      if (i_xing.bcr) begin
        bcr_r       <= i_xing.crossing;
        bcr_valid_r <= 1'b1;
      end
      if (i_xing.ecr) begin
        ecr_r       <= i_xing.crossing;
        ecr_valid_r <= 1'b1;
      end
    end
  end

  logic     record;
  logic     late;
  logic     gap;
  oq_time_t crossing;
  logic     across_bcr;
  logic     across_ecr;
  logic     across_reset;

  assign record   = i_take && (i_kind == OUT_RECORD);
  assign late     = record && i_sorted.late && (i_sorted.record.kind == REC_PACKET);
  assign gap      = record && (i_sorted.record.kind == REC_GAP);
  assign crossing = i_sorted.record.crossing;

  assign across_reset = base_valid_r && (i_sorted.record.base != base_r);
  assign across_bcr   = !across_reset && bcr_valid_r && (age_of(now_r, crossing) > age_of(now_r, bcr_r));
  assign across_ecr   = !across_reset && ecr_valid_r && (age_of(now_r, crossing) > age_of(now_r, ecr_r));

  covergroup cg_record_labels @(posedge i_clk);
    option.per_instance = 0;
    late_record : coverpoint {across_bcr, across_ecr, across_reset} iff (i_rst_n && late) {
      wildcard bins across_bcr      = {3'b1??};
      wildcard bins across_ecr      = {3'b?1?};
      wildcard bins across_bx_reset = {3'b??1};
    }
    gap_record : coverpoint {across_bcr, across_ecr, across_reset} iff (i_rst_n && gap) {
      wildcard bins across_bcr      = {3'b1??};
      wildcard bins across_ecr      = {3'b?1?};
      wildcard bins across_bx_reset = {3'b??1};
    }
  endgroup

  cg_record_labels record_labels = new;

  // ---------------------------------------------------------------------------
  // Fine time
  // ---------------------------------------------------------------------------

  // A FINE_TIME change takes effect at the first item of a crossing or event
  typedef enum logic [1:0] {
    UNIT_CROSSING = 2'd0,
    UNIT_EVENT    = 2'd1,
    UNIT_LATE     = 2'd2,
    UNIT_GAP      = 2'd3
  } unit_kind_e;

  unit_kind_e        unit_kind;
  logic              fine_change;
  logic [HITS_W-1:0] packet_hits;

  assign unit_kind   = (i_kind == OUT_EVENT_START) ? UNIT_EVENT
                     : (i_sorted.record.kind == REC_GAP) ? UNIT_GAP
                     : i_sorted.late ? UNIT_LATE : UNIT_CROSSING;
  assign fine_change = i_take_start && (i_fine_time != i_unit_fine);
  assign packet_hits = hit_count(i_packet_record.hitmap);

  covergroup cg_fine_time @(posedge i_clk);
    option.per_instance = 0;
    boundary : coverpoint unit_kind iff (i_rst_n && fine_change) {
      bins crossing_start = {UNIT_CROSSING};
      bins event_start    = {UNIT_EVENT};
      bins late           = {UNIT_LATE};
      bins gap            = {UNIT_GAP};
    }
    direction : coverpoint i_fine_time iff (i_rst_n && fine_change) {
      bins set   = {1'b1};
      bins clear = {1'b0};
    }
    boundary_direction : cross boundary, direction;
    packet_ft : coverpoint packet_hits iff (i_rst_n && i_packet && i_packet_fine) {
      bins one  = {1};
      bins full = {SP_PIXELS};
    }
  endgroup

  cg_fine_time fine_time = new;

endmodule

bind oq_framer oq_cover_framer #(
  .LANES(N_LANES)
) u_cover (
  .i_clk          (i_clk),
  .i_rst_n        (i_rst_n),
  .i_enable       (lane_enable_r),
  .i_xing_valid   (i_xing_valid),
  .i_xing         (i_xing),
  .i_take         (take),
  .i_kind         (i_data.kind),
  .i_sorted       (i_data.sorted),
  .i_take_start   (take_start),
  .i_fine_time    (i_fine_time),
  .i_unit_fine    (unit_fine),
  .i_packet       (s1_move && keep && s1_data_r.kind == OUT_RECORD
                    && s1_data_r.sorted.record.kind == REC_PACKET),
  .i_packet_fine  (s1_fine_r),
  .i_packet_record(s1_data_r.sorted.record)
);

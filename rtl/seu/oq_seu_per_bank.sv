// =============================================================================
// oq_seu_per_bank.sv : periphery counters and their access service
// =============================================================================

module oq_seu_per_bank
  import oq_seu_pkg::*;
#(
    parameter  int N_COLUMNS     = oq_pkg::N_SP_COLS,
    parameter  int UPSET_SOURCES = 1,
    localparam int COL_W         = oq_pkg::COL_W,
    localparam int LOSS_W        = oq_pkg::GAP_COUNT_W,
    localparam int REFUSED_W     = $clog2(oq_pkg::TRIG_PENDING + 1)
) (
    input logic i_clk,
    input logic i_rst_n,

    // Increments
    input logic                     i_late_inc,
    input logic [        COL_W-1:0] i_late_column,
    input logic                     i_loss_inc,
    input logic [       LOSS_W-1:0] i_loss_packets,
    input logic [       LOSS_W-1:0] i_loss_hits,
    input logic                     i_frame_loss_inc,
    input logic [       LOSS_W-1:0] i_frame_loss_packets,
    input logic [       LOSS_W-1:0] i_frame_loss_hits,
    input logic [              1:0] i_sorter_upset_inc,
    input logic [    N_COLUMNS-1:0] i_eoc_upset,
    input logic [UPSET_SOURCES-1:0] i_upset,
    input logic                     i_trigger_accepted_inc,
    input logic [    REFUSED_W-1:0] i_trigger_refused_inc,
    input logic                     i_unmatched_inc,
    input logic [        COL_W-1:0] i_unmatched_column,
    input logic                     i_truncated_inc,
    input logic                     i_truncated_packets_inc,

    // Requests from the bx domain
    input  logic             i_req_valid,
    input  oq_cnt_request_t  i_req,
    output logic             o_req_ready,
    output logic             o_resp_valid,
    output oq_cnt_response_t o_resp,
    input  logic             i_resp_ready
);

  localparam int UPSET_BITS = N_COLUMNS + UPSET_SOURCES + 1;
  localparam int UPSET_BITS_W = $clog2(UPSET_BITS + 1);
  localparam int UPSET_W = UPSET_BITS_W + 1;
  localparam int GROUPS = (N_COLUMNS + MUX_WAYS - 1) / MUX_WAYS;
  localparam int WAY_W = $clog2(MUX_WAYS);
  localparam int LOSS_SUM_W = LOSS_W + 1;

  // ---------------------------------------------------------------------------
  // Input registers
  // ---------------------------------------------------------------------------

  // Sorter and framer losses of one cycle are added before they are counted
  function automatic logic [LOSS_SUM_W-1:0] loss_sum(logic store_inc, logic [LOSS_W-1:0] store,
                                                     logic frame_inc, logic [LOSS_W-1:0] frame);
    logic [LOSS_SUM_W-1:0] sum;
    sum = '0;
    if (store_inc) begin
      sum = LOSS_SUM_W'(store);
    end
    if (frame_inc) begin
      sum = sum + LOSS_SUM_W'(frame);
    end
    return sum;
  endfunction

  logic                  late_r;
  logic [     COL_W-1:0] late_column_r;
  logic [LOSS_SUM_W-1:0] loss_packets_r;
  logic [LOSS_SUM_W-1:0] loss_hits_r;
  logic [           1:0] sorter_upsets_r;
  logic [           1:0] sorter_upsets_late_r;
  logic                  accepted_r;
  logic [ REFUSED_W-1:0] refused_r;
  logic                  unmatched_r;
  logic [     COL_W-1:0] unmatched_column_r;
  logic                  truncated_r;
  logic                  truncated_packets_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      late_r               <= 1'b0;
      late_column_r        <= '0;
      loss_packets_r       <= '0;
      loss_hits_r          <= '0;
      sorter_upsets_r      <= '0;
      sorter_upsets_late_r <= '0;
      accepted_r           <= 1'b0;
      refused_r            <= '0;
      unmatched_r          <= 1'b0;
      unmatched_column_r   <= '0;
      truncated_r          <= 1'b0;
      truncated_packets_r  <= 1'b0;
    end else begin
      late_r <= i_late_inc;
      late_column_r <= i_late_column;
      loss_packets_r <= loss_sum(
          i_loss_inc, i_loss_packets, i_frame_loss_inc, i_frame_loss_packets
      );
      loss_hits_r <= loss_sum(i_loss_inc, i_loss_hits, i_frame_loss_inc, i_frame_loss_hits);
      sorter_upsets_r <= i_sorter_upset_inc;
      sorter_upsets_late_r <= sorter_upsets_r;
      accepted_r <= i_trigger_accepted_inc;
      refused_r <= i_trigger_refused_inc;
      unmatched_r <= i_unmatched_inc;
      unmatched_column_r <= i_unmatched_column;
      truncated_r <= i_truncated_inc;
      truncated_packets_r <= i_truncated_packets_inc;
    end
  end

  // Upset flags of the ends of column, other units and the access service,
  // counted in two stages and joined by the sorter's count delayed to match
  logic                    service_mismatch;
  logic [UPSET_BITS_W-1:0] flag_upsets;
  logic [     UPSET_W-1:0] upsets;

  oq_seu_sum #(
      .N    (UPSET_BITS),
      .WIDTH(1)
  ) u_upset_count (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_values({service_mismatch, i_upset, i_eoc_upset}),
      .o_sum   (flag_upsets)
  );

  assign upsets = UPSET_W'(flag_upsets) + UPSET_W'(sorter_upsets_late_r);

  // ---------------------------------------------------------------------------
  // Counters
  // ---------------------------------------------------------------------------

  logic      clear;
  oq_count_t late_count     [   N_COLUMNS];
  oq_count_t unmatched_count[   N_COLUMNS];
  oq_count_t chip_count     [PER_COUNTERS];

  for (genvar c = 0; c < N_COLUMNS; c++) begin : g_late
    oq_seu_counter #(
        .INC_W(1)
    ) u_late (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_clear(clear),
        .i_inc  (late_r && (late_column_r == COL_W'(c))),
        .o_count(late_count[c])
    );

    oq_seu_counter #(
        .INC_W(1)
    ) u_unmatched (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_clear(clear),
        .i_inc  (unmatched_r && (unmatched_column_r == COL_W'(c))),
        .o_count(unmatched_count[c])
    );
  end

  oq_seu_counter #(
      .INC_W(UPSET_W)
  ) u_upsets (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_clear(clear),
      .i_inc  (upsets),
      .o_count(chip_count[PER_UPSETS])
  );

  oq_seu_counter #(
      .INC_W(LOSS_SUM_W)
  ) u_lost_packets (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_clear(clear),
      .i_inc  (loss_packets_r),
      .o_count(chip_count[PER_LOST_PACKETS])
  );

  oq_seu_counter #(
      .INC_W(LOSS_SUM_W)
  ) u_lost_hits (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_clear(clear),
      .i_inc  (loss_hits_r),
      .o_count(chip_count[PER_LOST_HITS])
  );

  oq_seu_counter #(
      .INC_W(1)
  ) u_accepted (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_clear(clear),
      .i_inc  (accepted_r),
      .o_count(chip_count[TRIGGERS_ACCEPTED])
  );

  oq_seu_counter #(
      .INC_W(REFUSED_W)
  ) u_refused (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_clear(clear),
      .i_inc  (refused_r),
      .o_count(chip_count[TRIGGERS_REFUSED])
  );

  oq_seu_counter #(
      .INC_W(1)
  ) u_unmatched (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_clear(clear),
      .i_inc  (unmatched_r),
      .o_count(chip_count[UNMATCHED_PACKETS])
  );

  oq_seu_counter #(
      .INC_W(1)
  ) u_truncated (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_clear(clear),
      .i_inc  (truncated_r),
      .o_count(chip_count[TRUNCATED_EVENTS])
  );

  oq_seu_counter #(
      .INC_W(1)
  ) u_truncated_packets (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_clear(clear),
      .i_inc  (truncated_packets_r),
      .o_count(chip_count[TRUNCATED_PACKETS])
  );

  // ---------------------------------------------------------------------------
  // Access service
  // ---------------------------------------------------------------------------

  // One request at a time: take, sample and group, select, answer
  typedef struct packed {
    logic busy;
    logic sample;
    logic select;
    logic answer;
  } service_t;

  service_t        service;
  service_t        service_nxt;
  logic            busy_r;
  logic            sample_r;
  logic            select_r;
  logic            answer_r;
  oq_cnt_request_t request_r;
  logic            take;
  logic            answered;

  assign busy_r = service.busy;
  assign sample_r = service.sample;
  assign select_r = service.select;
  assign answer_r = service.answer;
  assign o_req_ready = !busy_r;
  assign take = i_req_valid && o_req_ready;
  assign answered = answer_r && i_resp_ready;
  assign clear = sample_r && request_r.clear;

  assign service_nxt = '{
          busy: (busy_r && !answered) || take,
          sample : take,
          select: sample_r,
          answer: (answer_r && !i_resp_ready) || select_r
      };

  oq_tmr_reg #(
      .WIDTH       ($bits(service_t)),
      .RESET_VALUE ('0),
      .SELF_CORRECT(1'b1)
  ) u_service (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_load    (1'b1),
      .i_d       (service_nxt),
      .o_value   (service),
      .o_mismatch(service_mismatch)
  );

  always_ff @(posedge i_clk) begin
    if (take) begin
      request_r <= i_req;
    end
  end

  oq_count_t column_value [GROUPS*MUX_WAYS];
  oq_count_t group_value_r[         GROUPS];
  oq_count_t chip_value_r;
  oq_count_t value_r;

  always_comb begin
    for (int c = 0; c < GROUPS * MUX_WAYS; c++) begin
      column_value[c] = '0;
      if (c < N_COLUMNS) begin
        column_value[c] = request_r.unmatched ? unmatched_count[c%N_COLUMNS]
                        : late_count[c%N_COLUMNS];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (sample_r) begin
      for (int g = 0; g < GROUPS; g++) begin
        group_value_r[g] <= column_value[g*MUX_WAYS+int'(request_r.index[WAY_W-1:0])];
      end
      chip_value_r <= '0;
      for (int k = 0; k < PER_COUNTERS; k++) begin
        if (request_r.index == INDEX_W'(k)) begin
          chip_value_r <= chip_count[k];
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (select_r) begin
      value_r <= chip_value_r;
      if (!request_r.chip_wide) begin
        value_r <= '0;
        for (int g = 0; g < GROUPS; g++) begin
          if (request_r.index[INDEX_W-1:WAY_W] == WAY_W'(g)) begin
            value_r <= group_value_r[g];
          end
        end
      end
    end
  end

  assign o_resp_valid = answer_r;
  assign o_resp       = '{tag: request_r.tag, value: value_r};

`ifndef SYNTHESIS
  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

  initial begin
    assert (N_COLUMNS <= COLUMNS_MAX && GROUPS <= MUX_WAYS)
    else $fatal(1, "oq_seu_per_bank: %0d columns exceed the counter map", N_COLUMNS);
  end

  a_one_at_a_time :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) take |-> !busy_r)
  else $error("oq_seu_per_bank: request taken while one is open");

  a_answer_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) answer_r |-> busy_r)
  else $error("oq_seu_per_bank: answer without an open request");

  a_late_column :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_late_inc |-> int'(i_late_column) < N_COLUMNS)
  else $error("oq_seu_per_bank: late packet of column %0d", i_late_column);
`endif

endmodule

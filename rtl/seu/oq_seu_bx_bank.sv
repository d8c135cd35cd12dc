// =============================================================================
// oq_seu_bx_bank.sv : bx-domain counters of the columns and the chip
// =============================================================================

module oq_seu_bx_bank
  import oq_seu_pkg::*;
#(
    parameter int N_COLUMNS     = oq_pkg::N_SP_COLS,
    parameter int HITS_W        = oq_pkg::HITS_W,
    parameter int LOST_W        = 1,
    parameter int UPSET_W       = 1,
    parameter int UPSET_SOURCES = 1
) (
    input logic i_clk,
    input logic i_rst_n,

    // Column increments
    input logic [N_COLUMNS-1:0][ HITS_W-1:0] i_hits_inc,
    input logic [N_COLUMNS-1:0][ LOST_W-1:0] i_lost_hits_inc,
    input logic [N_COLUMNS-1:0]              i_overflow_packets_inc,
    input logic [N_COLUMNS-1:0][ HITS_W-1:0] i_overflow_hits_inc,
    input logic [N_COLUMNS-1:0][UPSET_W-1:0] i_column_upset_inc,
    input logic [N_COLUMNS-1:0]              i_eoc_upset,

    // Chip-wide increments
    input logic [UPSET_SOURCES-1:0] i_upset,
    input logic                     i_fast_corrected,
    input logic                     i_fast_dropped,
    input logic                     i_fast_trigger,
    input logic                     i_fast_bcr,
    input logic                     i_fast_ecr,
    input logic                     i_fast_cal,

    // Access
    input  logic                    i_clear,
    input  logic                    i_read,
    input  logic                    i_read_chip,
    input  logic      [INDEX_W-1:0] i_read_index,
    input  logic      [ KIND_W-1:0] i_read_kind,
    output oq_count_t               o_value
);

  localparam int GROUPS = (N_COLUMNS + MUX_WAYS - 1) / MUX_WAYS;
  localparam int COLUMN_UPSET_W = UPSET_W + 1;
  localparam int CHIP_UPSET_W = $clog2(UPSET_SOURCES + 2);
  localparam int WAY_W = $clog2(MUX_WAYS);

  // ---------------------------------------------------------------------------
  // Input registers
  // ---------------------------------------------------------------------------

  logic [   N_COLUMNS-1:0][        HITS_W-1:0] hits_r;
  logic [   N_COLUMNS-1:0][        LOST_W-1:0] lost_hits_r;
  logic [   N_COLUMNS-1:0]                     overflow_packets_r;
  logic [   N_COLUMNS-1:0][        HITS_W-1:0] overflow_hits_r;
  logic [   N_COLUMNS-1:0][COLUMN_UPSET_W-1:0] column_upsets_r;
  logic [CHIP_UPSET_W-1:0]                     chip_upsets_r;
  logic [ BX_COUNTERS-1:1]                     fast_r;
  logic                                        total_clear_mismatch;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      hits_r             <= '0;
      lost_hits_r        <= '0;
      overflow_packets_r <= '0;
      overflow_hits_r    <= '0;
      column_upsets_r    <= '0;
      chip_upsets_r      <= '0;
      fast_r             <= '0;
    end else begin
      hits_r             <= i_hits_inc;
      lost_hits_r        <= i_lost_hits_inc;
      overflow_packets_r <= i_overflow_packets_inc;
      overflow_hits_r    <= i_overflow_hits_inc;
      for (int c = 0; c < N_COLUMNS; c++) begin
        column_upsets_r[c] <= COLUMN_UPSET_W'(i_column_upset_inc[c])
                            + COLUMN_UPSET_W'(i_eoc_upset[c]);
      end
      chip_upsets_r          <= CHIP_UPSET_W'($countones({i_upset, total_clear_mismatch}));
      fast_r[FAST_CORRECTED] <= i_fast_corrected;
      fast_r[FAST_DROPPED]   <= i_fast_dropped;
      fast_r[FAST_TRIGGERS]  <= i_fast_trigger;
      fast_r[FAST_BCRS]      <= i_fast_bcr;
      fast_r[FAST_ECRS]      <= i_fast_ecr;
      fast_r[FAST_CALS]      <= i_fast_cal;
    end
  end

  // ---------------------------------------------------------------------------
  // Column counters
  // ---------------------------------------------------------------------------

  oq_count_t column_count[N_COLUMNS][COLUMN_BX_COUNTERS];

  for (genvar c = 0; c < N_COLUMNS; c++) begin : g_column
    oq_seu_counter #(
        .INC_W(HITS_W)
    ) u_hits (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_clear(i_clear),
        .i_inc  (hits_r[c]),
        .o_count(column_count[c][COL_HITS])
    );

    oq_seu_counter #(
        .INC_W(LOST_W)
    ) u_lost_hits (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_clear(i_clear),
        .i_inc  (lost_hits_r[c]),
        .o_count(column_count[c][COL_LOST_HITS])
    );

    oq_seu_counter #(
        .INC_W(1)
    ) u_overflow_packets (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_clear(i_clear),
        .i_inc  (overflow_packets_r[c]),
        .o_count(column_count[c][COL_OVERFLOW_PACKETS])
    );

    oq_seu_counter #(
        .INC_W(HITS_W)
    ) u_overflow_hits (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_clear(i_clear),
        .i_inc  (overflow_hits_r[c]),
        .o_count(column_count[c][COL_OVERFLOW_HITS])
    );

    oq_seu_counter #(
        .INC_W(COLUMN_UPSET_W)
    ) u_upsets (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_clear(i_clear),
        .i_inc  (column_upsets_r[c]),
        .o_count(column_count[c][COL_UPSETS])
    );
  end

  // ---------------------------------------------------------------------------
  // Chip-wide counters
  // ---------------------------------------------------------------------------

  oq_count_t chip_count[BX_COUNTERS];

  oq_seu_counter #(
      .INC_W(CHIP_UPSET_W)
  ) u_upsets (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_clear(i_clear),
      .i_inc  (chip_upsets_r),
      .o_count(chip_count[BX_UPSETS])
  );

  for (genvar k = 1; k < BX_COUNTERS; k++) begin : g_fast
    oq_seu_counter #(
        .INC_W(1)
    ) u_fast (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_clear(i_clear),
        .i_inc  (fast_r[k]),
        .o_count(chip_count[k])
    );
  end

  // ---------------------------------------------------------------------------
  // Chip-wide totals of the column counters
  // ---------------------------------------------------------------------------

  // The sums take the raw increments, so a total counts one cycle after its
  // column counters. Its clear and its read follow one cycle late to match.
  localparam int TOTAL_HITS_W = $clog2(N_COLUMNS * ((1 << HITS_W) - 1) + 1);
  localparam int TOTAL_LOST_W = $clog2(N_COLUMNS * ((1 << LOST_W) - 1) + 1);
  localparam int TOTAL_PACKETS_W = $clog2(N_COLUMNS + 1);

  logic      [   TOTAL_HITS_W-1:0] total_hits;
  logic      [   TOTAL_LOST_W-1:0] total_lost_hits;
  logic      [TOTAL_PACKETS_W-1:0] total_overflow_packets;
  logic      [   TOTAL_HITS_W-1:0] total_overflow_hits;
  logic                            total_clear;
  oq_count_t                       total_count            [TOTAL_COUNTERS];

  oq_tmr_reg #(
      .WIDTH       (1),
      .RESET_VALUE (1'b0),
      .SELF_CORRECT(1'b1)
  ) u_total_clear (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_load    (1'b1),
      .i_d       (i_clear),
      .o_value   (total_clear),
      .o_mismatch(total_clear_mismatch)
  );

  oq_seu_sum #(
      .N    (N_COLUMNS),
      .WIDTH(HITS_W)
  ) u_hits_sum (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_values(i_hits_inc),
      .o_sum   (total_hits)
  );

  oq_seu_sum #(
      .N    (N_COLUMNS),
      .WIDTH(LOST_W)
  ) u_lost_hits_sum (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_values(i_lost_hits_inc),
      .o_sum   (total_lost_hits)
  );

  oq_seu_sum #(
      .N    (N_COLUMNS),
      .WIDTH(1)
  ) u_overflow_packets_sum (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_values(i_overflow_packets_inc),
      .o_sum   (total_overflow_packets)
  );

  oq_seu_sum #(
      .N    (N_COLUMNS),
      .WIDTH(HITS_W)
  ) u_overflow_hits_sum (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_values(i_overflow_hits_inc),
      .o_sum   (total_overflow_hits)
  );

  oq_seu_counter #(
      .INC_W(TOTAL_HITS_W)
  ) u_total_hits (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_clear(total_clear),
      .i_inc  (total_hits),
      .o_count(total_count[int'(COL_HITS)])
  );

  oq_seu_counter #(
      .INC_W(TOTAL_LOST_W)
  ) u_total_lost_hits (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_clear(total_clear),
      .i_inc  (total_lost_hits),
      .o_count(total_count[int'(COL_LOST_HITS)])
  );

  oq_seu_counter #(
      .INC_W(TOTAL_PACKETS_W)
  ) u_total_overflow_packets (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_clear(total_clear),
      .i_inc  (total_overflow_packets),
      .o_count(total_count[int'(COL_OVERFLOW_PACKETS)])
  );

  oq_seu_counter #(
      .INC_W(TOTAL_HITS_W)
  ) u_total_overflow_hits (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_clear(total_clear),
      .i_inc  (total_overflow_hits),
      .o_count(total_count[int'(COL_OVERFLOW_HITS)])
  );

  // ---------------------------------------------------------------------------
  // Read
  // ---------------------------------------------------------------------------

  // Two registered levels: sixteen columns per group, then the groups. The
  // counters are sampled in the cycle of i_read.
  oq_count_t              column_value [GROUPS*MUX_WAYS];
  oq_count_t              group_value_r[         GROUPS];
  oq_count_t              chip_value_r;
  logic                   chip_r;
  logic                   total_r;
  logic      [ WAY_W-1:0] group_r;
  logic      [KIND_W-1:0] kind_r;
  oq_count_t              value_r;

  always_comb begin
    for (int c = 0; c < GROUPS * MUX_WAYS; c++) begin
      column_value[c] = '0;
    end
    for (int c = 0; c < N_COLUMNS; c++) begin
      for (int k = 0; k < COLUMN_BX_COUNTERS; k++) begin
        if (i_read_kind == KIND_W'(k)) begin
          column_value[c] = column_count[c][k];
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_read) begin
      for (int g = 0; g < GROUPS; g++) begin
        group_value_r[g] <= column_value[g*MUX_WAYS+int'(i_read_index[WAY_W-1:0])];
      end
      chip_value_r <= '0;
      for (int k = 0; k < BX_COUNTERS; k++) begin
        if (i_read_kind == KIND_W'(k)) begin
          chip_value_r <= chip_count[k];
        end
      end
      chip_r  <= i_read_chip;
      total_r <= i_read_chip && (i_read_index == PAGE_TOTAL);
      group_r <= i_read_index[INDEX_W-1:WAY_W];
      kind_r  <= i_read_kind;
    end
  end

  always_ff @(posedge i_clk) begin
    value_r <= chip_value_r;
    if (total_r) begin
      value_r <= '0;
      for (int k = 0; k < TOTAL_COUNTERS; k++) begin
        if (kind_r == KIND_W'(k)) begin
          value_r <= total_count[k];
        end
      end
    end else if (!chip_r) begin
      value_r <= '0;
      for (int g = 0; g < GROUPS; g++) begin
        if (group_r == WAY_W'(g)) begin
          value_r <= group_value_r[g];
        end
      end
    end
  end

  assign o_value = value_r;

`ifndef SYNTHESIS
  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

  initial begin
    assert (N_COLUMNS <= COLUMNS_MAX)
    else $fatal(1, "oq_seu_bx_bank: %0d columns exceed the counter map", N_COLUMNS);
  end

  // First-edge guard
  logic past_valid;

  oq_assert_start u_assert_start (
      .i_clk       (i_clk),
      .o_past_valid(past_valid)
  );

  a_read_in_range :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n) || !i_rst_n || !$sampled(past_valid))
    i_read && !i_read_chip |->
      (int'(i_read_index) < N_COLUMNS) && (int'(i_read_kind) < COLUMN_BX_COUNTERS))
  else $error("oq_seu_bx_bank: read of column %0d counter %0d", i_read_index, i_read_kind);

  // A total equals the sum of its column counters one cycle before, as long
  // as neither it nor any of them saturated
  logic [COUNT_W+INDEX_W-1:0] column_sum         [TOTAL_COUNTERS];
  logic [COUNT_W+INDEX_W-1:0] column_sum_r       [TOTAL_COUNTERS];
  logic [ TOTAL_COUNTERS-1:0] column_saturated;
  logic [ TOTAL_COUNTERS-1:0] column_saturated_r;

  always_comb begin
    for (int k = 0; k < TOTAL_COUNTERS; k++) begin
      column_sum[k]       = '0;
      column_saturated[k] = 1'b0;
      for (int c = 0; c < N_COLUMNS; c++) begin
        column_sum[k] += (COUNT_W + INDEX_W)'(column_count[c][k]);
        column_saturated[k] |= column_count[c][k] == '1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      column_saturated_r <= '0;
      for (int k = 0; k < TOTAL_COUNTERS; k++) begin
        column_sum_r[k] <= '0;
      end
    end else begin
      column_saturated_r <= column_saturated;
      column_sum_r       <= column_sum;
    end
  end

  for (genvar k = 0; k < TOTAL_COUNTERS; k++) begin : g_total_check
    a_total_sum :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || !$sampled(past_valid))
      !column_saturated_r[k] && (total_count[k] != '1) |->
        (COUNT_W + INDEX_W)'(total_count[k]) == column_sum_r[k])
    else $error("oq_seu_bx_bank: total %0d differs from its column sum", k);
  end
`endif

endmodule

// =============================================================================
// oq_tmr_sync.sv : per-copy synchronizers voted after the crossing
// =============================================================================

// The copies of a Gray pointer can be captured one cycle apart, so the voter
// masks a disagreement and reports none.
module oq_tmr_sync #(
  parameter int               WIDTH       = 1,
  parameter int               STAGES      = 2,
  parameter logic [WIDTH-1:0] RESET_VALUE = '0
) (
  input  logic             i_clk,
  input  logic             i_rst_n,
  input  logic [WIDTH-1:0] i_copy0,
  input  logic [WIDTH-1:0] i_copy1,
  input  logic [WIDTH-1:0] i_copy2,
  output logic [WIDTH-1:0] o_value
);

  logic [WIDTH-1:0] sync0;
  logic [WIDTH-1:0] sync1;
  logic [WIDTH-1:0] sync2;

  /* verilator lint_off UNUSEDSIGNAL */
  logic             masked_mismatch;  // disagreement after the crossing is normal
  /* verilator lint_on UNUSEDSIGNAL */

  oq_sync #(
    .WIDTH      (WIDTH),
    .STAGES     (STAGES),
    .RESET_VALUE(RESET_VALUE)
  ) u_sync0 (
    .i_clk  (i_clk),
    .i_rst_n(i_rst_n),
    .i_d    (i_copy0),
    .o_value (sync0)
  );

  oq_sync #(
    .WIDTH      (WIDTH),
    .STAGES     (STAGES),
    .RESET_VALUE(RESET_VALUE)
  ) u_sync1 (
    .i_clk  (i_clk),
    .i_rst_n(i_rst_n),
    .i_d    (i_copy1),
    .o_value (sync1)
  );

  oq_sync #(
    .WIDTH      (WIDTH),
    .STAGES     (STAGES),
    .RESET_VALUE(RESET_VALUE)
  ) u_sync2 (
    .i_clk  (i_clk),
    .i_rst_n(i_rst_n),
    .i_d    (i_copy2),
    .o_value (sync2)
  );

  oq_voter #(
    .WIDTH(WIDTH)
  ) u_voter (
    .i_a       (sync0),
    .i_b       (sync1),
    .i_c       (sync2),
    .o_voted   (o_value),
    .o_mismatch(masked_mismatch)
  );

endmodule

// =============================================================================
// oq_gearbox.sv : 66-bit block to 16-bit word gearbox
// =============================================================================

module oq_gearbox
  import oq_pkg::*;
#(
  localparam int FILL_W = $clog2(BLOCK_W + 1)
) (
  input  logic               i_clk,
  input  logic               i_rst_n,
  input  logic               i_enable,
  input  logic               i_block_valid,
  input  logic [BLOCK_W-1:0] i_block,
  output logic               o_need,
  output logic               o_take,
  output logic [LANE_W-1:0]  o_word,
  output logic               o_mismatch
);

  localparam int JOIN_W = BLOCK_W + LANE_W;

  logic [BLOCK_W-1:0] buffer_r;
  logic [BLOCK_W-1:0] buffer_nxt;
  logic [LANE_W-1:0]  word_r;
  logic [LANE_W-1:0]  word_nxt;
  logic [FILL_W-1:0]  fill;
  logic [FILL_W-1:0]  fill_nxt;
  logic [BLOCK_W-1:0] block;
  logic [JOIN_W-1:0]  joined;

  // ---------------------------------------------------------------------------
  // Fill count
  // ---------------------------------------------------------------------------

  oq_tmr_reg #(
    .WIDTH       (FILL_W),
    .RESET_VALUE ('0),
    .SELF_CORRECT(1'b1)
  ) u_fill (
    .i_clk     (i_clk),
    .i_rst_n   (i_rst_n),
    .i_load    (1'b1),
    .i_d       (fill_nxt),
    .o_value   (fill),
    .o_mismatch(o_mismatch)
  );

  // ---------------------------------------------------------------------------
  // Word selection
  // ---------------------------------------------------------------------------

  assign o_need = (fill < FILL_W'(LANE_W));
  assign o_take = i_enable && o_need && i_block_valid;
  assign block  = o_take ? i_block : '0;
  assign joined = JOIN_W'(buffer_r[LANE_W-1:0]) | (JOIN_W'(block) << fill[$clog2(LANE_W)-1:0]);

  // A take point without a block sends a block of zero, which is how a lane
  // starts and how a draining lane ends. The fill count runs on while the
  // lane is off, so that a lane enabled again resumes on the block
  // boundaries of its earlier stream and a receiver still in lock finds
  // its training blocks where it expects them.
  always_comb begin
    if (!o_need) begin
      word_nxt   = buffer_r[LANE_W-1:0];
      buffer_nxt = buffer_r >> LANE_W;
      fill_nxt   = fill - FILL_W'(LANE_W);
    end else begin
      word_nxt   = joined[LANE_W-1:0];
      buffer_nxt = joined[LANE_W+:BLOCK_W];
      fill_nxt   = fill + FILL_W'(BLOCK_W - LANE_W);
    end
    if (!i_enable) begin
      word_nxt   = '0;
      buffer_nxt = '0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      buffer_r <= '0;
      word_r   <= '0;
    end else begin
      buffer_r <= buffer_nxt;
      word_r   <= word_nxt;
    end
  end

  assign o_word = word_r;

`ifndef SYNTHESIS
  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

  logic past_valid;

  oq_assert_start u_assert_start (
    .i_clk       (i_clk),
    .o_past_valid(past_valid)
  );

  a_fill_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !$sampled(past_valid))
    fill <= FILL_W'(BLOCK_W))
  else $error("oq_gearbox: fill %0d beyond one block", fill);

  a_off_is_zero :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !$sampled(past_valid))
    !i_enable |=> o_word == '0)
  else $error("oq_gearbox: word not zero while disabled");
`endif

endmodule

// =============================================================================
// oq_merge.sv : column merge tree
// =============================================================================

module oq_merge
  import oq_pkg::*;
#(
    parameter int N_INPUTS = oq_pkg::N_SP_COLS
) (
    input  logic                         i_clk,
    input  logic                         i_rst_n,
    input  oq_time_t                     i_now,
    input  logic       [AGE_LIMIT_W-1:0] i_age_limit,
    input  logic                         i_valid    [N_INPUTS],
    input  oq_record_t                   i_record   [N_INPUTS],
    output logic                         o_ready    [N_INPUTS],
    output logic                         o_valid,
    output oq_record_t                   o_record,
    input  logic                         i_ready,
    output logic                         o_upset
);

  // ---------------------------------------------------------------------------
  // Tree shape
  // ---------------------------------------------------------------------------

  // Level 0 is the inputs. Each node takes up to four channels of the level
  // below, and the last node of a level takes what is left.
  localparam int WEIGHT_W = 8;

  function automatic int channels_at(int level);
    int count;
    count = N_INPUTS;
    for (int i = 0; i < level; i++) begin
      count = (count + 3) / 4;
    end
    return count;
  endfunction

  function automatic int level_count();
    int count;
    int levels;
    count  = N_INPUTS;
    levels = 0;
    while (count > 1) begin
      count  = (count + 3) / 4;
      levels = levels + 1;
    end
    return levels;
  endfunction

  function automatic int first_channel(int level);
    int first;
    first = 0;
    for (int i = 0; i < level; i++) begin
      first = first + channels_at(i);
    end
    return first;
  endfunction

  // Inputs of the tree below one channel of a level
  function automatic int leaves_under(int level, int index);
    int span;
    int rest;
    span = 1;
    for (int i = 0; i < level; i++) begin
      span = span * 4;
    end
    rest = N_INPUTS - index * span;
    return (rest < span) ? rest : span;
  endfunction

  function automatic int common_divisor(int a, int b);
    int x;
    int y;
    int t;
    x = a;
    y = b;
    while (y != 0) begin
      t = x % y;
      x = y;
      y = t;
    end
    return x;
  endfunction

  // Each node input is granted in proportion to the inputs below it, so that
  // a tree whose last branches are short still shares the root evenly
  function automatic logic [4*WEIGHT_W-1:0] node_weights(int level, int node);
    logic [4*WEIGHT_W-1:0] weights;
    int                    divisor;
    int                    first;
    int                    fan_in;
    first   = 4 * node;
    fan_in  = channels_at(level - 1) - first;
    fan_in  = (fan_in > 4) ? 4 : fan_in;
    divisor = 0;
    for (int i = 0; i < fan_in; i++) begin
      divisor = common_divisor(leaves_under(level - 1, first + i), divisor);
    end
    weights = '0;
    for (int i = 0; i < fan_in; i++) begin
      weights[i*WEIGHT_W+:WEIGHT_W] = WEIGHT_W'(leaves_under(level - 1, first + i) / divisor);
    end
    return weights;
  endfunction

  localparam int LEVELS = level_count();
  localparam int CHANNELS = first_channel(LEVELS + 1);
  localparam int ROOT = first_channel(LEVELS);

  logic       [CHANNELS-1:0] channel_valid;
  /* verilator lint_off UNUSEDSIGNAL */
  // The root's aged flag has no reader
  logic       [CHANNELS-1:0] channel_aged;
  /* verilator lint_on UNUSEDSIGNAL */
  logic       [CHANNELS-1:0] channel_ready;
  oq_record_t [CHANNELS-1:0] channel_record;
  logic       [CHANNELS-1:0] channel_mismatch;

  // ---------------------------------------------------------------------------
  // Leaves and root
  // ---------------------------------------------------------------------------

  // ---------------------------------------------------------------------------
  // Time
  // ---------------------------------------------------------------------------

  // A record is aged once its crossing is at or before now - AGE_LIMIT. The
  // bound is registered, since now and the limit change at most once per
  // crossing, and each compare is one subtract whose sign is taken, which
  // treats records more than 8,192 crossings past the bound as young.
  oq_time_t                  aged_bound_r;

  function automatic logic reached(oq_time_t bound, oq_time_t crossing);
    oq_time_t difference;
    difference = bound - crossing;
    return !difference[TIME_W-1];
  endfunction

  always_ff @(posedge i_clk) begin
    aged_bound_r <= i_now - oq_time_t'(i_age_limit);
  end

  // The aged flag of a column is registered, which keeps the record mux of
  // the end of column and the compare out of the path from its valid to the
  // ready of its neighbours. A record counts as aged from its second cycle at
  // the head of its column.
  logic [N_INPUTS-1:0] input_aged_r;
  logic [N_INPUTS-1:0] input_waiting_r;

  for (genvar i = 0; i < N_INPUTS; i++) begin : g_input
    always_ff @(posedge i_clk) begin
      input_aged_r[i] <= (i_record[i].kind == REC_GAP)
                      || reached(aged_bound_r, i_record[i].crossing);
      if (!i_rst_n) begin
        input_waiting_r[i] <= 1'b0;
      end else begin
        input_waiting_r[i] <= i_valid[i] && !channel_ready[i];
      end
    end

    assign channel_valid[i] = i_valid[i];
    assign channel_aged[i]  = input_aged_r[i] && input_waiting_r[i];
    assign channel_record[i] = i_record[i];
    assign o_ready[i] = channel_ready[i];
  end

  assign o_valid             = channel_valid[ROOT];
  assign o_record            = channel_record[ROOT];
  assign channel_ready[ROOT] = i_ready;

  // ---------------------------------------------------------------------------
  // Nodes
  // ---------------------------------------------------------------------------

  for (genvar level = 1; level <= LEVELS; level++) begin : g_level
    localparam int BELOW = channels_at(level - 1);

    for (genvar node = 0; node < channels_at(level); node++) begin : g_node
      localparam int FIRST = first_channel(level - 1) + 4 * node;
      localparam int FAN_IN = (BELOW - 4 * node > 4) ? 4 : BELOW - 4 * node;
      localparam int OUTPUT = first_channel(level) + node;

      oq_merge_node #(
          .N_INPUTS(FAN_IN),
          .WEIGHT_W(WEIGHT_W),
          .WEIGHTS (node_weights(level, node))
      ) u_node (
          .i_clk       (i_clk),
          .i_rst_n     (i_rst_n),
          .i_aged_bound(aged_bound_r),
          .i_valid     (channel_valid[FIRST+:FAN_IN]),
          .i_aged      (channel_aged[FIRST+:FAN_IN]),
          .i_record    (channel_record[FIRST+:FAN_IN]),
          .o_ready     (channel_ready[FIRST+:FAN_IN]),
          .o_valid     (channel_valid[OUTPUT]),
          .o_aged      (channel_aged[OUTPUT]),
          .o_record    (channel_record[OUTPUT]),
          .i_ready     (channel_ready[OUTPUT]),
          .o_mismatch  (channel_mismatch[OUTPUT])
      );
    end
  end

  // ---------------------------------------------------------------------------
  // Upsets
  // ---------------------------------------------------------------------------

  // Input channels carry no node, so their flags stay low
  for (genvar i = 0; i < N_INPUTS; i++) begin : g_no_node
    assign channel_mismatch[i] = 1'b0;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_upset <= 1'b0;
    end else begin
      o_upset <= |channel_mismatch;
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  initial begin
    assert (N_INPUTS >= 2)
    else $fatal(1, "oq_merge: N_INPUTS must be at least 2");
  end

  logic past_valid;

  oq_assert_start u_assert_start (
    .i_clk       (i_clk),
    .o_past_valid(past_valid)
  );

  a_root_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !$sampled(past_valid))
    o_valid && !i_ready |=> o_valid && $stable(
      o_record
  ))
  else $error("oq_merge: root output changed under backpressure");

  for (genvar i = 0; i < N_INPUTS; i++) begin : g_input_check
    a_ready_with_valid :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || !$sampled(past_valid))
      o_ready[i] |-> i_valid[i])
    else $error("oq_merge: ready to idle input %0d", i);
  end
`endif

endmodule

// =============================================================================
// oq_merge_node.sv : registered merge node with aging arbiter
// =============================================================================

module oq_merge_node
  import oq_pkg::*;
#(
    parameter  int                    N_INPUTS = 4,
    parameter  int                    WEIGHT_W = 8,
    parameter  logic [4*WEIGHT_W-1:0] WEIGHTS  = {4{WEIGHT_W'(1)}},
    localparam int                    SEL_W    = (N_INPUTS > 1) ? $clog2(N_INPUTS) : 1
) (
    input  logic                      i_clk,
    input  logic                      i_rst_n,
    input  oq_time_t                  i_aged_bound,
    input  logic       [N_INPUTS-1:0] i_valid,
    input  logic       [N_INPUTS-1:0] i_aged,
    input  oq_record_t [N_INPUTS-1:0] i_record,
    output logic       [N_INPUTS-1:0] o_ready,
    output logic                      o_valid,
    output logic                      o_aged,
    output oq_record_t                o_record,
    input  logic                      i_ready,
    output logic                      o_mismatch
);

  // ---------------------------------------------------------------------------
  // Control state, triplicated
  // ---------------------------------------------------------------------------

  typedef struct packed {
    logic [SEL_W-1:0]    next_turn;
    logic [WEIGHT_W-1:0] burst;
    logic                head;
    logic [1:0]          count;
  } state_t;

  state_t state_r;
  state_t state_nxt;

  oq_tmr_reg #(
      .WIDTH       ($bits(state_t)),
      .RESET_VALUE ('0),
      .SELF_CORRECT(1'b1)
  ) u_state (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_load    (1'b1),
      .i_d       (state_nxt),
      .o_value   (state_r),
      .o_mismatch(o_mismatch)
  );

  // ---------------------------------------------------------------------------
  // Arbitration
  // ---------------------------------------------------------------------------

  // An input is aged when any record it holds is aged, so that young records
  // queued ahead of an aged one are pulled out with it.
  logic [N_INPUTS-1:0] request;
  logic [   SEL_W-1:0] grant_index;
  logic                grant_valid;

  assign request = ((i_valid & i_aged) != '0) ? (i_valid & i_aged) : i_valid;

  // Round robin from the input after the last winner: the lowest request at
  // or after the turn, or else the lowest request. Masks and a priority
  // encoder keep the grant a few gates deep, since the end of column's valid
  // arrives late in the cycle.
  logic [N_INPUTS-1:0] at_turn;
  logic [N_INPUTS-1:0] masked;
  logic [N_INPUTS-1:0] pick;

  always_comb begin
    for (int i = 0; i < N_INPUTS; i++) begin
      at_turn[i] = (SEL_W'(i) >= state_r.next_turn);
    end
  end

  assign masked      = request & at_turn;
  assign pick        = (masked != '0) ? masked : request;
  assign grant_valid = (request != '0);

  always_comb begin
    grant_index = '0;
    for (int i = N_INPUTS - 1; i >= 0; i--) begin
      if (pick[i]) grant_index = SEL_W'(i);
    end
  end

  // ---------------------------------------------------------------------------
  // Two-entry skid buffer
  // ---------------------------------------------------------------------------

  oq_record_t entry_r    [2];
  logic       accept;
  logic       push;
  logic       pop;
  logic       write_slot;

  assign accept     = state_r.count != 2'd2;
  assign push       = accept && grant_valid;
  assign pop        = o_valid && i_ready;
  assign write_slot = state_r.head ^ state_r.count[0];

  always_comb begin
    o_ready = '0;
    if (accept && grant_valid) begin
      o_ready[grant_index] = 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (push) begin
      entry_r[write_slot] <= i_record[grant_index];
    end
  end

  // The input in turn keeps it for as many grants as its weight
  logic [WEIGHT_W-1:0] burst;

  assign burst = ((grant_index == state_r.next_turn) ? state_r.burst : '0) + WEIGHT_W'(1);

  always_comb begin
    state_nxt = state_r;
    if (push) begin
      if (burst >= WEIGHTS[WEIGHT_W*grant_index+:WEIGHT_W]) begin
        state_nxt.next_turn = (int'(grant_index) == N_INPUTS - 1) ? '0 : grant_index + SEL_W'(1);
        state_nxt.burst     = '0;
      end else begin
        state_nxt.next_turn = grant_index;
        state_nxt.burst     = burst;
      end
    end
    if (pop) begin
      state_nxt.head = ~state_r.head;
    end
    state_nxt.count = state_r.count + 2'(push) - 2'(pop);
  end

  assign o_valid  = state_r.count != 2'd0;
  assign o_record = entry_r[state_r.head];

  // Aged entries
  logic [1:0] entry_aged;

  function automatic logic reached(oq_time_t bound, oq_time_t crossing);
    oq_time_t difference;
    difference = bound - crossing;
    return !difference[TIME_W-1];
  endfunction

  always_comb begin
    for (int i = 0; i < 2; i++) begin
      entry_aged[i] = (entry_r[i].kind == REC_GAP) || reached(i_aged_bound, entry_r[i].crossing);
    end
  end

  // A channel is aged while an aged record is in its skid or waits at or
  // below one of its inputs, so that every node on the path of an aged record
  // serves that path first and no young record of another branch passes it.
  // The input flags are taken without their valid, which keeps the end of
  // column's empty compare out of the aged chain up the tree.
  assign o_aged = ((state_r.count != 2'd0) && entry_aged[state_r.head])
               || ((state_r.count == 2'd2) && entry_aged[~state_r.head])
               || (i_aged != '0);

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  logic past_valid;

  oq_assert_start u_assert_start (
    .i_clk       (i_clk),
    .o_past_valid(past_valid)
  );

  a_count_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !$sampled(past_valid))
    state_r.count <= 2'd2)
  else $error("oq_merge_node: skid count %0d", state_r.count);

  a_one_grant :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !$sampled(past_valid))
    $onehot0(o_ready))
  else $error("oq_merge_node: more than one input granted");

  a_ready_only_when_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !$sampled(past_valid))
    (o_ready & ~i_valid) == '0)
  else $error("oq_merge_node: ready to an idle input");

  a_output_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !$sampled(past_valid))
    o_valid && !i_ready |=> o_valid && $stable(
      o_record
  ))
  else $error("oq_merge_node: output changed under backpressure");

  a_aged_first :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !$sampled(past_valid))
    push && ((i_valid & i_aged) != '0) |-> i_aged[grant_index])
  else $error("oq_merge_node: young record won over an aged one");
`endif

endmodule

// =============================================================================
// fv_tmr.sv : formal harness for single upsets in triplicated registers
// =============================================================================

// Each circuit runs twice on the same inputs. The second copy starts from
// the state of the first with one copy register changed, which is a single
// upset at an arbitrary point of an arbitrary run. No output may differ.
module fv_tmr #(
  parameter int WIDTH = 4,
  parameter int PTR_W = 4
) (
  input logic             i_clk,
  input logic             i_rst_n,
  input logic             i_load,
  input logic [WIDTH-1:0] i_d,
  input logic             i_start,
  input logic             i_stop,
  input logic             i_advance,
  input logic [1:0]       i_upset_copy,
  input logic [WIDTH-1:0] i_upset_bits,
  input logic [PTR_W-1:0] i_upset_ptr_bits,
  input logic [5:0]       i_upset_fsm_bits
);

  // ---------------------------------------------------------------------------
  // First cycle
  // ---------------------------------------------------------------------------

  // Formal harness only: the first-cycle flag relies on its initial value
  logic first_r = 1'b1;

  always_ff @(posedge i_clk) begin
    first_r <= 1'b0;
  end

  // ---------------------------------------------------------------------------
  // Self-correcting register
  // ---------------------------------------------------------------------------

  logic [WIDTH-1:0] state_golden;
  logic [WIDTH-1:0] state_upset;
  logic             state_golden_mismatch;
  logic             state_upset_mismatch;

  oq_tmr_reg #(
    .WIDTH       (WIDTH),
    .SELF_CORRECT(1'b1)
  ) u_state_golden (
    .i_clk     (i_clk),
    .i_rst_n   (i_rst_n),
    .i_load    (i_load),
    .i_d       (i_d),
    .o_value   (state_golden),
    .o_mismatch(state_golden_mismatch)
  );

  oq_tmr_reg #(
    .WIDTH       (WIDTH),
    .SELF_CORRECT(1'b1)
  ) u_state_upset (
    .i_clk     (i_clk),
    .i_rst_n   (i_rst_n),
    .i_load    (i_load),
    .i_d       (i_d),
    .o_value   (state_upset),
    .o_mismatch(state_upset_mismatch)
  );

  // ---------------------------------------------------------------------------
  // Configuration register, corrected by the scrubber
  // ---------------------------------------------------------------------------

  logic [WIDTH-1:0] config_golden;
  logic [WIDTH-1:0] config_upset;
  logic             config_golden_mismatch;
  logic             config_upset_mismatch;

  oq_tmr_reg #(
    .WIDTH       (WIDTH),
    .SELF_CORRECT(1'b0)
  ) u_config_golden (
    .i_clk     (i_clk),
    .i_rst_n   (i_rst_n),
    .i_load    (i_load),
    .i_d       (i_d),
    .o_value   (config_golden),
    .o_mismatch(config_golden_mismatch)
  );

  oq_tmr_reg #(
    .WIDTH       (WIDTH),
    .SELF_CORRECT(1'b0)
  ) u_config_upset (
    .i_clk     (i_clk),
    .i_rst_n   (i_rst_n),
    .i_load    (i_load),
    .i_d       (i_d),
    .o_value   (config_upset),
    .o_mismatch(config_upset_mismatch)
  );

  // ---------------------------------------------------------------------------
  // State machine
  // ---------------------------------------------------------------------------

  logic       fsm_golden_busy;
  logic       fsm_golden_done;
  logic [3:0] fsm_golden_count;
  logic       fsm_golden_mismatch;
  logic       fsm_upset_busy;
  logic       fsm_upset_done;
  logic [3:0] fsm_upset_count;
  logic       fsm_upset_mismatch;

  fv_tmr_sequencer u_fsm_golden (
    .i_clk     (i_clk),
    .i_rst_n   (i_rst_n),
    .i_start   (i_start),
    .i_stop    (i_stop),
    .o_busy    (fsm_golden_busy),
    .o_done    (fsm_golden_done),
    .o_count   (fsm_golden_count),
    .o_mismatch(fsm_golden_mismatch)
  );

  fv_tmr_sequencer u_fsm_upset (
    .i_clk     (i_clk),
    .i_rst_n   (i_rst_n),
    .i_start   (i_start),
    .i_stop    (i_stop),
    .o_busy    (fsm_upset_busy),
    .o_done    (fsm_upset_done),
    .o_count   (fsm_upset_count),
    .o_mismatch(fsm_upset_mismatch)
  );

  // ---------------------------------------------------------------------------
  // Gray pointer across a synchronizer
  // ---------------------------------------------------------------------------

  // One clock drives both sides here, which keeps every copy of the
  // synchronizer chains in step.
  logic [PTR_W-1:0] ptr_golden;
  logic [PTR_W-1:0] ptr_golden_nxt;
  logic [PTR_W-1:0] ptr_golden_copy0;
  logic [PTR_W-1:0] ptr_golden_copy1;
  logic [PTR_W-1:0] ptr_golden_copy2;
  logic [PTR_W-1:0] ptr_golden_far;
  logic             ptr_golden_mismatch;
  logic [PTR_W-1:0] ptr_upset;
  logic [PTR_W-1:0] ptr_upset_nxt;
  logic [PTR_W-1:0] ptr_upset_copy0;
  logic [PTR_W-1:0] ptr_upset_copy1;
  logic [PTR_W-1:0] ptr_upset_copy2;
  logic [PTR_W-1:0] ptr_upset_far;
  logic             ptr_upset_mismatch;

  function automatic logic [PTR_W-1:0] gray_step(logic [PTR_W-1:0] gray);
    logic [PTR_W-1:0] bin;
    bin[PTR_W-1] = gray[PTR_W-1];
    for (int i = PTR_W - 2; i >= 0; i--) begin
      bin[i] = bin[i+1] ^ gray[i];
    end
    bin = bin + PTR_W'(1);
    return bin ^ (bin >> 1);
  endfunction

  assign ptr_golden_nxt = i_advance ? gray_step(ptr_golden) : ptr_golden;
  assign ptr_upset_nxt  = i_advance ? gray_step(ptr_upset) : ptr_upset;

  oq_tmr_src #(
    .WIDTH(PTR_W)
  ) u_ptr_golden (
    .i_clk     (i_clk),
    .i_rst_n   (i_rst_n),
    .i_d       (ptr_golden_nxt),
    .o_copy0   (ptr_golden_copy0),
    .o_copy1   (ptr_golden_copy1),
    .o_copy2   (ptr_golden_copy2),
    .o_value   (ptr_golden),
    .o_mismatch(ptr_golden_mismatch)
  );

  oq_tmr_sync #(
    .WIDTH(PTR_W)
  ) u_far_golden (
    .i_clk  (i_clk),
    .i_rst_n(i_rst_n),
    .i_copy0(ptr_golden_copy0),
    .i_copy1(ptr_golden_copy1),
    .i_copy2(ptr_golden_copy2),
    .o_value (ptr_golden_far)
  );

  oq_tmr_src #(
    .WIDTH(PTR_W)
  ) u_ptr_upset (
    .i_clk     (i_clk),
    .i_rst_n   (i_rst_n),
    .i_d       (ptr_upset_nxt),
    .o_copy0   (ptr_upset_copy0),
    .o_copy1   (ptr_upset_copy1),
    .o_copy2   (ptr_upset_copy2),
    .o_value   (ptr_upset),
    .o_mismatch(ptr_upset_mismatch)
  );

  oq_tmr_sync #(
    .WIDTH(PTR_W)
  ) u_far_upset (
    .i_clk  (i_clk),
    .i_rst_n(i_rst_n),
    .i_copy0(ptr_upset_copy0),
    .i_copy1(ptr_upset_copy1),
    .i_copy2(ptr_upset_copy2),
    .o_value (ptr_upset_far)
  );

  // ---------------------------------------------------------------------------
  // Upset in the first cycle
  // ---------------------------------------------------------------------------

  always_comb begin
    if (first_r) begin
      assume (i_upset_copy != 2'd3);

      // Fault-free copies agree
      assume (u_state_golden.copy0_r == u_state_golden.copy1_r);
      assume (u_state_golden.copy0_r == u_state_golden.copy2_r);
      assume (u_config_golden.copy0_r == u_config_golden.copy1_r);
      assume (u_config_golden.copy0_r == u_config_golden.copy2_r);
      assume (u_fsm_golden.u_state.copy0_r == u_fsm_golden.u_state.copy1_r);
      assume (u_fsm_golden.u_state.copy0_r == u_fsm_golden.u_state.copy2_r);
      assume (u_ptr_golden.copy0_r == u_ptr_golden.copy1_r);
      assume (u_ptr_golden.copy0_r == u_ptr_golden.copy2_r);
      assume (u_far_golden.u_sync0.stage_r[0] == u_far_golden.u_sync1.stage_r[0]);
      assume (u_far_golden.u_sync0.stage_r[0] == u_far_golden.u_sync2.stage_r[0]);
      assume (u_far_golden.u_sync0.stage_r[1] == u_far_golden.u_sync1.stage_r[1]);
      assume (u_far_golden.u_sync0.stage_r[1] == u_far_golden.u_sync2.stage_r[1]);

      // One copy of each upset circuit differs from its golden twin
      assume (u_state_upset.copy0_r
              == (u_state_golden.copy0_r ^ ((i_upset_copy == 2'd0) ? i_upset_bits : '0)));
      assume (u_state_upset.copy1_r
              == (u_state_golden.copy1_r ^ ((i_upset_copy == 2'd1) ? i_upset_bits : '0)));
      assume (u_state_upset.copy2_r
              == (u_state_golden.copy2_r ^ ((i_upset_copy == 2'd2) ? i_upset_bits : '0)));
      assume (u_config_upset.copy0_r
              == (u_config_golden.copy0_r ^ ((i_upset_copy == 2'd0) ? i_upset_bits : '0)));
      assume (u_config_upset.copy1_r
              == (u_config_golden.copy1_r ^ ((i_upset_copy == 2'd1) ? i_upset_bits : '0)));
      assume (u_config_upset.copy2_r
              == (u_config_golden.copy2_r ^ ((i_upset_copy == 2'd2) ? i_upset_bits : '0)));
      assume (u_fsm_upset.u_state.copy0_r
              == (u_fsm_golden.u_state.copy0_r ^ ((i_upset_copy == 2'd0) ? i_upset_fsm_bits : '0)));
      assume (u_fsm_upset.u_state.copy1_r
              == (u_fsm_golden.u_state.copy1_r ^ ((i_upset_copy == 2'd1) ? i_upset_fsm_bits : '0)));
      assume (u_fsm_upset.u_state.copy2_r
              == (u_fsm_golden.u_state.copy2_r ^ ((i_upset_copy == 2'd2) ? i_upset_fsm_bits : '0)));
      assume (u_ptr_upset.copy0_r
              == (u_ptr_golden.copy0_r ^ ((i_upset_copy == 2'd0) ? i_upset_ptr_bits : '0)));
      assume (u_ptr_upset.copy1_r
              == (u_ptr_golden.copy1_r ^ ((i_upset_copy == 2'd1) ? i_upset_ptr_bits : '0)));
      assume (u_ptr_upset.copy2_r
              == (u_ptr_golden.copy2_r ^ ((i_upset_copy == 2'd2) ? i_upset_ptr_bits : '0)));
      assume (u_far_upset.u_sync0.stage_r[0] == u_far_golden.u_sync0.stage_r[0]);
      assume (u_far_upset.u_sync1.stage_r[0] == u_far_golden.u_sync1.stage_r[0]);
      assume (u_far_upset.u_sync2.stage_r[0] == u_far_golden.u_sync2.stage_r[0]);
      assume (u_far_upset.u_sync0.stage_r[1] == u_far_golden.u_sync0.stage_r[1]);
      assume (u_far_upset.u_sync1.stage_r[1] == u_far_golden.u_sync1.stage_r[1]);
      assume (u_far_upset.u_sync2.stage_r[1] == u_far_golden.u_sync2.stage_r[1]);
    end
  end

  // ---------------------------------------------------------------------------
  // No output change
  // ---------------------------------------------------------------------------

  always_comb begin
    assert (state_upset == state_golden);
    assert (config_upset == config_golden);
    assert (fsm_upset_busy == fsm_golden_busy);
    assert (fsm_upset_done == fsm_golden_done);
    assert (fsm_upset_count == fsm_golden_count);
    assert (ptr_upset == ptr_golden);
    assert (ptr_upset_far == ptr_golden_far);
  end

  // The upset is reported by the source copies alone
  always_comb begin
    assert (!state_golden_mismatch && !config_golden_mismatch);
    assert (!fsm_golden_mismatch && !ptr_golden_mismatch);
    if (first_r && i_upset_bits != '0) begin
      assert (state_upset_mismatch && config_upset_mismatch);
    end
    if (!first_r) begin
      assert (!state_upset_mismatch && !fsm_upset_mismatch && !ptr_upset_mismatch);
    end
  end

endmodule

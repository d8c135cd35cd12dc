// =============================================================================
// tb_merge.sv : merge tree unit testbench
// =============================================================================

module tb_merge;
  import oq_pkg::*;

  localparam int WATCHDOG = 100000;

  // A tree of 22 columns has short branches in every build. Its root weighs
  // its branches 8 to 3, so a node must keep its turn for more than two grants.
  localparam int UNEVEN_INPUTS = 22;

  logic clk;
  logic build_done;
  logic uneven_done;
  int   build_errors;
  int   uneven_errors;
  int   cycle;

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  // ---------------------------------------------------------------------------
  // Trees
  // ---------------------------------------------------------------------------

  tb_merge_tree #(
      .N(N_SP_COLS)
  ) u_build (
      .i_clk   (clk),
      .o_done  (build_done),
      .o_errors(build_errors)
  );

  tb_merge_tree #(
      .N          (UNEVEN_INPUTS),
      .UPSET_PHASE(1)
  ) u_uneven (
      .i_clk   (clk),
      .o_done  (uneven_done),
      .o_errors(uneven_errors)
  );

  // ---------------------------------------------------------------------------
  // Watchdog and result
  // ---------------------------------------------------------------------------

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG) begin
      $display("TEST FAILED: watchdog at cycle %0d", cycle);
      $fatal(1, "tb_merge: watchdog");
    end
  end

  initial begin
    cycle = 0;
    wait (build_done === 1'b1 && uneven_done === 1'b1);
    if (build_errors == 0 && uneven_errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED: %0d errors", build_errors + uneven_errors);
      $fatal(1, "tb_merge: failed");
    end
    $finish;
  end

endmodule

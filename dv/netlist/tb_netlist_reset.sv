// =============================================================================
// tb_netlist_reset.sv : reset from unknown state of the oq_top netlist
// =============================================================================

`timescale 1ns / 1ps

`include "oq_config.svh"

module tb_netlist_reset;

  // ===========================================================================
  // Sizes and timing
  // ===========================================================================

  localparam int N_PIXELS  = `OQ_N_ROWS * `OQ_N_COLS;
  localparam int LANE_BITS = `OQ_N_LANES * 16;

  localparam realtime BX_HALF  = 12.5ns;
  localparam realtime PER_HALF = 1.302ns;

  // The periphery's internal reset follows its own synchronizer and
  // handshake, so the outputs are given this many bx cycles after the resets
  // are released before every periphery cycle is checked
  localparam int RESET_BX   = 16;
  localparam int SETTLE_BX  = 64;
  localparam int CHECK_BX   = 200;

  // ===========================================================================
  // Design
  // ===========================================================================

  logic                 bx_clk;
  logic                 per_clk;
  logic                 bx_rst_n;
  logic                 per_rst_n;
  logic [N_PIXELS-1:0]  discriminator;
  logic [4*N_PIXELS-1:0] fine_time;
  logic [7:0]           fastcmd_word;
  logic [3:0]           chip_id;
  logic                 sda_low;
  logic                 fastcmd_locked;
  logic [LANE_BITS-1:0] lane_data;

  oq_top dut (
    .i_bx_clk        (bx_clk),
    .i_bx_rst_n      (bx_rst_n),
    .i_per_clk       (per_clk),
    .i_per_rst_n     (per_rst_n),
    .i_discriminator (discriminator),
    .i_fine_time     (fine_time),
    .i_fastcmd       (fastcmd_word),
    .i_chip_id       (chip_id),
    .i_scl           (1'b1),
    .i_sda           (1'b1),
    .o_sda_low       (sda_low),
    .o_fastcmd_locked(fastcmd_locked),
    .o_lane_data     (lane_data)
  );

  // ===========================================================================
  // Clocks
  // ===========================================================================

  initial begin
    bx_clk = 1'b0;
    forever #(BX_HALF) bx_clk = ~bx_clk;
  end

  initial begin
    per_clk = 1'b0;
    forever #(PER_HALF) per_clk = ~per_clk;
  end

  // Random TDC values at every crossing
  always @(negedge bx_clk) begin
    for (int w = 0; w < 4 * N_PIXELS / 32; w++) fine_time[32*w+:32] = $urandom;
  end

  // ===========================================================================
  // Reset and checks
  // ===========================================================================

  int  unknown_cycles;
  bit  checking;
  longint per_cycles;

  always @(posedge per_clk) begin
    if (checking) begin
      per_cycles++;
      if ($isunknown({sda_low, fastcmd_locked, lane_data})) begin
        if (unknown_cycles == 0) begin
          $display("unknown output at periphery cycle %0d: sda_low %b locked %b lanes %h",
                   per_cycles, sda_low, fastcmd_locked, lane_data);
        end
        unknown_cycles++;
      end
    end
  end

  initial begin
    bx_rst_n       = 1'b0;
    per_rst_n      = 1'b0;
    discriminator  = '0;
    fine_time      = '0;
    fastcmd_word   = 8'h00;
    chip_id        = 4'h5;
    checking       = 1'b0;
    unknown_cycles = 0;
    per_cycles     = 0;

    repeat (RESET_BX) @(negedge bx_clk);
    bx_rst_n  = 1'b1;
    per_rst_n = 1'b1;

    repeat (SETTLE_BX) @(negedge bx_clk);
    if ($isunknown({sda_low, fastcmd_locked, lane_data})) begin
      $display("outputs still unknown %0d bx cycles after reset: sda_low %b locked %b lanes %h",
               SETTLE_BX, sda_low, fastcmd_locked, lane_data);
    end
    checking = 1'b1;

    repeat (CHECK_BX) @(negedge bx_clk);
    checking = 1'b0;

    $display("checked %0d periphery cycles, %0d with an unknown output", per_cycles, unknown_cycles);
    if (per_cycles == 0 || unknown_cycles != 0) begin
      $display("TEST FAILED");
      $error("tb_netlist_reset: %0d periphery cycles with an unknown output", unknown_cycles);
    end else begin
      $display("TEST PASSED");
    end
    $finish;
  end

endmodule

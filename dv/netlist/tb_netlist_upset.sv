// =============================================================================
// tb_netlist_upset.sv : single-copy upsets in the oq_top netlist
// =============================================================================

`timescale 1ns / 1ps

`include "oq_config.svh"
`include "netlist_upset_sites.svh"

// Runs as a second top beside tb_top and its smoke test. Both runs of the
// test read the upset counter at the same time, so the lane and I2C outputs
// of a run with upsets can be compared line by line with a run without.
module tb_netlist_upset;

  // ===========================================================================
  // Timing and register map
  // ===========================================================================

  localparam int SITES       = 3;
  localparam int START_BX    = 100;
  localparam int SPACING_BX  = 40;
  localparam int SCRUB_BX    = 2 * (`OQ_N_ROWS / 4) + 8;
  localparam int COLUMN      = `NETLIST_COLUMN;

  localparam logic [15:0] ADDR_COUNTERS = 16'h2000;
  localparam int          UPSETS_INDEX  = 4;

  // ===========================================================================
  // Output record
  // ===========================================================================

  // One line for every periphery edge at which an output changes. The I2C
  // data line is left out while this module reads the counter, because its
  // value is the one thing that must differ.
  int     record_file;
  bit     reading;
  longint edges;
  logic [`OQ_N_LANES*16-1:0] last_lanes;
  logic                      last_sda_low;
  logic                      last_locked;

  initial begin
    string path;
    if ($value$plusargs("OUTPUT_RECORD=%s", path)) begin
      record_file = $fopen(path, "w");
      if (record_file == 0) $fatal(1, "tb_netlist_upset: cannot write %s", path);
    end
  end

  always @(posedge tb_top.per_clk) begin
    logic sda_low;
    edges++;
    sda_low = reading ? 1'bz : tb_top.sda_low;
    if (record_file != 0 && (tb_top.lane_data !== last_lanes || sda_low !== last_sda_low ||
                             tb_top.fastcmd_locked !== last_locked)) begin
      $fwrite(record_file, "%0d %h %b %b\n", edges, tb_top.lane_data, sda_low, tb_top.fastcmd_locked);
      last_lanes   = tb_top.lane_data;
      last_sda_low = sda_low;
      last_locked  = tb_top.fastcmd_locked;
    end
  end

  final begin
    if (record_file != 0) $fclose(record_file);
  end

  // ===========================================================================
  // Upsets
  // ===========================================================================

  // The copy's flop takes the complement of its next value at one bx edge,
  // through the cell's own data node, so that no other copy sees it. Each
  // forced value is read 1 ns after the falling edge, once the testbench's
  // drive of that edge has settled.
  `define NETLIST_FLIP(NODE, NAME) \
    begin \
      logic value; \
      @(negedge tb_top.bx_clk); \
      #1ns; \
      value = ~NODE; \
      force NODE = value; \
      @(posedge tb_top.bx_clk); \
      #1ns; \
      release NODE; \
      $display("netlist upset at bx cycle %0d: %s", tb_top.bx_cycles, NAME); \
    end

  function automatic bit agree(logic [2:0] copies);
    return copies === 3'b000 || copies === 3'b111;
  endfunction

  // ===========================================================================
  // Sequence and checks
  // ===========================================================================

  bit forced;
  bit checked;
  int errors;

  task automatic fail(string message);
    errors++;
    $error("tb_netlist_upset: %s", message);
  endtask

  initial begin
    logic [15:0] words[$];
    bit          ok;
    longint      upsets;
    longint      expected;

    forced  = $test$plusargs("NETLIST_UPSETS");
    checked = 0;
    errors  = 0;
    wait (tb_top.env_ready);
    wait (tb_top.model.measuring);
    repeat (START_BX) @(posedge tb_top.bx_clk);

    if (forced) `NETLIST_FLIP(`NETLIST_TOKEN_D, `NETLIST_TOKEN_NAME)
    else @(posedge tb_top.bx_clk);
    repeat (SPACING_BX) @(posedge tb_top.bx_clk);
    if (forced) `NETLIST_FLIP(`NETLIST_FIFO_D, `NETLIST_FIFO_NAME)
    else @(posedge tb_top.bx_clk);
    repeat (SPACING_BX) @(posedge tb_top.bx_clk);
    if (forced) `NETLIST_FLIP(`NETLIST_CONFIG_D, `NETLIST_CONFIG_NAME)
    else @(posedge tb_top.bx_clk);
    repeat (SCRUB_BX) @(posedge tb_top.bx_clk);

    if (!agree({`NETLIST_TOKEN_Q0, `NETLIST_TOKEN_Q1, `NETLIST_TOKEN_Q2}))
      fail("copies of the token position still disagree");
    if (!agree({`NETLIST_FIFO_Q0, `NETLIST_FIFO_Q1, `NETLIST_FIFO_Q2}))
      fail("copies of the write pointer still disagree");
    if (!agree({`NETLIST_CONFIG_Q0, `NETLIST_CONFIG_Q1, `NETLIST_CONFIG_Q2}))
      fail("copies of the configuration bit still disagree");

    // The counter is read while the smoke test still sends traffic, so that
    // the two never share the I2C bus
    reading = 1;
    tb_top.i2c.read_words(tb_top.i2c.chip_address(tb_top.chip_id),
                          ADDR_COUNTERS + 16'(16 * COLUMN + 2 * UPSETS_INDEX), 2, words, ok);
    reading = 0;
    if (!tb_top.model.measuring) fail("the counter read ran past the smoke test's traffic");
    if (!ok || words.size() != 2) begin
      fail("counter read not acknowledged");
    end else begin
      upsets   = longint'({words[1], words[0]});
      expected = forced ? SITES : 0;
      $display("netlist upset: UPSETS of column %0d reads %0d, expected %0d", COLUMN, upsets, expected);
      if (upsets != expected) fail($sformatf("UPSETS of column %0d reads %0d, expected %0d", COLUMN, upsets,
                                             expected));
    end
    checked = 1;
  end

  final begin
    if (!checked) $display("TEST FAILED: tb_netlist_upset did not reach its counter read");
    else if (errors != 0) $display("TEST FAILED: tb_netlist_upset found %0d errors", errors);
  end

endmodule

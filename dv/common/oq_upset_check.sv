// =============================================================================
// oq_upset_check.sv : upset flips and flag count of a unit
// =============================================================================

// The comparison of the unit's outputs with the twin's stays in each
// testbench, because it names the unit's own ports.
module oq_upset_check #(
    parameter string FLAG = "o_upset"
) (
    input logic i_clk,
    input logic i_check,       // flags are checked at this edge
    input logic i_on,          // flips are made in this run
    input logic i_upset,
    input logic i_twin_upset,
    input logic i_running,
    input logic i_allowed,
    input logic i_phase
);

  string name;
  int    found   [$];
  int    injected;
  int    cycles;
  int    errors;

  // Called before the reset of the unit ends
  function automatic void start(string unit);
    name     = unit;
    injected = 0;
    cycles   = 0;
    errors   = 0;
    found.delete();
  endfunction

  function automatic void fail(string message);
    errors++;
    $error("%s: %s", name, message);
  endfunction

  // ---------------------------------------------------------------------------
  // Upset flags
  // ---------------------------------------------------------------------------

  always @(posedge i_clk) begin
    if (i_check) begin
      cycles += int'(i_upset === 1'b1);
      if (!i_on && i_upset !== 1'b0) fail($sformatf("%s with no upset injected", FLAG));
      if (i_on && i_twin_upset !== 1'b0) fail($sformatf("%s of the twin", FLAG));
    end
  end

  // ---------------------------------------------------------------------------
  // Flips
  // ---------------------------------------------------------------------------

  // Probes of the registers below one instance path, kept for flip_any
  function automatic int find(string path, string unit_name);
    string fragments[$];
    fragments = '{path};
    oq_upset_pkg::find(fragments, found);
    if (found.size() == 0) fail($sformatf("no triplicated %s register found", unit_name));
    return found.size();
  endfunction

  function automatic void count(int index, bit done);
    if (!done) fail($sformatf("%s not flipped", oq_upset_pkg::paths[index]));
    injected++;
  endfunction

  // One random bit of the given copy, in the current time step
  task automatic flip(int index, int copy);
    bit done;
    oq_upset_pkg::flip(index, copy, $urandom_range(0, oq_upset_pkg::widths[index] - 1), done);
    count(index, done);
  endtask

  // One random bit of one copy of a found register. The copies must agree
  // again and the flag must have been counted once, three edges later.
  task automatic flip_any();
    int index;
    bit done;
    bit agreed;
    oq_upset_pkg::flip_any(found, index, done);
    count(index, done);
    repeat (3) @(posedge i_clk);
    #0;
    oq_upset_pkg::settled(index, agreed);
    if (!agreed) fail($sformatf("copies of %s still disagree", oq_upset_pkg::paths[index]));
    if (cycles != injected) begin
      fail($sformatf("%0d upsets injected, %0d cycles of %s", injected, cycles, FLAG));
      cycles = injected;
    end
  endtask

  // Random gaps of falling edges while i_running. A gap that ends with
  // i_allowed low gives no flip, and a flip waits for i_phase.
  task automatic inject(int gap_min, int gap_max);
    while (i_running && found.size() != 0) begin
      repeat ($urandom_range(gap_min, gap_max)) @(negedge i_clk);
      if (!i_allowed) continue;
      while (!i_phase) @(negedge i_clk);
      flip_any();
    end
  endtask

  // ---------------------------------------------------------------------------
  // Result
  // ---------------------------------------------------------------------------

  function automatic void report(int minimum);
    $display("%s: %0d single-copy upsets, %0d cycles of %s, outputs compared with the twin", name,
             injected, cycles, FLAG);
    if (injected < minimum || cycles != injected)
      fail($sformatf("%0d upsets injected, %0d cycles of %s", injected, cycles, FLAG));
  endfunction

endmodule

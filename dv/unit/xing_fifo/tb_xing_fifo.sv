// =============================================================================
// tb_xing_fifo.sv : crossing-record FIFO upset testbench
// =============================================================================

`timescale 1ps / 1ps

module tb_xing_fifo;
  import oq_pkg::*;

  localparam int DEPTH = XING_FIFO_DEPTH;
  localparam int WATCHDOG = 400_000;
  localparam int SINGLE_UPSETS = 60;
  localparam int DOUBLE_UPSETS = 8;
  localparam int FULL_UPSETS = DEPTH / 2;

  // ---------------------------------------------------------------------------
  // Clocks
  // ---------------------------------------------------------------------------

  logic wr_clk = 1'b0;
  logic rd_clk = 1'b0;

  always #12_500 wr_clk = ~wr_clk;
  always #1_302 rd_clk = ~rd_clk;

  // ---------------------------------------------------------------------------
  // Device under test
  // ---------------------------------------------------------------------------

  logic     wr_rst_n;
  logic     wr_valid;
  oq_xing_t wr_data;
  logic     wr_ready;
  logic     wr_open;
  logic     wr_restart;
  logic     wr_mismatch;
  logic     rd_rst_n;
  logic     rd_valid;
  oq_xing_t rd_data;
  logic     rd_ready;
  logic     rd_open;
  logic     rd_mismatch;

  oq_xing_fifo #(
      .DEPTH(DEPTH)
  ) u_dut (
      .i_wr_clk     (wr_clk),
      .i_wr_rst_n   (wr_rst_n),
      .i_wr_valid   (wr_valid),
      .i_wr_data    (wr_data),
      .o_wr_ready   (wr_ready),
      .o_wr_open    (wr_open),
      .o_wr_restart (wr_restart),
      .o_wr_mismatch(wr_mismatch),
      .i_rd_clk     (rd_clk),
      .i_rd_rst_n   (rd_rst_n),
      .o_rd_valid   (rd_valid),
      .o_rd_data    (rd_data),
      .i_rd_ready   (rd_ready),
      .o_rd_open    (rd_open),
      .o_rd_mismatch(rd_mismatch)
  );

  // ---------------------------------------------------------------------------
  // Scoreboard
  // ---------------------------------------------------------------------------

  // Flips: 0 none, 1 one bit, 2 two bits of the entry
  typedef struct {
    oq_xing_t record;
    int       number;
    int       flips;
  } entry_t;

  entry_t queue               [$];
  int     errors = 0;
  int     written = 0;
  int     read_count = 0;
  int     corrected = 0;
  int     detected = 0;
  int     counts_expected = 0;
  int     counts_seen = 0;
  bit     count_due = 1'b0;
  int     wr_percent = 90;
  int     rd_percent = 60;
  bit     wr_enable = 1'b0;
  int     cycles = 0;

  task automatic fail(string message);
    errors++;
    $error("%s", message);
  endtask

  always @(posedge wr_clk) begin
    cycles++;
    if (cycles > WATCHDOG) begin
      $display("TEST FAILED: watchdog after %0d cycles", cycles);
      $fatal(1, "watchdog");
    end
    if (wr_rst_n && wr_valid && wr_ready) begin
      queue.push_back('{record: wr_data, number: written, flips: 0});
      written++;
    end
    if (wr_rst_n && wr_mismatch) begin
      fail("write-side upset count with no pointer upset");
    end
  end

  // The count of a corrected entry follows its read by one cycle
  always @(posedge rd_clk) begin
    if (rd_rst_n) begin
      if (rd_mismatch === 1'b1) begin
        counts_seen++;
        if (!count_due) begin
          fail("read-side upset count with no upset entry read");
        end
      end else if (count_due) begin
        fail("upset entry read without a count");
      end
      count_due = 1'b0;

      if (rd_valid && rd_ready) begin
        entry_t entry;
        if (queue.size() == 0) begin
          fail("record read with none written");
        end else begin
          entry = queue.pop_front();
          read_count++;
          if (entry.flips < 2 && rd_data !== entry.record) begin
            fail($sformatf(
                 "record %0d read as %p, written %p with %0d flips",
                 entry.number,
                 rd_data,
                 entry.record,
                 entry.flips
                 ));
          end
          if (entry.flips > 0) begin
            count_due = 1'b1;
            counts_expected++;
            corrected += int'(entry.flips == 1);
            detected += int'(entry.flips == 2);
          end
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Traffic
  // ---------------------------------------------------------------------------

  always @(negedge wr_clk) begin
    wr_valid <= wr_enable && ($urandom_range(99) < wr_percent);
    wr_data  <= oq_xing_t'({$urandom(), $urandom()});
  end

  always @(negedge rd_clk) begin
    rd_ready <= ($urandom_range(99) < rd_percent);
  end

  // ---------------------------------------------------------------------------
  // Upsets
  // ---------------------------------------------------------------------------

  // Extended Hamming code of the record: {parity, check bits, record}
  localparam int CODE_W = secded_code_w(XING_W);

  // An entry not yet read is picked from the scoreboard, and its location
  // follows from its write order, because the pointers start at 0. Its data
  // bits are compared first, so that a wrong location fails the test rather
  // than flipping a free entry. The head is left alone, because the FIFO
  // asserts that an offered entry holds until it is taken.
  task automatic flip_entry(int flips);
    int pick;
    int address;
    int first_bit;
    int second_bit;
    int choices[$];
    do begin
      @(negedge rd_clk);
      choices.delete();
      foreach (queue[i]) begin
        if (i > 0 && queue[i].flips == 0) choices.push_back(i);
      end
    end while (choices.size() == 0);
    pick    = choices[$urandom_range(choices.size() - 1)];
    address = queue[pick].number % DEPTH;
    if (u_dut.u_fifo.u_core.mem[address][XING_W-1:0] !== queue[pick].record) begin
      fail($sformatf("record %0d not found in entry %0d", queue[pick].number, address));
      return;
    end
    first_bit  = $urandom_range(CODE_W - 1);
    second_bit = first_bit;
    while (second_bit == first_bit) second_bit = $urandom_range(CODE_W - 1);
    u_dut.u_fifo.u_core.mem[address][first_bit] = ~u_dut.u_fifo.u_core.mem[address][first_bit];
    if (flips == 2) begin
      u_dut.u_fifo.u_core.mem[address][second_bit] = ~u_dut.u_fifo.u_core.mem[address][second_bit];
    end
    queue[pick].flips = flips;
  endtask

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------

  initial begin
    wr_rst_n = 1'b0;
    rd_rst_n = 1'b0;
    wr_valid = 1'b0;
    wr_data  = '0;
    rd_ready = 1'b0;
    repeat (6) @(posedge wr_clk);
    wr_rst_n = 1'b1;
    rd_rst_n = 1'b1;
    wait (wr_open === 1'b1 && rd_open === 1'b1);
    wr_enable = 1'b1;

    // One bit of a waiting entry, under traffic
    repeat (SINGLE_UPSETS) begin
      repeat ($urandom_range(2, 20)) @(negedge wr_clk);
      flip_entry(1);
    end

    // Two bits of one entry are detected and counted, not corrected
    repeat (DOUBLE_UPSETS) begin
      repeat ($urandom_range(2, 20)) @(negedge wr_clk);
      flip_entry(2);
    end

    // A full FIFO, every entry held for several crossings
    rd_percent = 0;
    repeat (2 * DEPTH + 4) @(negedge wr_clk);
    if (wr_ready !== 1'b0) begin
      fail("FIFO not full with the reader stopped");
    end
    repeat (FULL_UPSETS) begin
      flip_entry(1);
      @(negedge wr_clk);
    end
    rd_percent = 60;

    wr_enable  = 1'b0;
    repeat (4 * DEPTH + 20) @(negedge wr_clk);

    if (queue.size() != 0) begin
      fail($sformatf("%0d records left unread", queue.size()));
    end
    if (counts_seen != counts_expected) begin
      fail($sformatf("%0d read-side counts, expected %0d", counts_seen, counts_expected));
    end
    if (corrected < SINGLE_UPSETS || detected != DOUBLE_UPSETS) begin
      fail($sformatf("%0d corrected and %0d detected entries read", corrected, detected));
    end
    $display("records %0d, corrected %0d, detected %0d, counts %0d", read_count, corrected,
             detected, counts_seen);
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED: %0d mismatches", errors);
    end
    $finish;
  end

endmodule

// =============================================================================
// fv_chain.sv : formal harness from column bus to merge output
// =============================================================================

// Two ends of column feed a two-input merge. One packet of column 0 is
// picked at random and followed: it must leave the merge at most once, never
// after it was counted as an overflow, and only if it was written.
module fv_chain
  import oq_pkg::*;
(
    input logic                             i_clk,
    input logic                             i_bx_clk,
    input logic                             i_per_clk,
    input logic           [            1:0] i_bus_valid,
    input oq_bus_packet_t                   i_bus_packet[2],
    input oq_time_t                         i_now,
    input logic           [AGE_LIMIT_W-1:0] i_age_limit,
    input logic                             i_ready,
    input logic                             i_pick
);

  // ---------------------------------------------------------------------------
  // Clocks and reset
  // ---------------------------------------------------------------------------

  // Formal harness only: the reset counters and the time stamp rely on their
  // initial values. With SPLIT_CLOCKS the two domains take their clocks from
  // free inputs, so they advance at any ratio. Without it both run on i_clk.
  // Each domain is in reset for its first two cycles.
  localparam int RESET_CYCLES = 2;

  logic           bx_clk;
  logic           per_clk;
  logic     [1:0] bx_reset_r = '0;
  logic     [1:0] per_reset_r = '0;
  logic           bx_rst_n;
  logic           per_rst_n;
  logic           rst_n;
  oq_time_t       stamp_r = '0;

`ifdef SPLIT_CLOCKS
  assign bx_clk  = i_bx_clk;
  assign per_clk = i_per_clk;
`else
  assign bx_clk  = i_clk;
  assign per_clk = i_clk;
`endif

  always_ff @(posedge bx_clk) begin
    if (!bx_rst_n) begin
      bx_reset_r <= bx_reset_r + 2'd1;
    end
  end

  always_ff @(posedge per_clk) begin
    if (!per_rst_n) begin
      per_reset_r <= per_reset_r + 2'd1;
    end
  end

  assign bx_rst_n  = (bx_reset_r == 2'(RESET_CYCLES));
  assign per_rst_n = (per_reset_r == 2'(RESET_CYCLES));
  assign rst_n     = bx_rst_n && per_rst_n;

  always_ff @(posedge bx_clk) begin
    stamp_r <= stamp_r + 1'b1;
  end

  // Column 0 stamps its packets with the cycle, which makes them unique
  oq_bus_packet_t bus_packet[2];

  always_comb begin
    bus_packet[0]          = i_bus_packet[0];
    bus_packet[0].crossing = stamp_r;
    bus_packet[1]          = i_bus_packet[1];
  end

  // ---------------------------------------------------------------------------
  // Ends of column and merge
  // ---------------------------------------------------------------------------

  logic       eoc_valid      [2];
  oq_record_t eoc_record     [2];
  logic       eoc_ready      [2];
  logic       overflow_packet[2];
  logic       merge_valid;
  oq_record_t merge_record;

  for (genvar c = 0; c < 2; c++) begin : g_eoc
    /* verilator lint_off PINCONNECTEMPTY */
    oq_eoc #(
        .COLUMN(c)
    ) u_eoc (
        .i_bx_clk              (bx_clk),
        .i_bx_rst_n            (bx_rst_n),
        .i_base                ('0),
        .i_bus_valid           (i_bus_valid[c]),
        .i_bus_packet          (bus_packet[c]),
        .o_hits_inc            (),
        .o_overflow_packets_inc(overflow_packet[c]),
        .o_overflow_hits_inc   (),
        .o_upset               (),
        .i_per_clk             (per_clk),
        .i_per_rst_n           (per_rst_n),
        .o_valid               (eoc_valid[c]),
        .o_record              (eoc_record[c]),
        .i_ready               (eoc_ready[c]),
        .o_rd_upset            ()
    );
    /* verilator lint_on PINCONNECTEMPTY */

    // The state that the end of column keeps through a bx reset is cleared
    // only once the periphery reset has crossed to the bx clock, later than
    // the two reset cycles here, so its reset synchronizers start as after a
    // long power-up reset.
    always_comb begin
      if (bx_reset_r == '0) begin
        assume (!u_eoc.per_rst_bx_n && !u_eoc.u_fifo.g_keep_session.rd_rst_wr_n);
      end
    end
  end

  /* verilator lint_off PINCONNECTEMPTY */
  oq_merge #(
      .N_INPUTS(2)
  ) u_merge (
      .i_clk      (per_clk),
      .i_rst_n    (per_rst_n),
      .i_now      (i_now),
      .i_age_limit(i_age_limit),
      .i_valid    (eoc_valid),
      .i_record   (eoc_record),
      .o_ready    (eoc_ready),
      .o_valid    (merge_valid),
      .o_record   (merge_record),
      .i_ready    (i_ready),
      .o_upset    ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // ---------------------------------------------------------------------------
  // Followed packet
  // ---------------------------------------------------------------------------

  logic     picked_r;
  oq_time_t watched_r;
  logic     at_eoc;
  logic     written_r;
  logic     dropped_r;
  logic     delivered;
  logic     delivered_r;
  logic     twice_r;

  assign at_eoc = picked_r && g_eoc[0].u_eoc.bus_valid_r
               && (g_eoc[0].u_eoc.bus_packet_r.crossing == watched_r);

  assign delivered = picked_r && merge_valid && i_ready && (merge_record.kind == REC_PACKET)
                  && (merge_record.column == COL_W'(0)) && (merge_record.crossing == watched_r);

  always_ff @(posedge bx_clk) begin
    if (!rst_n) begin
      picked_r  <= 1'b0;
      watched_r <= '0;
      written_r <= 1'b0;
      dropped_r <= 1'b0;
    end else begin
      if (!picked_r && i_pick && i_bus_valid[0]) begin
        picked_r  <= 1'b1;
        watched_r <= stamp_r;
      end
      written_r <= written_r || (at_eoc && g_eoc[0].u_eoc.take_packet);
      dropped_r <= dropped_r || (at_eoc && g_eoc[0].u_eoc.drop_packet);
    end
  end

  always_ff @(posedge per_clk) begin
    if (!rst_n) begin
      delivered_r <= 1'b0;
      twice_r     <= 1'b0;
    end else begin
      delivered_r <= delivered_r || delivered;
      twice_r     <= twice_r || (delivered && delivered_r);
    end
  end

  // ---------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------

  always_comb begin
    if (rst_n) begin
      // Leaves at most once
      assert (!twice_r);

      // Only a written packet leaves, and a counted one never does
      assert (!delivered || written_r);
      assert (!(delivered && dropped_r));
      assert (!(written_r && dropped_r));

      // A drop is counted in the cycle it happens
      assert (!(at_eoc && g_eoc[0].u_eoc.drop_packet) || overflow_packet[0]);

      // The followed packet has exactly one fate at the end of column
      assert (!at_eoc || g_eoc[0].u_eoc.take_packet || g_eoc[0].u_eoc.drop_packet);
    end
  end

  // Reachability checks, expected to fail: a followed packet does leave, and
  // one is dropped at its end of column because the open buffer is full
`ifdef REACH
  always_comb begin
    if (rst_n) begin
      reach_delivered : assert (!delivered);
    end
  end
`endif

`ifdef REACH_DROPPED
  always_comb begin
    if (rst_n) begin
      reach_dropped :
      assert (!(at_eoc && g_eoc[0].u_eoc.drop_packet && g_eoc[0].u_eoc.fifo_wr_open
                && !g_eoc[0].u_eoc.fifo_wr_ready));
    end
  end
`endif

endmodule

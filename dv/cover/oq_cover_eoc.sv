// =============================================================================
// oq_cover_eoc.sv : cover groups of the end-of-column buffer
// =============================================================================

module oq_cover_eoc (
  input logic i_bx_clk,
  input logic i_bx_rst_n,
  input logic i_per_clk,
  input logic i_per_rst_n,
  input logic i_bus_valid,
  input logic i_overflow,
  input logic i_write_pointer_upset,
  input logic i_read_pointer_upset,
  input logic i_valid,
  input logic i_ready
);

  // ---------------------------------------------------------------------------
  // Write side
  // ---------------------------------------------------------------------------

  logic bx_reset_r;
  logic per_reset_bx_r;
  logic bus_seen_r;

  // The periphery reset is only compared with the bx reset, so a sampled
  // copy serves
  always_ff @(posedge i_bx_clk) begin
    bx_reset_r     <= !i_bx_rst_n;
    per_reset_bx_r <= !i_per_rst_n;
    bus_seen_r     <= i_bus_valid;
  end

  covergroup cg_eoc_write @(posedge i_bx_clk);
    option.per_instance = 0;
    pointer_upset : coverpoint i_write_pointer_upset iff (i_bx_rst_n && i_overflow) {
      bins during_overflow = {1'b1};
    }
    bx_reset_alone : coverpoint (!i_bx_rst_n && !bx_reset_r && !per_reset_bx_r && bus_seen_r) {
      bins mid_traffic = {1'b1};
    }
    first_write : coverpoint (i_bx_rst_n && bx_reset_r && i_bus_valid) {
      bins after_bx_reset = {1'b1};
    }
  endgroup

  cg_eoc_write eoc_write = new;

  // ---------------------------------------------------------------------------
  // Read side
  // ---------------------------------------------------------------------------

  logic per_reset_r;
  logic bx_reset_per_r;
  logic valid_seen_r;

  always_ff @(posedge i_per_clk) begin
    per_reset_r    <= !i_per_rst_n;
    bx_reset_per_r <= !i_bx_rst_n;
    valid_seen_r   <= i_valid;
  end

  covergroup cg_eoc_read @(posedge i_per_clk);
    option.per_instance = 0;
    pointer_upset : coverpoint i_read_pointer_upset iff (i_per_rst_n && i_overflow) {
      bins during_overflow = {1'b1};
    }
    per_reset_alone : coverpoint (!i_per_rst_n && !per_reset_r && !bx_reset_per_r && valid_seen_r) {
      bins mid_traffic = {1'b1};
    }
    first_read : coverpoint (i_per_rst_n && per_reset_r && i_ready) {
      bins after_per_reset = {1'b1};
    }
  endgroup

  cg_eoc_read eoc_read = new;

endmodule

bind oq_eoc oq_cover_eoc u_cover (
  .i_bx_clk             (i_bx_clk),
  .i_bx_rst_n           (i_bx_rst_n),
  .i_per_clk            (i_per_clk),
  .i_per_rst_n          (i_per_rst_n),
  .i_bus_valid          (i_bus_valid),
  .i_overflow           (gap_pending || drop_packet),
  .i_write_pointer_upset(u_fifo.u_write.ptr_mismatch),
  .i_read_pointer_upset (u_fifo.u_read.ptr_mismatch),
  .i_valid              (o_valid),
  .i_ready              (i_ready)
);

// =============================================================================
// fv_tmr_fifo.sv : formal harness for upsets in the FIFO copies
// =============================================================================

// Both sides share one clock here, so the proof covers the voting and the
// handshake logic but not clock ratios. The second FIFO starts from the
// state of the first with one copy of one triplicated register changed.
module fv_tmr_fifo #(
  parameter int WIDTH  = 2,
  parameter int DEPTH  = 4,
  parameter int ADDR_W = 2,
  parameter int PTR_W  = 3
) (
  input logic              i_clk,
  input logic              i_wr_rst_n,
  input logic              i_rd_rst_n,
  input logic              i_wr_valid,
  input logic [WIDTH-1:0]  i_wr_data,
  input logic              i_rd_ready,
  input logic [ADDR_W-1:0] i_peek_addr,
  input logic [3:0]        i_upset_register,
  input logic [1:0]        i_upset_copy,
  input logic [5:0]        i_upset_bits
);

  localparam int FLUSH_W = 1 + PTR_W + ADDR_W;

  // ---------------------------------------------------------------------------
  // Twins
  // ---------------------------------------------------------------------------

  typedef struct packed {
    logic              wr_ready;
    logic              wr_open;
    logic              wr_restart;
    logic [PTR_W-1:0]  wr_flushed;
    logic [ADDR_W-1:0] wr_flush_addr;
    logic [WIDTH-1:0]  wr_peek_data;
    logic              rd_valid;
    logic [WIDTH-1:0]  rd_data;
    logic              rd_open;
  } ports_t;

  ports_t golden;
  ports_t upset;
  logic   golden_wr_mismatch;
  logic   golden_rd_mismatch;
  logic   upset_wr_mismatch;
  logic   upset_rd_mismatch;

  oq_cdc_fifo_core #(
    .WIDTH(WIDTH),
    .DEPTH(DEPTH)
  ) u_golden (
    .i_wr_clk       (i_clk),
    .i_wr_rst_n     (i_wr_rst_n),
    .i_wr_valid     (i_wr_valid),
    .i_wr_data      (i_wr_data),
    .o_wr_ready     (golden.wr_ready),
    .o_wr_open      (golden.wr_open),
    .o_wr_restart   (golden.wr_restart),
    .o_wr_flushed   (golden.wr_flushed),
    .o_wr_flush_addr(golden.wr_flush_addr),
    .i_wr_peek_addr (i_peek_addr),
    .o_wr_peek_data (golden.wr_peek_data),
    .o_wr_mismatch  (golden_wr_mismatch),
    .i_rd_clk       (i_clk),
    .i_rd_rst_n     (i_rd_rst_n),
    .o_rd_valid     (golden.rd_valid),
    .o_rd_data      (golden.rd_data),
    .i_rd_ready     (i_rd_ready),
    .o_rd_open      (golden.rd_open),
    .o_rd_mismatch  (golden_rd_mismatch)
  );

  oq_cdc_fifo_core #(
    .WIDTH(WIDTH),
    .DEPTH(DEPTH)
  ) u_upset (
    .i_wr_clk       (i_clk),
    .i_wr_rst_n     (i_wr_rst_n),
    .i_wr_valid     (i_wr_valid),
    .i_wr_data      (i_wr_data),
    .o_wr_ready     (upset.wr_ready),
    .o_wr_open      (upset.wr_open),
    .o_wr_restart   (upset.wr_restart),
    .o_wr_flushed   (upset.wr_flushed),
    .o_wr_flush_addr(upset.wr_flush_addr),
    .i_wr_peek_addr (i_peek_addr),
    .o_wr_peek_data (upset.wr_peek_data),
    .o_wr_mismatch  (upset_wr_mismatch),
    .i_rd_clk       (i_clk),
    .i_rd_rst_n     (i_rd_rst_n),
    .o_rd_valid     (upset.rd_valid),
    .o_rd_data      (upset.rd_data),
    .i_rd_ready     (i_rd_ready),
    .o_rd_open      (upset.rd_open),
    .o_rd_mismatch  (upset_rd_mismatch)
  );

  // ---------------------------------------------------------------------------
  // First cycle
  // ---------------------------------------------------------------------------

  // Formal harness only: the first-cycle flag relies on its initial value
  logic first_r = 1'b1;

  always_ff @(posedge i_clk) begin
    first_r <= 1'b0;
  end

// Copies of one golden register agree, and the twin differs from the golden
// FIFO only in the selected copy of the selected register
`define FV_AGREE(path) \
  assume (u_golden.path.copy0_r == u_golden.path.copy1_r); \
  assume (u_golden.path.copy0_r == u_golden.path.copy2_r);
`define FV_HIT(path, index, width) \
  assume (u_upset.path.copy0_r == (u_golden.path.copy0_r ^ ((i_upset_register == index && i_upset_copy == 2'd0) ? width'(i_upset_bits) : '0))); \
  assume (u_upset.path.copy1_r == (u_golden.path.copy1_r ^ ((i_upset_register == index && i_upset_copy == 2'd1) ? width'(i_upset_bits) : '0))); \
  assume (u_upset.path.copy2_r == (u_golden.path.copy2_r ^ ((i_upset_register == index && i_upset_copy == 2'd2) ? width'(i_upset_bits) : '0)));
`define FV_CHAIN(path) \
  assume (u_golden.path.u_sync0.stage_r[0] == u_golden.path.u_sync1.stage_r[0]); \
  assume (u_golden.path.u_sync0.stage_r[0] == u_golden.path.u_sync2.stage_r[0]); \
  assume (u_golden.path.u_sync0.stage_r[1] == u_golden.path.u_sync1.stage_r[1]); \
  assume (u_golden.path.u_sync0.stage_r[1] == u_golden.path.u_sync2.stage_r[1]); \
  assume (u_upset.path.u_sync0.stage_r[0] == u_golden.path.u_sync0.stage_r[0]); \
  assume (u_upset.path.u_sync1.stage_r[0] == u_golden.path.u_sync1.stage_r[0]); \
  assume (u_upset.path.u_sync2.stage_r[0] == u_golden.path.u_sync2.stage_r[0]); \
  assume (u_upset.path.u_sync0.stage_r[1] == u_golden.path.u_sync0.stage_r[1]); \
  assume (u_upset.path.u_sync1.stage_r[1] == u_golden.path.u_sync1.stage_r[1]); \
  assume (u_upset.path.u_sync2.stage_r[1] == u_golden.path.u_sync2.stage_r[1]);

  always_comb begin
    if (first_r) begin
      assume (i_upset_copy != 2'd3);
      assume (i_upset_register <= 4'd8);

      `FV_AGREE(u_write.u_ptr)
      `FV_AGREE(u_write.u_req)
      `FV_AGREE(u_write.u_ack)
      `FV_AGREE(u_write.u_state)
      `FV_AGREE(u_read.u_ptr)
      `FV_AGREE(u_read.u_req)
      `FV_AGREE(u_read.u_ack)
      `FV_AGREE(u_read.u_state)
      `FV_AGREE(u_flush)

      `FV_HIT(u_write.u_ptr, 4'd0, PTR_W)
      `FV_HIT(u_write.u_req, 4'd1, 1)
      `FV_HIT(u_write.u_ack, 4'd2, 1)
      `FV_HIT(u_write.u_state, 4'd3, 6)
      `FV_HIT(u_read.u_ptr, 4'd4, PTR_W)
      `FV_HIT(u_read.u_req, 4'd5, 1)
      `FV_HIT(u_read.u_ack, 4'd6, 1)
      `FV_HIT(u_read.u_state, 4'd7, 6)
      `FV_HIT(u_flush, 4'd8, FLUSH_W)

      `FV_CHAIN(u_write.u_far_ptr)
      `FV_CHAIN(u_write.u_far_req)
      `FV_CHAIN(u_write.u_far_ack)
      `FV_CHAIN(u_read.u_far_ptr)
      `FV_CHAIN(u_read.u_far_req)
      `FV_CHAIN(u_read.u_far_ack)

      for (int i = 0; i < DEPTH; i++) begin
        assume (u_upset.mem[i] == u_golden.mem[i]);
      end
    end
  end

`undef FV_AGREE
`undef FV_HIT
`undef FV_CHAIN

  // ---------------------------------------------------------------------------
  // No output change
  // ---------------------------------------------------------------------------

  always_comb begin
    assert (upset == golden);
  end

endmodule

// =============================================================================
// oq_cdc_fifo_core.sv : dual-clock Gray FIFO with flush count
// =============================================================================

module oq_cdc_fifo_core #(
  parameter  int WIDTH                = 8,
  parameter  int DEPTH                = 16,
  parameter  bit DRAIN_AT_WRITE_RESET = 1'b0,
  localparam int ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1,
  localparam int PTR_W  = ADDR_W + 1
) (
  // Write side
  input  logic              i_wr_clk,
  input  logic              i_wr_rst_n,
  input  logic              i_wr_valid,
  input  logic [WIDTH-1:0]  i_wr_data,
  output logic              o_wr_ready,
  output logic              o_wr_open,
  output logic              o_wr_restart,
  output logic [PTR_W-1:0]  o_wr_flushed,
  output logic [ADDR_W-1:0] o_wr_flush_addr,
  input  logic [ADDR_W-1:0] i_wr_peek_addr,
  output logic [WIDTH-1:0]  o_wr_peek_data,
  output logic              o_wr_mismatch,

  // Read side
  input  logic              i_rd_clk,
  input  logic              i_rd_rst_n,
  output logic              o_rd_valid,
  output logic [WIDTH-1:0]  o_rd_data,
  input  logic              i_rd_ready,
  output logic              o_rd_open,
  output logic              o_rd_mismatch
);

  // ---------------------------------------------------------------------------
  // Crossing copies
  // ---------------------------------------------------------------------------

  logic [PTR_W-1:0] wr_ptr_copy0;
  logic [PTR_W-1:0] wr_ptr_copy1;
  logic [PTR_W-1:0] wr_ptr_copy2;
  logic             wr_req_copy0;
  logic             wr_req_copy1;
  logic             wr_req_copy2;
  logic             wr_ack_copy0;
  logic             wr_ack_copy1;
  logic             wr_ack_copy2;

  logic [PTR_W-1:0] rd_ptr_copy0;
  logic [PTR_W-1:0] rd_ptr_copy1;
  logic [PTR_W-1:0] rd_ptr_copy2;
  logic             rd_req_copy0;
  logic             rd_req_copy1;
  logic             rd_req_copy2;
  logic             rd_ack_copy0;
  logic             rd_ack_copy1;
  logic             rd_ack_copy2;

  // ---------------------------------------------------------------------------
  // Write side
  // ---------------------------------------------------------------------------

  logic [PTR_W-1:0]  wr_bin;
  logic [PTR_W-1:0]  wr_rd_bin;
  logic [PTR_W-1:0]  wr_level;
  logic              wr_full;
  logic              wr_port_open;
  logic              wr_restart;
  logic              wr_session;
  logic              wr_en;
  logic              side_mismatch;
  logic              flush_mismatch;

  typedef struct packed {
    logic              restart;
    logic [PTR_W-1:0]  flushed;
    logic [ADDR_W-1:0] address;
  } flush_t;

  flush_t            flush;
  flush_t            flush_nxt;

  logic [WIDTH-1:0]  mem[DEPTH];
  logic              wr_session_rst_n;

  // When the read side drains at a write reset, the write session is kept
  // through that reset and cleared only while both sides are in reset, as at
  // power-up. A flush after a read reset during the drain is then counted.
  // The read reset is voted, because an upset in a single synchronizer would
  // clear the kept session during a write reset without a count.
  logic rd_rst_mismatch;

  if (DRAIN_AT_WRITE_RESET) begin : g_keep_session
    logic rd_rst_wr_n;

    oq_tmr_reset_sync #(
      .STAGES(2)
    ) u_rd_rst_sync (
      .i_clk     (i_wr_clk),
      .i_d       (i_rd_rst_n),
      .o_value   (rd_rst_wr_n),
      .o_mismatch(rd_rst_mismatch)
    );

    assign wr_session_rst_n = i_wr_rst_n || rd_rst_wr_n;
  end else begin : g_own_session
    assign wr_session_rst_n = i_wr_rst_n;
    assign rd_rst_mismatch  = 1'b0;
  end

  oq_cdc_side #(
    .PTR_W       (PTR_W),
    .KEEP_SESSION(DRAIN_AT_WRITE_RESET)
  ) u_write (
    .i_clk          (i_wr_clk),
    .i_rst_n        (i_wr_rst_n),
    .i_session_rst_n(wr_session_rst_n),
    .i_advance      (wr_en),
    .i_empty        (1'b1),
    .o_ptr_copy0    (wr_ptr_copy0),
    .o_ptr_copy1    (wr_ptr_copy1),
    .o_ptr_copy2    (wr_ptr_copy2),
    .o_req_copy0    (wr_req_copy0),
    .o_req_copy1    (wr_req_copy1),
    .o_req_copy2    (wr_req_copy2),
    .o_ack_copy0    (wr_ack_copy0),
    .o_ack_copy1    (wr_ack_copy1),
    .o_ack_copy2    (wr_ack_copy2),
    .i_far_ptr_copy0(rd_ptr_copy0),
    .i_far_ptr_copy1(rd_ptr_copy1),
    .i_far_ptr_copy2(rd_ptr_copy2),
    .i_far_req_copy0(rd_req_copy0),
    .i_far_req_copy1(rd_req_copy1),
    .i_far_req_copy2(rd_req_copy2),
    .i_far_ack_copy0(rd_ack_copy0),
    .i_far_ack_copy1(rd_ack_copy1),
    .i_far_ack_copy2(rd_ack_copy2),
    .o_ptr_bin      (wr_bin),
    .o_far_ptr_bin  (wr_rd_bin),
    .o_open         (wr_port_open),
    .o_restart      (wr_restart),
    .o_session      (wr_session),
    .o_mismatch     (side_mismatch)
  );

  assign wr_level   = wr_bin - wr_rd_bin;
  assign wr_full    = (wr_level == PTR_W'(DEPTH));
  assign o_wr_ready = wr_port_open && !wr_full;
  assign o_wr_open  = wr_port_open;
  assign wr_en      = i_wr_valid && o_wr_ready;

  always_ff @(posedge i_wr_clk) begin
    if (wr_en) begin
      mem[wr_bin[ADDR_W-1:0]] <= i_wr_data;
    end
  end

  // Entries not yet read when the restart is taken. The level is only
  // meaningful once this side has opened since its pointer was last cleared.
  // The flushed entries stay in the array until the next write.
  always_comb begin
    flush_nxt         = flush;
    flush_nxt.restart = wr_restart;
    if (wr_restart) begin
      flush_nxt.flushed = wr_session ? wr_level : '0;
      flush_nxt.address = wr_rd_bin[ADDR_W-1:0];
    end
  end

  oq_tmr_reg #(
    .WIDTH       ($bits(flush_t)),
    .RESET_VALUE ('0),
    .SELF_CORRECT(1'b1)
  ) u_flush (
    .i_clk     (i_wr_clk),
    .i_rst_n   (wr_session_rst_n),
    .i_load    (1'b1),
    .i_d       (flush_nxt),
    .o_value   (flush),
    .o_mismatch(flush_mismatch)
  );

  assign o_wr_restart    = flush.restart;
  assign o_wr_flushed    = flush.flushed;
  assign o_wr_flush_addr = flush.address;
  assign o_wr_mismatch   = side_mismatch || flush_mismatch || rd_rst_mismatch;
  assign o_wr_peek_data  = mem[i_wr_peek_addr];

  // ---------------------------------------------------------------------------
  // Read side
  // ---------------------------------------------------------------------------

  logic [PTR_W-1:0] rd_bin;
  logic [PTR_W-1:0] rd_wr_bin;
  logic             rd_empty;
  logic             rd_port_open;
  logic             rd_restart;
  logic             rd_session;
  logic             rd_en;

  oq_cdc_side #(
    .PTR_W(PTR_W),
    .DRAIN(DRAIN_AT_WRITE_RESET)
  ) u_read (
    .i_clk          (i_rd_clk),
    .i_rst_n        (i_rd_rst_n),
    .i_session_rst_n(i_rd_rst_n),
    .i_advance      (rd_en),
    .i_empty        (rd_empty),
    .o_ptr_copy0    (rd_ptr_copy0),
    .o_ptr_copy1    (rd_ptr_copy1),
    .o_ptr_copy2    (rd_ptr_copy2),
    .o_req_copy0    (rd_req_copy0),
    .o_req_copy1    (rd_req_copy1),
    .o_req_copy2    (rd_req_copy2),
    .o_ack_copy0    (rd_ack_copy0),
    .o_ack_copy1    (rd_ack_copy1),
    .o_ack_copy2    (rd_ack_copy2),
    .i_far_ptr_copy0(wr_ptr_copy0),
    .i_far_ptr_copy1(wr_ptr_copy1),
    .i_far_ptr_copy2(wr_ptr_copy2),
    .i_far_req_copy0(wr_req_copy0),
    .i_far_req_copy1(wr_req_copy1),
    .i_far_req_copy2(wr_req_copy2),
    .i_far_ack_copy0(wr_ack_copy0),
    .i_far_ack_copy1(wr_ack_copy1),
    .i_far_ack_copy2(wr_ack_copy2),
    .o_ptr_bin      (rd_bin),
    .o_far_ptr_bin  (rd_wr_bin),
    .o_open         (rd_port_open),
    .o_restart      (rd_restart),
    .o_session      (rd_session),
    .o_mismatch     (o_rd_mismatch)
  );

  assign rd_empty   = (rd_bin == rd_wr_bin);
  assign o_rd_valid = rd_port_open && !rd_empty;
  assign o_rd_open  = rd_port_open;
  assign o_rd_data  = mem[rd_bin[ADDR_W-1:0]];
  assign rd_en      = o_rd_valid && i_rd_ready;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

  // verilog_format: off
`ifndef SYNTHESIS
  initial begin
    assert (DEPTH >= 2 && (1 << ADDR_W) == DEPTH)
    else $fatal(1, "oq_cdc_fifo_core: DEPTH must be a power of two");
  end

  // First-edge guard of the read side. The write reset can come from a
  // synchronizer that settles only within the power-up reset, so the write
  // side's checks wait for an edge that samples it low.
  logic wr_reset_seen;
  logic rd_past_valid;

  oq_assert_reset_seen u_wr_reset_seen (
    .i_clk  (i_wr_clk),
    .i_rst_n(i_wr_rst_n),
    .o_seen (wr_reset_seen)
  );

  oq_assert_start u_rd_start (
    .i_clk       (i_rd_clk),
    .o_past_valid(rd_past_valid)
  );

  property p_wr_level;
    @(posedge i_wr_clk) disable iff (!$sampled(wr_reset_seen))
    wr_port_open |-> (wr_level <= PTR_W'(DEPTH));
  endproperty
  a_wr_level :
  assert property (p_wr_level)
  else $error("oq_cdc_fifo_core: write level %0d beyond depth", wr_level);

  property p_no_write_when_full;
    @(posedge i_wr_clk) disable iff (!$sampled(wr_reset_seen))
    wr_en |-> !wr_full && wr_port_open;
  endproperty
  a_no_write_when_full :
  assert property (p_no_write_when_full)
  else $error("oq_cdc_fifo_core: write while full or closed");

  property p_wr_closed_in_reset;
    @(posedge i_wr_clk) disable iff (!$sampled(wr_reset_seen))
    !i_wr_rst_n |-> !o_wr_ready && !o_wr_open;
  endproperty
  a_wr_closed_in_reset :
  assert property (p_wr_closed_in_reset)
  else $error("oq_cdc_fifo_core: write port open during its reset");

  property p_wr_restart_closed;
    @(posedge i_wr_clk) disable iff (!$sampled(wr_reset_seen))
    wr_restart |-> !o_wr_open;
  endproperty
  a_wr_restart_closed :
  assert property (p_wr_restart_closed)
  else $error("oq_cdc_fifo_core: write restart while open");

  property p_flushed_bound;
    @(posedge i_wr_clk) disable iff (!$sampled(wr_reset_seen) || !$sampled(i_wr_rst_n) || !i_wr_rst_n)
    o_wr_restart |-> (o_wr_flushed <= PTR_W'(DEPTH));
  endproperty
  a_flushed_bound :
  assert property (p_flushed_bound)
  else $error("oq_cdc_fifo_core: restart flushed %0d entries", o_wr_flushed);

  property p_rd_level;
    @(posedge i_rd_clk) disable iff (!$sampled(rd_past_valid))
    rd_port_open |-> (PTR_W'(rd_wr_bin - rd_bin) <= PTR_W'(DEPTH));
  endproperty
  a_rd_level :
  assert property (p_rd_level)
  else $error("oq_cdc_fifo_core: read level beyond depth");

  property p_no_read_when_empty;
    @(posedge i_rd_clk) disable iff (!$sampled(rd_past_valid))
    rd_en |-> !rd_empty && rd_port_open;
  endproperty
  a_no_read_when_empty :
  assert property (p_no_read_when_empty)
  else $error("oq_cdc_fifo_core: read while empty or closed");

  property p_rd_closed_in_reset;
    @(posedge i_rd_clk) disable iff (!$sampled(rd_past_valid))
    !i_rd_rst_n |-> !o_rd_valid && !o_rd_open;
  endproperty
  a_rd_closed_in_reset :
  assert property (p_rd_closed_in_reset)
  else $error("oq_cdc_fifo_core: read port open during its reset");

  property p_rd_restart_closed;
    @(posedge i_rd_clk) disable iff (!$sampled(rd_past_valid))
    rd_restart |-> !o_rd_open;
  endproperty
  a_rd_restart_closed :
  assert property (p_rd_restart_closed)
  else $error("oq_cdc_fifo_core: read restart while open");

  property p_rd_session;
    @(posedge i_rd_clk) disable iff (!$sampled(rd_past_valid) || !$sampled(i_rd_rst_n) || !i_rd_rst_n) rd_en |=> rd_session;
  endproperty
  a_rd_session :
  assert property (p_rd_session)
  else $error("oq_cdc_fifo_core: read outside a session");

  property p_rd_hold;
    @(posedge i_rd_clk) disable iff (!$sampled(rd_past_valid) || !$sampled(i_rd_rst_n) || !i_rd_rst_n)
    o_rd_valid && !i_rd_ready |=> !rd_port_open
                                                    || (o_rd_valid && $stable(o_rd_data));
  endproperty
  a_rd_hold :
  assert property (p_rd_hold)
  else $error("oq_cdc_fifo_core: read data changed before it was taken");
`endif
  // verilog_format: on

endmodule

// =============================================================================
// oq_seu_access.sv : counter access port and periphery request path
// =============================================================================

module oq_seu_access
  import oq_pkg::CNT_ADDR_W;
  import oq_seu_pkg::*;
#(
    parameter int N_COLUMNS = oq_pkg::N_SP_COLS
) (
    input logic i_bx_clk,
    input logic i_bx_rst_n,

    // Access port
    input  logic                  i_cnt_req,
    input  logic                  i_cnt_write,
    input  logic [CNT_ADDR_W-1:0] i_cnt_addr,
    input  logic [    HALF_W-1:0] i_cnt_wdata,
    output logic                  o_cnt_ack,
    output logic [    HALF_W-1:0] o_cnt_rdata,

    // bx bank
    output logic                    o_bx_clear,
    output logic                    o_bx_read,
    output logic                    o_bx_read_chip,
    output logic      [INDEX_W-1:0] o_bx_read_index,
    output logic      [ KIND_W-1:0] o_bx_read_kind,
    input  oq_count_t               i_bx_value,
    output logic                    o_bx_mismatch,

    // Periphery bank
    input  logic             i_per_clk,
    input  logic             i_per_rst_n,
    output logic             o_per_req_valid,
    output oq_cnt_request_t  o_per_req,
    input  logic             i_per_req_ready,
    input  logic             i_per_resp_valid,
    input  oq_cnt_response_t i_per_resp,
    output logic             o_per_resp_ready,
    output logic             o_per_mismatch
);

  localparam int REQUEST_W = $bits(oq_cnt_request_t);
  localparam int RESPONSE_W = $bits(oq_cnt_response_t);
  localparam int FIFO_DEPTH = 2;
  localparam int WAIT_W = 3;
  localparam int LOCAL_STAGES = 3;

  // An answer still missing in the seventh cycle after the request becomes 0
  localparam logic [WAIT_W-1:0] WAIT_LAST = WAIT_W'(7);

  // ---------------------------------------------------------------------------
  // Decode
  // ---------------------------------------------------------------------------

  logic               high;
  logic [ KIND_W-1:0] kind;
  logic [INDEX_W-1:0] index;
  logic               chip_wide;
  logic               column_ok;
  logic               bx_counter;
  logic               per_counter;
  logic               bx_read;
  logic               per_read;
  logic               high_read;
  logic               clear_write;
  logic               clear_bx;
  logic               clear_per;
  logic               per_access;

  assign high = i_cnt_addr[0];
  assign kind = i_cnt_addr[KIND_W:1];
  assign index = i_cnt_addr[OFFSET_CHIP_BIT-1:KIND_W+1];
  assign chip_wide = i_cnt_addr[OFFSET_CHIP_BIT];

  assign column_ok = !chip_wide && (int'(index) < N_COLUMNS);
  assign bx_counter  = (column_ok && (int'(kind) < COLUMN_BX_COUNTERS))
                    || (chip_wide && (index == PAGE_BX) && (int'(kind) < BX_COUNTERS))
                    || (chip_wide && (index == PAGE_TOTAL) && (int'(kind) < TOTAL_COUNTERS));
  assign per_counter = (column_ok && (kind inside {COL_LATE_PACKETS, COL_UNMATCHED_PACKETS}))
                    || (chip_wide && (index == PAGE_PER) && (int'(kind) < PER_COUNTERS));

  assign bx_read = !i_cnt_write && !high && bx_counter;
  assign per_read = !i_cnt_write && !high && per_counter;
  assign high_read = !i_cnt_write && high && (bx_counter || per_counter);
  assign clear_write = i_cnt_write && (i_cnt_addr == OFFSET_CLEAR);
  assign clear_bx = clear_write && i_cnt_wdata[CLEAR_BX_BIT];
  assign clear_per = clear_write && i_cnt_wdata[CLEAR_PER_BIT];
  assign per_access = per_read || clear_per;

  // ---------------------------------------------------------------------------
  // Periphery request and response
  // ---------------------------------------------------------------------------

  logic                        request_ready;
  logic                        send;
  logic            [TAG_W-1:0] tag_r;
  oq_cnt_request_t             request;

  assign send = i_cnt_req && per_access && request_ready;
  assign request = '{
          tag: tag_r + TAG_W'(1),
          clear: clear_per,
          chip_wide: chip_wide,
          unmatched: (kind == COL_UNMATCHED_PACKETS),
          index: chip_wide ? INDEX_W'(kind) : index
      };

  logic request_wr_mismatch;
  logic request_rd_mismatch;

  /* verilator lint_off PINCONNECTEMPTY */
  // Closure is seen through ready and open, restarts need no action
  oq_cdc_fifo #(
      .WIDTH(REQUEST_W),
      .DEPTH(FIFO_DEPTH)
  ) u_request_fifo (
      .i_wr_clk     (i_bx_clk),
      .i_wr_rst_n   (i_bx_rst_n),
      .i_wr_valid   (send),
      .i_wr_data    (request),
      .o_wr_ready   (request_ready),
      .o_wr_open    (),
      .o_wr_restart (),
      .o_wr_mismatch(request_wr_mismatch),
      .i_rd_clk     (i_per_clk),
      .i_rd_rst_n   (i_per_rst_n),
      .o_rd_valid   (o_per_req_valid),
      .o_rd_data    (o_per_req),
      .i_rd_ready   (i_per_req_ready),
      .o_rd_open    (),
      .o_rd_mismatch(request_rd_mismatch)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  logic             response_valid;
  oq_cnt_response_t response;
  logic             response_open;
  logic             response_wr_ready;
  logic             response_wr_mismatch;
  logic             response_rd_mismatch;

  /* verilator lint_off PINCONNECTEMPTY */
  oq_cdc_fifo #(
      .WIDTH(RESPONSE_W),
      .DEPTH(FIFO_DEPTH)
  ) u_response_fifo (
      .i_wr_clk     (i_per_clk),
      .i_wr_rst_n   (i_per_rst_n),
      .i_wr_valid   (i_per_resp_valid),
      .i_wr_data    (i_per_resp),
      .o_wr_ready   (response_wr_ready),
      .o_wr_open    (),
      .o_wr_restart (),
      .o_wr_mismatch(response_wr_mismatch),
      .i_rd_clk     (i_bx_clk),
      .i_rd_rst_n   (i_bx_rst_n),
      .o_rd_valid   (response_valid),
      .o_rd_data    (response),
      .i_rd_ready   (1'b1),
      .o_rd_open    (response_open),
      .o_rd_mismatch(response_rd_mismatch)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  assign o_per_resp_ready = response_wr_ready;
  assign o_per_mismatch   = request_rd_mismatch || response_wr_mismatch;

  // ---------------------------------------------------------------------------
  // Answer control
  // ---------------------------------------------------------------------------

  typedef enum logic [1:0] {
    ANSWER_ZERO = 2'd0,
    ANSWER_BX   = 2'd1,
    ANSWER_HIGH = 2'd2
  } answer_e;

  typedef struct packed {
    logic [LOCAL_STAGES-1:0] local_stage;
    answer_e                 local_answer;
    logic                    local_low;
    logic                    pending;
    logic                    pending_low;
    logic [WAIT_W-1:0]       wait_count;
    logic [TAG_W-1:0]        tag;
    logic                    per_done;
    logic                    per_low;
  } control_t;

  control_t               control;
  control_t               control_nxt;
  logic                   control_mismatch;
  logic                   response_match;
  oq_count_t              per_value_r;
  logic      [HALF_W-1:0] latch_r;

  assign response_match = control.pending && response_valid && (response.tag == control.tag);
  assign tag_r          = control.tag;

  always_comb begin
    control_nxt             = control;
    control_nxt.local_stage = {control.local_stage[LOCAL_STAGES-2:0], 1'b0};
    control_nxt.per_done    = 1'b0;

    if (i_cnt_req && !send) begin
      control_nxt.local_stage[0] = 1'b1;
      control_nxt.local_low      = bx_read || per_read;
      control_nxt.local_answer   = bx_read ? ANSWER_BX : high_read ? ANSWER_HIGH : ANSWER_ZERO;
    end

    if (send) begin
      control_nxt.pending     = 1'b1;
      control_nxt.pending_low = per_read;
      control_nxt.wait_count  = WAIT_W'(1);
      control_nxt.tag         = request.tag;
    end else if (control.pending) begin
      control_nxt.wait_count = control.wait_count + WAIT_W'(1);
      if (response_match || !response_open || (control.wait_count == WAIT_LAST)) begin
        control_nxt.pending  = 1'b0;
        control_nxt.per_done = 1'b1;
        control_nxt.per_low  = control.pending_low;
      end
    end
  end

  oq_tmr_reg #(
      .WIDTH       ($bits(control_t)),
      .RESET_VALUE ('0),
      .SELF_CORRECT(1'b1)
  ) u_control (
      .i_clk     (i_bx_clk),
      .i_rst_n   (i_bx_rst_n),
      .i_load    (1'b1),
      .i_d       (control_nxt),
      .o_value   (control),
      .o_mismatch(control_mismatch)
  );

  always_ff @(posedge i_bx_clk) begin
    if (control.pending) begin
      per_value_r <= response_match ? response.value : '0;
    end
  end

  // ---------------------------------------------------------------------------
  // bx bank read and clear
  // ---------------------------------------------------------------------------

  logic               bx_read_r;
  logic               bx_clear;
  logic               bx_clear_mismatch;
  logic               bx_chip_r;
  logic [INDEX_W-1:0] bx_index_r;
  logic [ KIND_W-1:0] bx_kind_r;

  always_ff @(posedge i_bx_clk) begin
    if (!i_bx_rst_n) begin
      bx_read_r <= 1'b0;
    end else begin
      bx_read_r <= i_cnt_req && bx_read;
    end
  end

  // A clear empties every bx counter, so it is voted like the control
  oq_tmr_reg #(
      .WIDTH       (1),
      .RESET_VALUE (1'b0),
      .SELF_CORRECT(1'b1)
  ) u_bx_clear (
      .i_clk     (i_bx_clk),
      .i_rst_n   (i_bx_rst_n),
      .i_load    (1'b1),
      .i_d       (i_cnt_req && clear_bx),
      .o_value   (bx_clear),
      .o_mismatch(bx_clear_mismatch)
  );

  always_ff @(posedge i_bx_clk) begin
    if (i_cnt_req) begin
      bx_chip_r  <= chip_wide;
      bx_index_r <= index;
      bx_kind_r  <= kind;
    end
  end

  assign o_bx_read       = bx_read_r;
  assign o_bx_clear      = bx_clear;
  assign o_bx_read_chip  = bx_chip_r;
  assign o_bx_read_index = bx_index_r;
  assign o_bx_read_kind  = bx_kind_r;

  // ---------------------------------------------------------------------------
  // Acknowledge and high-half latch
  // ---------------------------------------------------------------------------

  logic      local_ack;
  logic      answer_low;
  oq_count_t answer_value;

  assign local_ack = control.local_stage[LOCAL_STAGES-1];

  always_comb begin
    answer_value = '0;
    answer_low   = 1'b0;
    if (control.per_done) begin
      answer_value = per_value_r;
      answer_low   = control.per_low;
    end else if (local_ack) begin
      answer_low = control.local_low;
      if (control.local_answer == ANSWER_BX) begin
        answer_value = i_bx_value;
      end
    end
  end

  always_ff @(posedge i_bx_clk) begin
    if (!i_bx_rst_n) begin
      latch_r <= '0;
    end else if (answer_low) begin
      latch_r <= answer_value[COUNT_W-1:HALF_W];
    end
  end

  assign o_cnt_ack = local_ack || control.per_done;
  assign o_cnt_rdata = (local_ack && (control.local_answer == ANSWER_HIGH)) ? latch_r
                     : answer_value[HALF_W-1:0];

  assign o_bx_mismatch = request_wr_mismatch || response_rd_mismatch || control_mismatch
                       || bx_clear_mismatch;

`ifndef SYNTHESIS
  // First-edge guard
  logic past_valid;

  oq_assert_start u_assert_start (
      .i_clk       (i_bx_clk),
      .o_past_valid(past_valid)
  );

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

  a_one_access :
  assert property (@(posedge i_bx_clk) disable iff (!$sampled(i_bx_rst_n) || !i_bx_rst_n || !$sampled(past_valid))
    i_cnt_req |-> !control.pending && (control.local_stage == '0))
  else $error("oq_seu_access: request before the previous acknowledge");

  a_ack_bound :
  assert property (@(posedge i_bx_clk) disable iff (!$sampled(i_bx_rst_n) || !i_bx_rst_n || !$sampled(past_valid)) i_cnt_req |-> ##[1:8] o_cnt_ack)
  else $error("oq_seu_access: no acknowledge within 8 cycles");

  a_ack_single :
  assert property (@(posedge i_bx_clk) disable iff (!$sampled(i_bx_rst_n) || !i_bx_rst_n || !$sampled(past_valid)) !(local_ack && control.per_done))
  else $error("oq_seu_access: two acknowledges in one cycle");

  a_local_timing :
  assert property (@(posedge i_bx_clk) disable iff (!$sampled(i_bx_rst_n) || !i_bx_rst_n || !$sampled(past_valid))
    i_cnt_req && !send |-> ##3 local_ack)
  else $error("oq_seu_access: local answer not in the third cycle");
`endif

endmodule

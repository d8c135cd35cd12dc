// =============================================================================
// oq_cfg_master.sv : matrix configuration bus master and window
// =============================================================================

module oq_cfg_master
  import oq_pkg::*;
(
    input  logic                                                   i_clk,
    input  logic                                                   i_rst_n,
    input  logic         [ MATRIX_COLUMN_W-1:0]                    i_column,
    input  logic         [MATRIX_STATION_W-1:0]                    i_station,
    input  logic                                                   i_wr_en,
    input  logic                                                   i_rd_en,
    input  logic                                                   i_tp_word,
    /* verilator lint_off UNUSEDSIGNAL */
    // The 2 x 4 super-pixel uses the low half of the word only
    input  oq_reg_data_t                                           i_wdata,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                                                   o_rd_valid,
    output oq_reg_data_t                                           o_rdata,
    output logic         [       N_SP_COLS-1:0]                    o_cfg_we,
    output logic         [       STATION_W-1:0]                    o_cfg_station,
    output logic         [   STATION_CFG_W-1:0]                    o_cfg_data,
    input  logic         [       N_SP_COLS-1:0][STATION_CFG_W-1:0] i_cfg_rdata,
    output logic                                                   o_mismatch
);

  // ---------------------------------------------------------------------------
  // Constants and types
  // ---------------------------------------------------------------------------

  localparam int GROUP_COLS = 8;
  localparam int N_BANKS = N_SP_COLS / GROUP_COLS;
  localparam int WAIT_W = 2;

  // Two readback stages, then one cycle to merge or answer
  localparam logic [WAIT_W-1:0] READBACK_DONE = WAIT_W'(2);

  typedef enum logic [1:0] {
    CFG_IDLE  = 2'd0,
    CFG_FETCH = 2'd1,
    CFG_WRITE = 2'd2
  } cfg_state_e;

  typedef struct packed {
    cfg_state_e        state;
    logic [WAIT_W-1:0] wait_count;
    logic              write;
    logic              tp_word;
  } cfg_t;

  localparam cfg_t CFG_RESET = '{state: CFG_IDLE, default: '0};

  // ---------------------------------------------------------------------------
  // Selection
  // ---------------------------------------------------------------------------

  logic                 selected;
  logic [N_SP_COLS-1:0] column_select;

  assign selected = (int'(i_column) < N_SP_COLS) && (int'(i_station) < N_STATIONS);

  always_comb begin
    for (int c = 0; c < N_SP_COLS; c++) begin
      column_select[c] = selected && (i_column == MATRIX_COLUMN_W'(c));
    end
  end

  assign o_cfg_station = STATION_W'(i_station);

  // ---------------------------------------------------------------------------
  // Readback
  // ---------------------------------------------------------------------------

  // Columns are gathered in banks of eight near the matrix, then across banks,
  // one register stage each, because the bus spans the whole matrix width.
  // Both stages feed the merge of a write, so they are voted.
  logic [      N_BANKS-1:0][STATION_CFG_W-1:0] bank_nxt;
  logic [      N_BANKS-1:0][STATION_CFG_W-1:0] bank_r;
  logic [STATION_CFG_W-1:0]                    readback_nxt;
  logic [STATION_CFG_W-1:0]                    readback_r;
  logic                                        bank_mismatch;
  logic                                        readback_mismatch;

  always_comb begin
    for (int b = 0; b < N_BANKS; b++) begin
      bank_nxt[b] = '0;
      for (int i = 0; i < GROUP_COLS; i++) begin
        bank_nxt[b] = bank_nxt[b] | (i_cfg_rdata[b*GROUP_COLS+i]
                                     & {STATION_CFG_W{column_select[b*GROUP_COLS+i]}});
      end
    end

    readback_nxt = '0;
    for (int b = 0; b < N_BANKS; b++) begin
      readback_nxt = readback_nxt | bank_r[b];
    end
  end

  oq_tmr_reg #(
      .WIDTH       (N_BANKS * STATION_CFG_W),
      .RESET_VALUE ('0),
      .SELF_CORRECT(1'b1)
  ) u_bank (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_load    (1'b1),
      .i_d       (bank_nxt),
      .o_value   (bank_r),
      .o_mismatch(bank_mismatch)
  );

  oq_tmr_reg #(
      .WIDTH       (STATION_CFG_W),
      .RESET_VALUE ('0),
      .SELF_CORRECT(1'b1)
  ) u_readback (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_load    (1'b1),
      .i_d       (readback_nxt),
      .o_value   (readback_r),
      .o_mismatch(readback_mismatch)
  );

  // ---------------------------------------------------------------------------
  // Triplicated state
  // ---------------------------------------------------------------------------

  cfg_t cfg_r;
  cfg_t cfg_nxt;
  logic state_mismatch;

  oq_tmr_reg #(
      .WIDTH       ($bits(cfg_t)),
      .RESET_VALUE (CFG_RESET),
      .SELF_CORRECT(1'b1)
  ) u_state (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_load    (1'b1),
      .i_d       (cfg_nxt),
      .o_value   (cfg_r),
      .o_mismatch(state_mismatch)
  );

  // ---------------------------------------------------------------------------
  // Window access
  // ---------------------------------------------------------------------------

  logic [    SP_PIXELS-1:0] wdata_r;
  logic [    SP_PIXELS-1:0] mask_now;
  logic [    SP_PIXELS-1:0] tp_now;
  logic [STATION_CFG_W-1:0] merged;
  logic                     fetched;

  always_comb begin
    for (int p = 0; p < SP_PIXELS; p++) begin
      mask_now[p] = readback_r[2*p];
      tp_now[p] = readback_r[2*p+1];
      merged[2*p] = cfg_r.tp_word ? mask_now[p] : wdata_r[p];
      merged[2*p+1] = cfg_r.tp_word ? wdata_r[p] : tp_now[p];
    end
  end

  assign fetched = (cfg_r.state == CFG_FETCH) && (cfg_r.wait_count == READBACK_DONE);

  always_comb begin
    cfg_nxt = cfg_r;

    case (cfg_r.state)
      CFG_IDLE: begin
        if (i_wr_en || i_rd_en) begin
          cfg_nxt.state      = CFG_FETCH;
          cfg_nxt.wait_count = '0;
          cfg_nxt.write      = i_wr_en;
          cfg_nxt.tp_word    = i_tp_word;
        end
      end

      CFG_FETCH: begin
        if (!fetched) begin
          cfg_nxt.wait_count = cfg_r.wait_count + WAIT_W'(1);
        end else if (cfg_r.write) begin
          cfg_nxt.state = CFG_WRITE;
        end else begin
          cfg_nxt.state = CFG_IDLE;
        end
      end

      default: begin
        cfg_nxt.state = CFG_IDLE;
      end
    endcase
  end

  // ---------------------------------------------------------------------------
  // Write data in flight
  // ---------------------------------------------------------------------------

  // The word waits here from the request to the merge, and the merged station
  // value until the write. An upset of either would be written into every copy
  // of the station, where the scrubber then keeps it.
  logic write_data_mismatch;
  logic station_data_mismatch;

  oq_tmr_reg #(
      .WIDTH       (SP_PIXELS),
      .RESET_VALUE ('0),
      .SELF_CORRECT(1'b1)
  ) u_write_data (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_load    ((cfg_r.state == CFG_IDLE) && i_wr_en),
      .i_d       (i_wdata[SP_PIXELS-1:0]),
      .o_value   (wdata_r),
      .o_mismatch(write_data_mismatch)
  );

  oq_tmr_reg #(
      .WIDTH       (STATION_CFG_W),
      .RESET_VALUE ('0),
      .SELF_CORRECT(1'b1)
  ) u_station_data (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_load    (fetched && cfg_r.write),
      .i_d       (merged),
      .o_value   (o_cfg_data),
      .o_mismatch(station_data_mismatch)
  );

  assign o_mismatch = state_mismatch || bank_mismatch || readback_mismatch || write_data_mismatch
                    || station_data_mismatch;

  // ---------------------------------------------------------------------------
  // Read answer
  // ---------------------------------------------------------------------------

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_rd_valid <= 1'b0;
      o_rdata    <= '0;
    end else begin
      o_rd_valid <= fetched && !cfg_r.write;
      o_rdata    <= REG_DATA_W'(cfg_r.tp_word ? tp_now : mask_now);
    end
  end

  // A write enable comes only from the voted state, so an upset cannot write
  assign o_cfg_we = (cfg_r.state == CFG_WRITE) ? column_select : '0;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  // First-edge guard
  logic past_valid;

  oq_assert_start u_assert_start (
      .i_clk       (i_clk),
      .o_past_valid(past_valid)
  );

  initial begin
    assert (N_SP_COLS % GROUP_COLS == 0)
    else $fatal(1, "oq_cfg_master: %0d columns do not fill banks of %0d", N_SP_COLS, GROUP_COLS);
  end

  a_request_when_idle :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n) || !i_rst_n || !$sampled(past_valid))
    (i_wr_en || i_rd_en) |-> (cfg_r.state == CFG_IDLE))
  else $error("oq_cfg_master: window access while one is in progress");

  a_one_request :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n) || !i_rst_n || !$sampled(past_valid)) !(i_wr_en && i_rd_en))
  else $error("oq_cfg_master: read and write in one cycle");

  a_one_column :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n) || !i_rst_n || !$sampled(past_valid)) $onehot0(o_cfg_we))
  else $error("oq_cfg_master: more than one column written");

  a_state_legal :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n) || !i_rst_n || !$sampled(past_valid))
    cfg_r.state inside {CFG_IDLE, CFG_FETCH, CFG_WRITE})
  else $error("oq_cfg_master: illegal state");

  a_write_lands :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n) || !i_rst_n || !$sampled(past_valid))
    i_wr_en |-> ##4 (cfg_r.state == CFG_WRITE))
  else $error("oq_cfg_master: write not on the bus four cycles after its request");
`endif

endmodule

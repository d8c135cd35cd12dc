// =============================================================================
// oq_i2c_target.sv : I2C target with 16-bit register access
// =============================================================================

module oq_i2c_target
  import oq_pkg::*;
(
    input  logic               i_clk,
    input  logic               i_rst_n,
    input  logic               i_scl,
    input  logic               i_sda,
    output logic               o_sda_low,
    input  logic         [3:0] i_chip_id,
    output logic               o_wr_en,
    output logic               o_rd_en,
    output oq_reg_addr_t       o_addr,
    output oq_reg_data_t       o_wdata,
    input  logic               i_rd_valid,
    input  oq_reg_data_t       i_rdata,
    output logic               o_mismatch
);

  // ---------------------------------------------------------------------------
  // Constants and types
  // ---------------------------------------------------------------------------

  // A new level must hold for three cycles (75 ns) on SCL, which rejects the
  // 50 ns spikes allowed at fast and fast-mode plus rates. SDA waits one cycle
  // longer, so an SDA change that comes with an SCL fall (zero hold time) is
  // seen after the fall and never as a START or STOP.
  localparam int SCL_FILTER = 3;
  localparam int SDA_FILTER = 4;
  localparam int FILTER_W = 2;
  localparam int BIT_COUNT_W = 4;
  localparam int BYTE_W = 8;
  localparam int SYNC_STAGES = 2;

  typedef enum logic [2:0] {
    ST_IDLE        = 3'd0,
    ST_ADDRESS     = 3'd1,
    ST_ADDRESS_ACK = 3'd2,
    ST_WRITE       = 3'd3,
    ST_WRITE_ACK   = 3'd4,
    ST_READ        = 3'd5,
    ST_READ_ACK    = 3'd6
  } state_e;

  // Position of the next byte inside a transfer
  typedef enum logic [1:0] {
    PH_ADDR_HI = 2'd0,
    PH_ADDR_LO = 2'd1,
    PH_DATA_HI = 2'd2,
    PH_DATA_LO = 2'd3
  } phase_e;

  typedef struct packed {
    state_e                 state;
    phase_e                 phase;
    logic                   read;
    logic [BIT_COUNT_W-1:0] bit_count;
    oq_reg_addr_t           reg_addr;
    logic                   scl;
    logic                   sda;
    logic [FILTER_W-1:0]    scl_count;
    logic [FILTER_W-1:0]    sda_count;
    logic                   sda_low;
    logic                   word_ready;
  } target_t;

  localparam target_t TARGET_RESET = '{
      state: ST_IDLE,
      phase: PH_ADDR_HI,
      scl: 1'b1,
      sda: 1'b1,
      default: '0
  };

  // ---------------------------------------------------------------------------
  // Synchronizers
  // ---------------------------------------------------------------------------

  logic scl_sync;
  logic sda_sync;

  oq_sync #(
      .WIDTH      (2),
      .STAGES     (SYNC_STAGES),
      .RESET_VALUE(2'b11)
  ) u_sync (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_d    ({i_scl, i_sda}),
      .o_value ({scl_sync, sda_sync})
  );

  // ---------------------------------------------------------------------------
  // Triplicated state
  // ---------------------------------------------------------------------------

  target_t target_r;
  target_t target_nxt;

  oq_tmr_reg #(
      .WIDTH       ($bits(target_t)),
      .RESET_VALUE (TARGET_RESET),
      .SELF_CORRECT(1'b1)
  ) u_state (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_load    (1'b1),
      .i_d       (target_nxt),
      .o_value   (target_r),
      .o_mismatch(o_mismatch)
  );

  // ---------------------------------------------------------------------------
  // Data registers
  // ---------------------------------------------------------------------------

  logic         [BYTE_W-1:0] shift_r;
  logic         [BYTE_W-1:0] shift_nxt;
  logic         [BYTE_W-1:0] high_r;
  logic         [BYTE_W-1:0] high_nxt;
  oq_reg_data_t              tx_word_r;
  oq_reg_data_t              tx_word_nxt;
  logic                      acked_r;
  logic                      acked_nxt;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      shift_r   <= '0;
      high_r    <= '0;
      tx_word_r <= '0;
      acked_r   <= 1'b0;
    end else begin
      shift_r   <= shift_nxt;
      high_r    <= high_nxt;
      tx_word_r <= tx_word_nxt;
      acked_r   <= acked_nxt;
    end
  end

  // ---------------------------------------------------------------------------
  // Glitch filters and bus events
  // ---------------------------------------------------------------------------

  logic                scl_nxt;
  logic                sda_nxt;
  logic [FILTER_W-1:0] scl_count_nxt;
  logic [FILTER_W-1:0] sda_count_nxt;
  logic                scl_rise;
  logic                scl_fall;
  logic                start_seen;
  logic                stop_seen;

  // The synchronizer and the filters leave reset at the idle bus level, so an
  // SDA fall sampled by the releasing edge is taken as a START. A release in
  // the middle of a transfer can also look like a START, but the state machine
  // then counts eight whole bits before it can acknowledge anything.
  always_comb begin
    scl_nxt       = target_r.scl;
    scl_count_nxt = '0;
    if (scl_sync != target_r.scl) begin
      if (target_r.scl_count == FILTER_W'(SCL_FILTER - 1)) begin
        scl_nxt = scl_sync;
      end else begin
        scl_count_nxt = target_r.scl_count + FILTER_W'(1);
      end
    end

    sda_nxt       = target_r.sda;
    sda_count_nxt = '0;
    if (sda_sync != target_r.sda) begin
      if (target_r.sda_count == FILTER_W'(SDA_FILTER - 1)) begin
        sda_nxt = sda_sync;
      end else begin
        sda_count_nxt = target_r.sda_count + FILTER_W'(1);
      end
    end
  end

  assign scl_rise   = !target_r.scl && scl_nxt;
  assign scl_fall   = target_r.scl && !scl_nxt;
  assign start_seen = target_r.scl && scl_nxt && target_r.sda && !sda_nxt;
  assign stop_seen  = target_r.scl && scl_nxt && !target_r.sda && sda_nxt;

  // ---------------------------------------------------------------------------
  // Protocol
  // ---------------------------------------------------------------------------

  // A read word is requested one bit time ahead: the first at the address
  // byte, later ones at the SCL rise that samples the acknowledge of the word
  // before. Its answer may come several cycles later, so the first bit of a
  // word goes out once the word is ready, while SCL is still low.

  logic         [       6:0] own_address;
  logic         [BYTE_W-1:0] tx_byte;
  logic         [       2:0] tx_bit;
  oq_reg_addr_t              addr_plus_one;

  assign own_address   = {I2C_ADDR_HIGH, i_chip_id};
  assign tx_byte       = (target_r.phase == PH_DATA_HI) ? tx_word_r[15:8] : tx_word_r[7:0];
  assign tx_bit        = 3'(BYTE_W - 1) - target_r.bit_count[2:0];
  assign addr_plus_one = target_r.reg_addr + oq_reg_addr_t'(1);

  always_comb begin
    target_nxt           = target_r;
    target_nxt.scl       = scl_nxt;
    target_nxt.sda       = sda_nxt;
    target_nxt.scl_count = scl_count_nxt;
    target_nxt.sda_count = sda_count_nxt;

    shift_nxt            = shift_r;
    high_nxt             = high_r;
    tx_word_nxt          = tx_word_r;
    acked_nxt            = acked_r;
    o_wr_en              = 1'b0;
    o_rd_en              = 1'b0;
    o_addr               = target_r.reg_addr;
    o_wdata              = {high_r, shift_r};

    if (i_rd_valid) begin
      tx_word_nxt           = i_rdata;
      target_nxt.word_ready = 1'b1;
    end

    if (start_seen) begin
      target_nxt.state     = ST_ADDRESS;
      target_nxt.bit_count = '0;
    end else if (stop_seen) begin
      target_nxt.state = ST_IDLE;
    end else if (scl_rise) begin
      case (target_r.state)
        ST_ADDRESS, ST_WRITE: begin
          shift_nxt            = {shift_r[BYTE_W-2:0], sda_nxt};
          target_nxt.bit_count = target_r.bit_count + BIT_COUNT_W'(1);
        end
        ST_READ: begin
          target_nxt.bit_count = target_r.bit_count + BIT_COUNT_W'(1);
        end
        ST_READ_ACK: begin
          acked_nxt = !sda_nxt;
          if (!sda_nxt && (target_r.phase == PH_DATA_LO)) begin
            o_rd_en               = 1'b1;
            o_addr                = addr_plus_one;
            target_nxt.word_ready = 1'b0;
          end
        end
        default: ;
      endcase
    end else if (scl_fall) begin
      case (target_r.state)
        ST_ADDRESS: begin
          if (target_r.bit_count == BIT_COUNT_W'(BYTE_W)) begin
            if (shift_r[7:1] == own_address) begin
              target_nxt.state   = ST_ADDRESS_ACK;
              target_nxt.read    = shift_r[0];
              target_nxt.sda_low = 1'b1;
              if (shift_r[0]) begin
                o_rd_en               = 1'b1;
                target_nxt.word_ready = 1'b0;
              end
            end else begin
              target_nxt.state = ST_IDLE;
            end
          end
        end

        ST_ADDRESS_ACK: begin
          target_nxt.bit_count = '0;
          if (target_r.read) begin
            target_nxt.state   = ST_READ;
            target_nxt.phase   = PH_DATA_HI;
            target_nxt.sda_low = target_r.word_ready && !tx_word_r[15];
          end else begin
            target_nxt.state   = ST_WRITE;
            target_nxt.phase   = PH_ADDR_HI;
            target_nxt.sda_low = 1'b0;
          end
        end

        ST_WRITE: begin
          if (target_r.bit_count == BIT_COUNT_W'(BYTE_W)) begin
            target_nxt.state   = ST_WRITE_ACK;
            target_nxt.sda_low = 1'b1;
            case (target_r.phase)
              PH_ADDR_HI: begin
                high_nxt         = shift_r;
                target_nxt.phase = PH_ADDR_LO;
              end
              PH_ADDR_LO: begin
                target_nxt.reg_addr = {high_r, shift_r};
                target_nxt.phase    = PH_DATA_HI;
              end
              PH_DATA_HI: begin
                high_nxt         = shift_r;
                target_nxt.phase = PH_DATA_LO;
              end
              default: begin
                o_wr_en             = 1'b1;
                target_nxt.reg_addr = addr_plus_one;
                target_nxt.phase    = PH_DATA_HI;
              end
            endcase
          end
        end

        ST_WRITE_ACK: begin
          target_nxt.state     = ST_WRITE;
          target_nxt.bit_count = '0;
          target_nxt.sda_low   = 1'b0;
        end

        ST_READ: begin
          if (target_r.bit_count == BIT_COUNT_W'(BYTE_W)) begin
            target_nxt.state   = ST_READ_ACK;
            target_nxt.sda_low = 1'b0;
          end else begin
            target_nxt.sda_low = !tx_byte[tx_bit];
          end
        end

        ST_READ_ACK: begin
          target_nxt.bit_count = '0;
          if (target_r.phase == PH_DATA_LO) begin
            target_nxt.reg_addr = addr_plus_one;
          end
          if (!acked_r) begin
            target_nxt.state = ST_IDLE;
          end else if (target_r.phase == PH_DATA_HI) begin
            target_nxt.state   = ST_READ;
            target_nxt.phase   = PH_DATA_LO;
            target_nxt.sda_low = !tx_word_r[7];
          end else begin
            target_nxt.state   = ST_READ;
            target_nxt.phase   = PH_DATA_HI;
            target_nxt.sda_low = target_r.word_ready && !tx_word_r[15];
          end
        end

        default: ;
      endcase
    end else if ((target_r.state == ST_READ) && (target_r.phase == PH_DATA_HI)
                 && (target_r.bit_count == '0) && !target_r.scl && target_r.word_ready) begin
      // First bit of a word that was answered after the SCL fall
      target_nxt.sda_low = !tx_word_r[15];
    end
  end

  assign o_sda_low = target_r.sda_low;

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

  property p_sda_changes_with_scl_low;
    @(posedge i_clk) disable iff (!$sampled(i_rst_n) || !i_rst_n || !$sampled(past_valid))
      (target_nxt.sda_low != target_r.sda_low) |-> scl_fall || (!target_r.scl && !scl_nxt);
  endproperty
  a_sda_changes_with_scl_low :
  assert property (p_sda_changes_with_scl_low)
  else $error("oq_i2c_target: SDA driver changed away from an SCL fall");

  property p_one_access;
    @(posedge i_clk) disable iff (!$sampled(i_rst_n) || !i_rst_n || !$sampled(past_valid)) !(o_wr_en && o_rd_en);
  endproperty
  a_one_access :
  assert property (p_one_access)
  else $error("oq_i2c_target: read and write in one cycle");

  property p_bit_count_range;
    @(posedge i_clk) disable iff (!$sampled(i_rst_n) || !i_rst_n || !$sampled(past_valid)) target_r.bit_count <= BIT_COUNT_W'(BYTE_W);
  endproperty
  a_bit_count_range :
  assert property (p_bit_count_range)
  else $error("oq_i2c_target: bit count beyond a byte");

  property p_idle_released;
    @(posedge i_clk) disable iff (!$sampled(i_rst_n) || !i_rst_n || !$sampled(past_valid)) (target_r.state == ST_IDLE) |-> !target_r.sda_low;
  endproperty
  a_idle_released :
  assert property (p_idle_released)
  else $error("oq_i2c_target: SDA held low while idle");

  property p_word_in_time;
    @(posedge i_clk) disable iff (!$sampled(i_rst_n) || !i_rst_n || !$sampled(past_valid))
      scl_rise && (target_r.state == ST_READ) && (target_r.phase == PH_DATA_HI)
      && (target_r.bit_count == '0) |-> target_r.word_ready;
  endproperty
  a_word_in_time :
  assert property (p_word_in_time)
  else $error("oq_i2c_target: read word not ready when SCL rose for its first bit");
`endif

endmodule

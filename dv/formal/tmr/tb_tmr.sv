// =============================================================================
// tb_tmr.sv : single upsets in triplicated registers, simulated
// =============================================================================

`timescale 1ns / 1ps

module tb_tmr;

  localparam int WIDTH    = 4;
  localparam int PTR_W    = 4;
  localparam int CYCLES   = 20_000;
  localparam int WATCHDOG = 30_000;

  logic             clk = 1'b0;
  logic             rst_n;
  logic             load;
  logic [WIDTH-1:0] data;
  logic             start;
  logic             stop;
  logic             advance;
  bit               checking = 1'b0;
  int               errors   = 0;
  int               injected = 0;
  int               reported = 0;

  always #5 clk = ~clk;

  // ---------------------------------------------------------------------------
  // Golden and upset twins
  // ---------------------------------------------------------------------------

  logic [WIDTH-1:0] state_golden;
  logic [WIDTH-1:0] state_upset;
  logic             state_golden_mismatch;
  logic             state_upset_mismatch;
  logic [WIDTH-1:0] config_golden;
  logic [WIDTH-1:0] config_upset;
  logic             config_golden_mismatch;
  logic             config_upset_mismatch;

  oq_tmr_reg #(
    .WIDTH       (WIDTH),
    .SELF_CORRECT(1'b1)
  ) u_state_golden (
    .i_clk     (clk),
    .i_rst_n   (rst_n),
    .i_load    (load),
    .i_d       (data),
    .o_value   (state_golden),
    .o_mismatch(state_golden_mismatch)
  );

  oq_tmr_reg #(
    .WIDTH       (WIDTH),
    .SELF_CORRECT(1'b1)
  ) u_state_upset (
    .i_clk     (clk),
    .i_rst_n   (rst_n),
    .i_load    (load),
    .i_d       (data),
    .o_value   (state_upset),
    .o_mismatch(state_upset_mismatch)
  );

  oq_tmr_reg #(
    .WIDTH       (WIDTH),
    .SELF_CORRECT(1'b0)
  ) u_config_golden (
    .i_clk     (clk),
    .i_rst_n   (rst_n),
    .i_load    (load),
    .i_d       (data),
    .o_value   (config_golden),
    .o_mismatch(config_golden_mismatch)
  );

  oq_tmr_reg #(
    .WIDTH       (WIDTH),
    .SELF_CORRECT(1'b0)
  ) u_config_upset (
    .i_clk     (clk),
    .i_rst_n   (rst_n),
    .i_load    (load),
    .i_d       (data),
    .o_value   (config_upset),
    .o_mismatch(config_upset_mismatch)
  );

  logic       fsm_golden_busy;
  logic       fsm_golden_done;
  logic [3:0] fsm_golden_count;
  logic       fsm_golden_mismatch;
  logic       fsm_upset_busy;
  logic       fsm_upset_done;
  logic [3:0] fsm_upset_count;
  logic       fsm_upset_mismatch;

  fv_tmr_sequencer u_fsm_golden (
    .i_clk     (clk),
    .i_rst_n   (rst_n),
    .i_start   (start),
    .i_stop    (stop),
    .o_busy    (fsm_golden_busy),
    .o_done    (fsm_golden_done),
    .o_count   (fsm_golden_count),
    .o_mismatch(fsm_golden_mismatch)
  );

  fv_tmr_sequencer u_fsm_upset (
    .i_clk     (clk),
    .i_rst_n   (rst_n),
    .i_start   (start),
    .i_stop    (stop),
    .o_busy    (fsm_upset_busy),
    .o_done    (fsm_upset_done),
    .o_count   (fsm_upset_count),
    .o_mismatch(fsm_upset_mismatch)
  );

  function automatic logic [PTR_W-1:0] gray_step(logic [PTR_W-1:0] gray);
    logic [PTR_W-1:0] bin;
    bin[PTR_W-1] = gray[PTR_W-1];
    for (int i = PTR_W - 2; i >= 0; i--) begin
      bin[i] = bin[i+1] ^ gray[i];
    end
    bin = bin + PTR_W'(1);
    return bin ^ (bin >> 1);
  endfunction

  logic [PTR_W-1:0] ptr_golden;
  logic [PTR_W-1:0] ptr_golden_copy0;
  logic [PTR_W-1:0] ptr_golden_copy1;
  logic [PTR_W-1:0] ptr_golden_copy2;
  logic [PTR_W-1:0] ptr_golden_far;
  logic             ptr_golden_mismatch;
  logic [PTR_W-1:0] ptr_upset;
  logic [PTR_W-1:0] ptr_upset_copy0;
  logic [PTR_W-1:0] ptr_upset_copy1;
  logic [PTR_W-1:0] ptr_upset_copy2;
  logic [PTR_W-1:0] ptr_upset_far;
  logic             ptr_upset_mismatch;

  oq_tmr_src #(
    .WIDTH(PTR_W)
  ) u_ptr_golden (
    .i_clk     (clk),
    .i_rst_n   (rst_n),
    .i_d       (advance ? gray_step(ptr_golden) : ptr_golden),
    .o_copy0   (ptr_golden_copy0),
    .o_copy1   (ptr_golden_copy1),
    .o_copy2   (ptr_golden_copy2),
    .o_value   (ptr_golden),
    .o_mismatch(ptr_golden_mismatch)
  );

  oq_tmr_sync #(
    .WIDTH(PTR_W)
  ) u_far_golden (
    .i_clk  (clk),
    .i_rst_n(rst_n),
    .i_copy0(ptr_golden_copy0),
    .i_copy1(ptr_golden_copy1),
    .i_copy2(ptr_golden_copy2),
    .o_value (ptr_golden_far)
  );

  oq_tmr_src #(
    .WIDTH(PTR_W)
  ) u_ptr_upset (
    .i_clk     (clk),
    .i_rst_n   (rst_n),
    .i_d       (advance ? gray_step(ptr_upset) : ptr_upset),
    .o_copy0   (ptr_upset_copy0),
    .o_copy1   (ptr_upset_copy1),
    .o_copy2   (ptr_upset_copy2),
    .o_value   (ptr_upset),
    .o_mismatch(ptr_upset_mismatch)
  );

  oq_tmr_sync #(
    .WIDTH(PTR_W)
  ) u_far_upset (
    .i_clk  (clk),
    .i_rst_n(rst_n),
    .i_copy0(ptr_upset_copy0),
    .i_copy1(ptr_upset_copy1),
    .i_copy2(ptr_upset_copy2),
    .o_value (ptr_upset_far)
  );

  // One clock drives both sides of the FIFO twins, as in the proof
  localparam int FIFO_WIDTH  = 2;
  localparam int FIFO_DEPTH  = 4;
  localparam int FIFO_ADDR_W = 2;
  localparam int FIFO_PTR_W  = 3;

  typedef struct packed {
    logic                   wr_ready;
    logic                   wr_open;
    logic                   wr_restart;
    logic [FIFO_PTR_W-1:0]  wr_flushed;
    logic [FIFO_ADDR_W-1:0] wr_flush_addr;
    logic [FIFO_WIDTH-1:0]  wr_peek_data;
    logic                   rd_valid;
    logic [FIFO_WIDTH-1:0]  rd_data;
    logic                   rd_open;
  } fifo_ports_t;

  logic                   wr_rst_n;
  logic                   rd_rst_n;
  logic                   wr_valid;
  logic [FIFO_WIDTH-1:0]  wr_data;
  logic                   rd_ready;
  logic [FIFO_ADDR_W-1:0] peek_addr;
  fifo_ports_t            fifo_golden;
  fifo_ports_t            fifo_upset;
  logic                   fifo_golden_wr_mismatch;
  logic                   fifo_golden_rd_mismatch;
  logic                   fifo_upset_wr_mismatch;
  logic                   fifo_upset_rd_mismatch;

  oq_cdc_fifo_core #(
    .WIDTH(FIFO_WIDTH),
    .DEPTH(FIFO_DEPTH)
  ) u_fifo_golden (
    .i_wr_clk       (clk),
    .i_wr_rst_n     (wr_rst_n),
    .i_wr_valid     (wr_valid),
    .i_wr_data      (wr_data),
    .o_wr_ready     (fifo_golden.wr_ready),
    .o_wr_open      (fifo_golden.wr_open),
    .o_wr_restart   (fifo_golden.wr_restart),
    .o_wr_flushed   (fifo_golden.wr_flushed),
    .o_wr_flush_addr(fifo_golden.wr_flush_addr),
    .i_wr_peek_addr (peek_addr),
    .o_wr_peek_data (fifo_golden.wr_peek_data),
    .o_wr_mismatch  (fifo_golden_wr_mismatch),
    .i_rd_clk       (clk),
    .i_rd_rst_n     (rd_rst_n),
    .o_rd_valid     (fifo_golden.rd_valid),
    .o_rd_data      (fifo_golden.rd_data),
    .i_rd_ready     (rd_ready),
    .o_rd_open      (fifo_golden.rd_open),
    .o_rd_mismatch  (fifo_golden_rd_mismatch)
  );

  oq_cdc_fifo_core #(
    .WIDTH(FIFO_WIDTH),
    .DEPTH(FIFO_DEPTH)
  ) u_fifo_upset (
    .i_wr_clk       (clk),
    .i_wr_rst_n     (wr_rst_n),
    .i_wr_valid     (wr_valid),
    .i_wr_data      (wr_data),
    .o_wr_ready     (fifo_upset.wr_ready),
    .o_wr_open      (fifo_upset.wr_open),
    .o_wr_restart   (fifo_upset.wr_restart),
    .o_wr_flushed   (fifo_upset.wr_flushed),
    .o_wr_flush_addr(fifo_upset.wr_flush_addr),
    .i_wr_peek_addr (peek_addr),
    .o_wr_peek_data (fifo_upset.wr_peek_data),
    .o_wr_mismatch  (fifo_upset_wr_mismatch),
    .i_rd_clk       (clk),
    .i_rd_rst_n     (rd_rst_n),
    .o_rd_valid     (fifo_upset.rd_valid),
    .o_rd_data      (fifo_upset.rd_data),
    .i_rd_ready     (rd_ready),
    .o_rd_open      (fifo_upset.rd_open),
    .o_rd_mismatch  (fifo_upset_rd_mismatch)
  );

  // ---------------------------------------------------------------------------
  // No output change
  // ---------------------------------------------------------------------------

  // The FIFO pointers hold no value before their first restart
  bit fifo_checking = 1'b0;

  always @(posedge clk) begin
    if (checking && fifo_golden.wr_open && fifo_golden.rd_open) fifo_checking <= 1'b1;
  end

  // An array entry holds its start-up value until the golden twin first
  // writes it, and that value differs between the twins in a simulator that
  // starts every variable from a random value. Data read from such an entry,
  // and the flush address of a restart that flushed nothing, are therefore
  // left out of the comparison.
  logic [FIFO_DEPTH-1:0] entry_written = '0;
  fifo_ports_t           fifo_golden_known;
  fifo_ports_t           fifo_upset_known;

  always @(posedge clk) begin
    if (u_fifo_golden.wr_en) entry_written[u_fifo_golden.wr_bin[FIFO_ADDR_W-1:0]] <= 1'b1;
  end

  always_comb begin
    fifo_golden_known = fifo_golden;
    fifo_upset_known  = fifo_upset;
    if (!entry_written[peek_addr]) begin
      fifo_golden_known.wr_peek_data = '0;
      fifo_upset_known.wr_peek_data  = '0;
    end
    if (!entry_written[u_fifo_golden.rd_bin[FIFO_ADDR_W-1:0]]) begin
      fifo_golden_known.rd_data = '0;
      fifo_upset_known.rd_data  = '0;
    end
    if (fifo_golden.wr_flushed == '0) begin
      fifo_golden_known.wr_flush_addr = '0;
      fifo_upset_known.wr_flush_addr  = '0;
    end
  end

  a_fifo :
  assert property (@(posedge clk) disable iff (!fifo_checking)
                   fifo_upset_known === fifo_golden_known)
  else $error("FIFO port changed by an upset: golden %h, upset %h", fifo_golden, fifo_upset);

  a_state :
  assert property (@(posedge clk) disable iff (!checking) state_upset == state_golden)
  else $error("self-correcting register output changed by an upset");

  a_config :
  assert property (@(posedge clk) disable iff (!checking) config_upset == config_golden)
  else $error("configuration register output changed by an upset");

  a_fsm :
  assert property (@(posedge clk) disable iff (!checking)
                   fsm_upset_busy == fsm_golden_busy && fsm_upset_done == fsm_golden_done
                   && fsm_upset_count == fsm_golden_count)
  else $error("state machine output changed by an upset");

  a_ptr :
  assert property (@(posedge clk) disable iff (!checking)
                   ptr_upset == ptr_golden && ptr_upset_far == ptr_golden_far)
  else $error("pointer changed by an upset");

  a_golden_quiet :
  assert property (@(posedge clk) disable iff (!checking)
                   !state_golden_mismatch && !config_golden_mismatch && !fsm_golden_mismatch
                   && !ptr_golden_mismatch)
  else $error("upset reported by a circuit without one");

  always @(posedge clk) begin
    if (checking) begin
      reported += int'(state_upset_mismatch) + int'(fsm_upset_mismatch)
                + int'(ptr_upset_mismatch);
    end
  end

  // ---------------------------------------------------------------------------
  // Stimulus and upsets
  // ---------------------------------------------------------------------------

  // The value changes one bit at least, and a configuration copy is hit only
  // while its twin holds no earlier upset.
  logic [WIDTH-1:0] upset_value;
  logic [5:0]       upset_fsm_value;
  logic [PTR_W-1:0] upset_ptr_value;
  logic [FIFO_PTR_W-1:0] upset_fifo_value;
  logic [5:0]       upset_state_value;

  task automatic inject();
    int target;
    int copy;
    target = int'($urandom_range(5));
    copy   = int'($urandom_range(2));
    @(posedge clk);
    #1;
    case (target)
      0: begin
        upset_value = u_state_upset.copy0_r ^ WIDTH'($urandom_range((1 << WIDTH) - 1, 1));
        case (copy)
          0: force u_state_upset.copy0_r = upset_value;
          1: force u_state_upset.copy1_r = upset_value;
          default: force u_state_upset.copy2_r = upset_value;
        endcase
      end
      1: begin
        if (u_config_upset.copy0_r == u_config_golden.copy0_r
            && u_config_upset.copy1_r == u_config_golden.copy1_r
            && u_config_upset.copy2_r == u_config_golden.copy2_r) begin
          upset_value = u_config_upset.copy0_r ^ WIDTH'($urandom_range((1 << WIDTH) - 1, 1));
          case (copy)
            0: force u_config_upset.copy0_r = upset_value;
            1: force u_config_upset.copy1_r = upset_value;
            default: force u_config_upset.copy2_r = upset_value;
          endcase
        end
      end
      2: begin
        upset_fsm_value = u_fsm_upset.u_state.copy0_r ^ 6'($urandom_range(63, 1));
        case (copy)
          0: force u_fsm_upset.u_state.copy0_r = upset_fsm_value;
          1: force u_fsm_upset.u_state.copy1_r = upset_fsm_value;
          default: force u_fsm_upset.u_state.copy2_r = upset_fsm_value;
        endcase
      end
      4: begin
        upset_fifo_value = u_fifo_upset.u_write.u_ptr.copy0_r
                         ^ FIFO_PTR_W'($urandom_range((1 << FIFO_PTR_W) - 1, 1));
        case (copy)
          0: force u_fifo_upset.u_write.u_ptr.copy0_r = upset_fifo_value;
          1: force u_fifo_upset.u_write.u_ptr.copy1_r = upset_fifo_value;
          default: force u_fifo_upset.u_write.u_ptr.copy2_r = upset_fifo_value;
        endcase
      end
      5: begin
        upset_state_value = u_fifo_upset.u_read.u_state.copy0_r ^ 6'($urandom_range(63, 1));
        case (copy)
          0: force u_fifo_upset.u_read.u_state.copy0_r = upset_state_value;
          1: force u_fifo_upset.u_read.u_state.copy1_r = upset_state_value;
          default: force u_fifo_upset.u_read.u_state.copy2_r = upset_state_value;
        endcase
      end
      default: begin
        upset_ptr_value = u_ptr_upset.copy0_r ^ PTR_W'($urandom_range((1 << PTR_W) - 1, 1));
        case (copy)
          0: force u_ptr_upset.copy0_r = upset_ptr_value;
          1: force u_ptr_upset.copy1_r = upset_ptr_value;
          default: force u_ptr_upset.copy2_r = upset_ptr_value;
        endcase
      end
    endcase
    if (target < 4 && target != 1) injected++;
    @(negedge clk);
    release u_state_upset.copy0_r;
    release u_state_upset.copy1_r;
    release u_state_upset.copy2_r;
    release u_config_upset.copy0_r;
    release u_config_upset.copy1_r;
    release u_config_upset.copy2_r;
    release u_fsm_upset.u_state.copy0_r;
    release u_fsm_upset.u_state.copy1_r;
    release u_fsm_upset.u_state.copy2_r;
    release u_ptr_upset.copy0_r;
    release u_ptr_upset.copy1_r;
    release u_ptr_upset.copy2_r;
    release u_fifo_upset.u_write.u_ptr.copy0_r;
    release u_fifo_upset.u_write.u_ptr.copy1_r;
    release u_fifo_upset.u_write.u_ptr.copy2_r;
    release u_fifo_upset.u_read.u_state.copy0_r;
    release u_fifo_upset.u_read.u_state.copy1_r;
    release u_fifo_upset.u_read.u_state.copy2_r;
    repeat (2) @(posedge clk);
  endtask

  always @(posedge clk) begin
    load    <= ($urandom_range(15) == 0);
    data    <= WIDTH'($urandom);
    start   <= ($urandom_range(3) != 0);
    stop    <= ($urandom_range(7) == 0);
    advance <= ($urandom_range(1) == 0);
    wr_valid  <= ($urandom_range(2) != 0);
    wr_data   <= FIFO_WIDTH'($urandom);
    rd_ready  <= ($urandom_range(2) == 0);
    peek_addr <= FIFO_ADDR_W'($urandom);
  end

  // Occasional resets of either FIFO side
  logic wr_pulse_n;
  logic rd_pulse_n;

  always @(negedge clk) begin
    wr_pulse_n <= ($urandom_range(150) != 0);
    rd_pulse_n <= ($urandom_range(150) != 0);
  end

  assign wr_rst_n = rst_n && wr_pulse_n;
  assign rd_rst_n = rst_n && rd_pulse_n;

  int cycle = 0;

  always @(posedge clk) begin
    cycle++;
    if (cycle > WATCHDOG) begin
      $display("TEST FAILED: watchdog expired");
      $fatal(1, "cycle watchdog");
    end
  end

  initial begin
    rst_n = 1'b0;
    repeat (3) @(posedge clk);
    @(negedge clk);
    rst_n    = 1'b1;
    checking = 1'b1;
    while (cycle < CYCLES) begin
      repeat ($urandom_range(6)) @(posedge clk);
      if ($urandom_range(199) == 0) begin
        @(negedge clk);
        rst_n = 1'b0;
        @(negedge clk);
        rst_n = 1'b1;
      end else begin
        inject();
      end
    end
    $display("upsets injected %0d, reported %0d", injected, reported);
    if (injected < 1000) begin
      errors++;
      $error("only %0d upsets injected", injected);
    end
    if (reported != injected) begin
      errors++;
      $error("%0d upsets reported for %0d injected", reported, injected);
    end
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED: %0d errors", errors);
      $fatal(1, "errors");
    end
    $finish;
  end

endmodule

// =============================================================================
// fv_tmr_sequencer.sv : small state machine on a triplicated register
// =============================================================================

module fv_tmr_sequencer (
  input  logic       i_clk,
  input  logic       i_rst_n,
  input  logic       i_start,
  input  logic       i_stop,
  output logic       o_busy,
  output logic       o_done,
  output logic [3:0] o_count,
  output logic       o_mismatch
);

  typedef enum logic [1:0] {
    IDLE = 2'd0,
    RUN  = 2'd1,
    HOLD = 2'd2
  } state_e;

  typedef struct packed {
    state_e     state;
    logic [3:0] count;
  } sequencer_t;

  sequencer_t current;
  sequencer_t next;

  always_comb begin
    next = current;
    case (current.state)
      IDLE: begin
        if (i_start) begin
          next.state = RUN;
          next.count = '0;
        end
      end
      RUN: begin
        next.count = current.count + 4'd1;
        if (i_stop || current.count == 4'd11) begin
          next.state = HOLD;
        end
      end
      HOLD: begin
        if (!i_start) begin
          next.state = IDLE;
        end
      end
      default: begin
        next.state = IDLE;
      end
    endcase
  end

  oq_tmr_reg #(
    .WIDTH       ($bits(sequencer_t)),
    .RESET_VALUE ('0),
    .SELF_CORRECT(1'b1)
  ) u_state (
    .i_clk     (i_clk),
    .i_rst_n   (i_rst_n),
    .i_load    (1'b1),
    .i_d       (next),
    .o_value   (current),
    .o_mismatch(o_mismatch)
  );

  assign o_busy  = (current.state == RUN);
  assign o_done  = (current.state == HOLD);
  assign o_count = current.count;

endmodule

// =============================================================================
// oq_scrambler.sv : 64-bit parallel x^58 + x^39 + 1 scrambler
// =============================================================================

module oq_scrambler
  import oq_pkg::*;
#(
  localparam int STATE_W = 58
) (
  input  logic [STATE_W-1:0]   i_state,
  input  logic [PAYLOAD_W-1:0] i_payload,
  output logic [PAYLOAD_W-1:0] o_scrambled,
  output logic [STATE_W-1:0]   o_state
);

  // State bit j holds scrambled bit j - 58 counted from the start of this
  // block, so bit 57 is the last bit sent before it.
  function automatic logic [PAYLOAD_W-1:0] scramble(logic [STATE_W-1:0] state,
                                                    logic [PAYLOAD_W-1:0] payload);
    logic [STATE_W+PAYLOAD_W-1:0] line;
    line = {{PAYLOAD_W{1'b0}}, state};
    for (int i = 0; i < PAYLOAD_W; i++) begin
      line[STATE_W+i] = payload[i] ^ line[STATE_W+i-39] ^ line[i];
    end
    return line[STATE_W+:PAYLOAD_W];
  endfunction

  assign o_scrambled = scramble(i_state, i_payload);
  assign o_state     = o_scrambled[PAYLOAD_W-STATE_W+:STATE_W];

endmodule

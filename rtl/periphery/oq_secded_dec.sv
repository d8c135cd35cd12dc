// =============================================================================
// oq_secded_dec.sv : extended Hamming decoder and corrector
// =============================================================================

module oq_secded_dec #(
    parameter int DATA_W = 16,
    localparam int CHECK_W = oq_pkg::secded_check_w(DATA_W),
    localparam int CODE_W = oq_pkg::secded_code_w(DATA_W)
) (
    input  logic [CODE_W-1:0] i_code,
    output logic [DATA_W-1:0] o_data,
    output logic              o_single,
    output logic              o_double
);

  localparam int LAST_POSITION = DATA_W + CHECK_W;

  logic [ DATA_W-1:0] data;
  logic [CHECK_W-1:0] stored_check;
  logic [CHECK_W-1:0] syndrome;
  logic               parity_error;
  logic               syndrome_is_check;
  logic               syndrome_in_range;

  assign data         = i_code[DATA_W-1:0];
  assign stored_check = i_code[DATA_W+:CHECK_W];
  assign parity_error = ^i_code;

  // Syndrome
  always_comb begin
    int data_index;
    syndrome   = stored_check;
    data_index = 0;
    for (int position = 1; position <= LAST_POSITION; position++) begin
      if ((position & (position - 1)) != 0) begin
        for (int bit_index = 0; bit_index < CHECK_W; bit_index++) begin
          if (((position >> bit_index) & 1) == 1) begin
            syndrome[bit_index] = syndrome[bit_index] ^ data[data_index];
          end
        end
        data_index++;
      end
    end
  end

  assign syndrome_is_check = (syndrome & (syndrome - CHECK_W'(1))) == '0;
  assign syndrome_in_range = int'(syndrome) <= LAST_POSITION;

  // Correction
  always_comb begin
    int data_index;
    o_data     = data;
    data_index = 0;
    for (int position = 1; position <= LAST_POSITION; position++) begin
      if ((position & (position - 1)) != 0) begin
        if (parity_error && (int'(syndrome) == position)) begin
          o_data[data_index] = ~data[data_index];
        end
        data_index++;
      end
    end
  end

  // A syndrome past the last position cannot come from one flip
  assign o_single = parity_error && (syndrome_is_check || syndrome_in_range);
  assign o_double = (!parity_error && (syndrome != '0))
                  || (parity_error && !syndrome_is_check && !syndrome_in_range);

endmodule

// =============================================================================
// oq_secded_enc.sv : extended Hamming encoder
// =============================================================================

// Codeword layout is {overall parity, check bits, data}. Data bit i sits at the
// i-th Hamming position that is not a power of two.
module oq_secded_enc #(
    parameter int DATA_W = 16,
    localparam int CHECK_W = oq_pkg::secded_check_w(DATA_W),
    localparam int CODE_W = oq_pkg::secded_code_w(DATA_W)
) (
    input  logic [DATA_W-1:0] i_data,
    output logic [CODE_W-1:0] o_code
);

  localparam int LAST_POSITION = DATA_W + CHECK_W;

  logic [CHECK_W-1:0] check;

  always_comb begin
    int data_index;
    check      = '0;
    data_index = 0;
    for (int position = 1; position <= LAST_POSITION; position++) begin
      if ((position & (position - 1)) != 0) begin
        for (int bit_index = 0; bit_index < CHECK_W; bit_index++) begin
          if (((position >> bit_index) & 1) == 1) begin
            check[bit_index] = check[bit_index] ^ i_data[data_index];
          end
        end
        data_index++;
      end
    end
  end

  assign o_code = {^{check, i_data}, check, i_data};

endmodule

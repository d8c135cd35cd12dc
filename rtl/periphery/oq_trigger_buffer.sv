// =============================================================================
// oq_trigger_buffer.sv : latency buffer in two banks by parity
// =============================================================================

module oq_trigger_buffer #(
    parameter  int WIDTH        = 110,
    parameter  int DEPTH        = 2048,
    parameter  int READ_LATENCY = 2,
    localparam int ADDR_W       = $clog2(DEPTH),
    localparam int BANK_DEPTH   = DEPTH / 2,
    localparam int INDEX_W      = ADDR_W - 1
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_ram_rst_n,

    input logic              i_write,
    input logic [ADDR_W-1:0] i_write_address,
    input logic [ WIDTH-1:0] i_write_data,

    input  logic              i_read,
    input  logic [ADDR_W-1:0] i_read_address,
    output logic [ WIDTH-1:0] o_read_data
);

  // ---------------------------------------------------------------------------
  // Banks
  // ---------------------------------------------------------------------------

  logic [WIDTH-1:0] bank_data[2];

  for (genvar bank = 0; bank < 2; bank++) begin : g_bank
    logic               bank_write;
    logic               bank_read;
    logic [INDEX_W-1:0] bank_index;

    assign bank_write = i_write && (i_write_address[0] == 1'(bank));
    assign bank_read  = i_read && (i_read_address[0] == 1'(bank));
    assign bank_index = bank_write ? i_write_address[ADDR_W-1:1] : i_read_address[ADDR_W-1:1];

    oq_ram_sp #(
        .WIDTH       (WIDTH),
        .DEPTH       (BANK_DEPTH),
        .READ_LATENCY(READ_LATENCY)
    ) u_ram (
        .i_clk  (i_clk),
        .i_rst_n(i_ram_rst_n),
        .i_en   (bank_write || bank_read),
        .i_we   (bank_write),
        .i_addr (bank_index),
        .i_wdata(i_write_data),
        .o_rdata(bank_data[bank])
    );
  end

  // ---------------------------------------------------------------------------
  // Read bank, delayed with the data
  // ---------------------------------------------------------------------------

  logic [READ_LATENCY-1:0] read_bank_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      read_bank_r <= '0;
    end else begin
      read_bank_r <= {read_bank_r[READ_LATENCY-2:0], i_read_address[0]};
    end
  end

  assign o_read_data = bank_data[read_bank_r[READ_LATENCY-1]];

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  initial begin
    assert ((DEPTH & (DEPTH - 1)) == 0 && DEPTH >= 4)
    else $fatal(1, "oq_trigger_buffer: DEPTH must be a power of two of at least 4");
    assert (READ_LATENCY == 2)
    else $fatal(1, "oq_trigger_buffer: the read pipeline is built for a two-cycle read");
  end

  logic past_valid;

  oq_assert_start u_assert_start (
    .i_clk       (i_clk),
    .o_past_valid(past_valid)
  );

  a_banks_apart :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !$sampled(past_valid))
    i_write && i_read |-> i_write_address[0] != i_read_address[0])
  else $error("oq_trigger_buffer: write and read in one bank");
`endif

endmodule

// =============================================================================
// oq_ram_sp.sv : single-port RAM wrapper
// =============================================================================

// Behavioral model. Synthesis maps arrays over 4,096 bits to the PDK's
// single-port macros and keeps smaller ones as flops. A write returns no read
// data. With READ_LATENCY 2 the read data is registered once more, as after a
// macro whose output is retimed into the next cycle.
module oq_ram_sp #(
  parameter int WIDTH        = 32,
  parameter int DEPTH        = 1024,
  parameter int READ_LATENCY = 1,
  localparam int ADDR_W      = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
  input  logic              i_clk,
  input  logic              i_en,
  input  logic              i_we,
  input  logic [ADDR_W-1:0] i_addr,
  input  logic [WIDTH-1:0]  i_wdata,
  output logic [WIDTH-1:0]  o_rdata
);

  logic [WIDTH-1:0] mem[DEPTH];
  logic [WIDTH-1:0] read_r;

  always_ff @(posedge i_clk) begin
    if (i_en && i_we) begin
      mem[i_addr] <= i_wdata;
    end
    if (i_en && !i_we) begin
      read_r <= mem[i_addr];
    end
  end

  if (READ_LATENCY == 2) begin : g_retime
    logic [WIDTH-1:0] retime_r;

    always_ff @(posedge i_clk) begin
      retime_r <= read_r;
    end

    assign o_rdata = retime_r;
  end else begin : g_direct
    assign o_rdata = read_r;
  end

`ifndef SYNTHESIS
  initial begin
    assert (READ_LATENCY == 1 || READ_LATENCY == 2)
    else $fatal(1, "oq_ram_sp: READ_LATENCY must be 1 or 2");
  end

  property p_addr_in_range;
    @(posedge i_clk) i_en |-> (int'(i_addr) < DEPTH);
  endproperty
  a_addr_in_range :
  assert property (p_addr_in_range)
  else $error("oq_ram_sp: address %0d beyond depth %0d", i_addr, DEPTH);
`endif

endmodule

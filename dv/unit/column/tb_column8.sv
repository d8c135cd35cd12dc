// =============================================================================
// tb_column8.sv : column testbench on eight stations
// =============================================================================

module tb_column8;

  tb_column #(.N_STATIONS(8)) u_tb ();

endmodule

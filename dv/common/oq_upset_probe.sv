// =============================================================================
// oq_upset_probe.sv : probes bound into every triplicated register
// =============================================================================

// The probes reach the copies of the register they sit in by an upward name,
// so a test names a register by its instance path and never by a force.
`define OQ_UPSET_PROBE_BODY(HOST)                                                                   \
  string path;                                                                                      \
                                                                                                    \
  initial begin                                                                                     \
    path = $sformatf("%m");                                                                         \
    oq_upset_pkg::register(path, WIDTH, SELF_CORRECT);                                              \
  end                                                                                               \
                                                                                                    \
  always @(oq_upset_pkg::flip_request) begin                                                        \
    if (oq_upset_pkg::target == path) begin                                                         \
      case (oq_upset_pkg::target_copy)                                                              \
        0:       HOST.copy0_r[oq_upset_pkg::target_bit] = ~HOST.copy0_r[oq_upset_pkg::target_bit];   \
        1:       HOST.copy1_r[oq_upset_pkg::target_bit] = ~HOST.copy1_r[oq_upset_pkg::target_bit];   \
        default: HOST.copy2_r[oq_upset_pkg::target_bit] = ~HOST.copy2_r[oq_upset_pkg::target_bit];   \
      endcase                                                                                       \
      oq_upset_pkg::served++;                                                                       \
    end                                                                                             \
  end                                                                                               \
                                                                                                    \
  always @(oq_upset_pkg::read_request) begin                                                        \
    if (oq_upset_pkg::target == path) begin                                                         \
      oq_upset_pkg::read_copy[0] = oq_upset_pkg::oq_copy_t'(HOST.copy0_r);                          \
      oq_upset_pkg::read_copy[1] = oq_upset_pkg::oq_copy_t'(HOST.copy1_r);                          \
      oq_upset_pkg::read_copy[2] = oq_upset_pkg::oq_copy_t'(HOST.copy2_r);                          \
    end                                                                                             \
  end

module oq_upset_probe_reg #(
  parameter int WIDTH        = 1,
  parameter bit SELF_CORRECT = 1'b1
) ();
  `OQ_UPSET_PROBE_BODY(oq_tmr_reg)
endmodule

module oq_upset_probe_src #(
  parameter int WIDTH        = 1,
  parameter bit SELF_CORRECT = 1'b1
) ();
  `OQ_UPSET_PROBE_BODY(oq_tmr_src)
endmodule

`undef OQ_UPSET_PROBE_BODY

bind oq_tmr_reg oq_upset_probe_reg #(
  .WIDTH       (WIDTH),
  .SELF_CORRECT(SELF_CORRECT)
) u_upset_probe ();

bind oq_tmr_src oq_upset_probe_src #(.WIDTH(WIDTH)) u_upset_probe ();

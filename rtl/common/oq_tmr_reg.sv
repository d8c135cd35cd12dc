// =============================================================================
// oq_tmr_reg.sv : triplicated register with voted output
// =============================================================================

// With SELF_CORRECT set, every copy reloads the voted value each cycle, so an
// upset lasts one cycle at most. Configuration copies hold their own value and
// rely on the scrubber, which rewrites them through i_load.
module oq_tmr_reg #(
  parameter int               WIDTH        = 1,
  parameter logic [WIDTH-1:0] RESET_VALUE  = '0,
  parameter bit               SELF_CORRECT = 1'b1
) (
  input  logic             i_clk,
  input  logic             i_rst_n,
  input  logic             i_load,
  input  logic [WIDTH-1:0] i_d,
  output logic [WIDTH-1:0] o_value,
  output logic             o_mismatch
);

  // The copies carry keep attributes so that synthesis cannot merge them
  (* keep = "true", dont_touch = "true" *) logic [WIDTH-1:0] copy0_r;
  (* keep = "true", dont_touch = "true" *) logic [WIDTH-1:0] copy1_r;
  (* keep = "true", dont_touch = "true" *) logic [WIDTH-1:0] copy2_r;

  logic [WIDTH-1:0] copy0_nxt;
  logic [WIDTH-1:0] copy1_nxt;
  logic [WIDTH-1:0] copy2_nxt;

  oq_voter #(
    .WIDTH(WIDTH)
  ) u_voter (
    .i_a       (copy0_r),
    .i_b       (copy1_r),
    .i_c       (copy2_r),
    .o_voted   (o_value),
    .o_mismatch(o_mismatch)
  );

  always_comb begin
    if (i_load) begin
      copy0_nxt = i_d;
      copy1_nxt = i_d;
      copy2_nxt = i_d;
    end else if (SELF_CORRECT) begin
      copy0_nxt = o_value;
      copy1_nxt = o_value;
      copy2_nxt = o_value;
    end else begin
      copy0_nxt = copy0_r;
      copy1_nxt = copy1_r;
      copy2_nxt = copy2_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      copy0_r <= RESET_VALUE;
      copy1_r <= RESET_VALUE;
      copy2_r <= RESET_VALUE;
    end else begin
      copy0_r <= copy0_nxt;
      copy1_r <= copy1_nxt;
      copy2_r <= copy2_nxt;
    end
  end

endmodule

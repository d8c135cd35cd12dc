// =============================================================================
// fv_token_ring.sv : formal harness of the eight-station token ring
// =============================================================================

module fv_token_ring #(
    parameter int N_STATIONS = 8
) (
    input logic                  i_clk,
    input logic                  i_rst_n,
    input logic [N_STATIONS-1:0] i_request
);

  localparam int POS_W = $clog2(N_STATIONS);
  localparam int WAIT_W = $clog2(N_STATIONS) + 1;

  logic [N_STATIONS-1:0] grant;
  logic                  valid;
  logic [     POS_W-1:0] station;
  logic                  mismatch;

  oq_token_ring #(
      .N_STATIONS(N_STATIONS)
  ) dut (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_request (i_request),
      .o_grant   (grant),
      .o_valid   (valid),
      .o_station (station),
      .o_mismatch(mismatch)
  );

  // ---------------------------------------------------------------------------
  // Reset in the first cycle
  // ---------------------------------------------------------------------------

  // Formal harness only: the first-cycle flag relies on its initial value
  logic first_r = 1'b1;

  always_ff @(posedge i_clk) begin
    first_r <= 1'b0;
  end

  always_comb begin
    if (first_r) begin
      assume (!i_rst_n);
    end
  end

  // ---------------------------------------------------------------------------
  // Crossings each station has requested without a grant
  // ---------------------------------------------------------------------------

  logic [N_STATIONS-1:0][WAIT_W-1:0] waited_r;

  always_ff @(posedge i_clk) begin
    for (int s = 0; s < N_STATIONS; s++) begin
      if (!i_rst_n || !i_request[s] || grant[s]) begin
        waited_r[s] <= '0;
      end else begin
        waited_r[s] <= waited_r[s] + WAIT_W'(1);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------

  always_comb begin
    if (!first_r && i_rst_n) begin
      assert ((i_request == '0) || ($countones(grant) == 1));
      assert ((i_request != '0) || (grant == '0));
      assert ((grant & ~i_request) == '0);
      assert (valid == (i_request != '0));
      assert (!mismatch);
    end
  end

  // A station that keeps requesting is granted within N_STATIONS crossings
  always_comb begin
    if (!first_r) begin
      for (int s = 0; s < N_STATIONS; s++) begin
        assert (waited_r[s] < WAIT_W'(N_STATIONS));
      end
    end
  end

endmodule

// =============================================================================
// oq_token_ring.sv : two-stage column token ring
// =============================================================================

module oq_token_ring #(
    parameter  int N_STATIONS = oq_pkg::N_STATIONS,
    localparam int GROUP_SIZE = oq_pkg::GROUP_SIZE,
    localparam int N_GROUPS   = N_STATIONS / GROUP_SIZE,
    localparam int POS_W      = $clog2(N_STATIONS),
    localparam int OFFSET_W   = $clog2(GROUP_SIZE),
    localparam int GROUP_W    = (N_GROUPS > 1) ? $clog2(N_GROUPS) : 1
) (
    input  logic                  i_clk,
    input  logic                  i_rst_n,
    input  logic [N_STATIONS-1:0] i_request,
    output logic [N_STATIONS-1:0] o_grant,
    output logic                  o_valid,
    output logic [     POS_W-1:0] o_station,
    output logic                  o_mismatch
);

  // ---------------------------------------------------------------------------
  // Token position
  // ---------------------------------------------------------------------------

  // The position names the station that has first claim in this cycle. After a
  // grant it moves to the station after the one granted.
  logic [POS_W-1:0]    token;
  logic [POS_W-1:0]    token_nxt;
  logic [GROUP_W-1:0]  token_group;
  logic [OFFSET_W-1:0] token_offset;

  oq_tmr_reg #(
      .WIDTH       (POS_W),
      .RESET_VALUE ('0),
      .SELF_CORRECT(1'b1)
  ) u_token (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_load    (1'b1),
      .i_d       (token_nxt),
      .o_value   (token),
      .o_mismatch(o_mismatch)
  );

  if (N_GROUPS > 1) begin : g_groups
    assign token_group = GROUP_W'(token[POS_W-1:OFFSET_W]);
  end else begin : g_one_group
    assign token_group = '0;
  end
  assign token_offset = token[OFFSET_W-1:0];

  // ---------------------------------------------------------------------------
  // Station stage
  // ---------------------------------------------------------------------------

  logic [  N_GROUPS-1:0]               group_request;
  logic [  N_GROUPS-1:0][OFFSET_W-1:0] group_first;
  logic [GROUP_SIZE-1:0]               token_requests;
  logic [GROUP_SIZE-1:0]               upper_requests;
  logic [  OFFSET_W-1:0]               upper_first;
  logic                                stay;

  always_comb begin
    for (int g = 0; g < N_GROUPS; g++) begin
      group_request[g] = |i_request[g*GROUP_SIZE+:GROUP_SIZE];
      group_first[g]   = '0;
      for (int o = GROUP_SIZE - 1; o >= 0; o--) begin
        if (i_request[g*GROUP_SIZE+o]) begin
          group_first[g] = OFFSET_W'(o);
        end
      end
    end
  end

  always_comb begin
    token_requests = '0;
    for (int g = 0; g < N_GROUPS; g++) begin
      if (token_group == GROUP_W'(g)) begin
        token_requests = i_request[g*GROUP_SIZE+:GROUP_SIZE];
      end
    end

    upper_requests = token_requests & ({GROUP_SIZE{1'b1}} << token_offset);
    upper_first    = '0;
    for (int o = GROUP_SIZE - 1; o >= 0; o--) begin
      if (upper_requests[o]) begin
        upper_first = OFFSET_W'(o);
      end
    end
  end

  assign stay = |upper_requests;

  // ---------------------------------------------------------------------------
  // Group stage
  // ---------------------------------------------------------------------------

  // Idle groups are skipped in the same cycle. The groups after the token's
  // group are searched first, then the groups from zero, which ends with the
  // token's own group below its offset.
  logic [N_GROUPS-1:0] later_groups;
  logic [ GROUP_W-1:0] next_group;
  logic [ GROUP_W-1:0] grant_group;
  logic [OFFSET_W-1:0] grant_offset;

  always_comb begin
    for (int g = 0; g < N_GROUPS; g++) begin
      later_groups[g] = group_request[g] && (GROUP_W'(g) > token_group);
    end

    next_group = '0;
    for (int g = N_GROUPS - 1; g >= 0; g--) begin
      if (group_request[g]) begin
        next_group = GROUP_W'(g);
      end
    end
    if (|later_groups) begin
      for (int g = N_GROUPS - 1; g >= 0; g--) begin
        if (later_groups[g]) begin
          next_group = GROUP_W'(g);
        end
      end
    end
  end

  always_comb begin
    grant_group  = next_group;
    grant_offset = '0;
    for (int g = 0; g < N_GROUPS; g++) begin
      if (next_group == GROUP_W'(g)) begin
        grant_offset = group_first[g];
      end
    end
    if (stay) begin
      grant_group  = token_group;
      grant_offset = upper_first;
    end
  end

  // ---------------------------------------------------------------------------
  // Grant
  // ---------------------------------------------------------------------------

  assign o_valid   = |group_request;
  assign o_station = POS_W'({grant_group, grant_offset});

  always_comb begin
    for (int s = 0; s < N_STATIONS; s++) begin
      o_grant[s] = o_valid && (o_station == POS_W'(s));
    end
  end

  always_comb begin
    token_nxt = token;
    if (o_valid) begin
      token_nxt = (o_station == POS_W'(N_STATIONS - 1)) ? '0 : o_station + POS_W'(1);
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  // First-edge guard
  logic past_valid;

  oq_assert_start u_assert_start (
      .i_clk       (i_clk),
      .o_past_valid(past_valid)
  );

  initial begin
    assert (N_STATIONS % GROUP_SIZE == 0 && N_STATIONS >= GROUP_SIZE)
    else $fatal(1, "oq_token_ring: N_STATIONS must be a multiple of %0d", GROUP_SIZE);
  end

  a_one_grant :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n) || !i_rst_n || !$sampled(past_valid)) (|i_request) |-> $onehot(o_grant))
  else $error("oq_token_ring: %0d grants with requests %h", $countones(o_grant), i_request);

  a_no_idle_grant :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n) || !i_rst_n || !$sampled(past_valid)) !(|i_request) |-> (o_grant == '0))
  else $error("oq_token_ring: grant without request");

  a_grant_requested :
  assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n) || !i_rst_n || !$sampled(past_valid)) (o_grant & ~i_request) == '0)
  else $error("oq_token_ring: grant to an idle station");

  for (genvar s = 0; s < N_STATIONS; s++) begin : g_service
    a_service :
    assert property (@(posedge i_clk) disable iff (!$sampled(i_rst_n) || !i_rst_n || !$sampled(past_valid))
      (i_request[s] && !o_grant[s]) [* N_STATIONS - 1] |=> (o_grant[s] || !i_request[s]))
    else $error("oq_token_ring: station %0d waited %0d crossings", s, N_STATIONS);
  end
`endif

endmodule

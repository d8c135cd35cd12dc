// =============================================================================
// column_sva.sv : token and service properties as concurrent assertions
// =============================================================================

// The properties of the column proof, written again for the simulator. The
// testbench connects it to the requests and grants inside the column.
module column_sva #(
    parameter int N_STATIONS = 8,
    parameter int STATION_W  = 8
) (
    input logic                  i_clk,
    input logic                  i_rst_n,
    input logic [N_STATIONS-1:0] i_request,
    input logic [N_STATIONS-1:0] i_grant,
    input logic                  i_bus_valid,
    input logic [ STATION_W-1:0] i_bus_station
);

  localparam int WAIT_W = $clog2(N_STATIONS) + 1;

  // Crossings each station has requested without a grant
  logic [N_STATIONS-1:0][WAIT_W-1:0] waited_r;

  always_ff @(posedge i_clk) begin
    for (int s = 0; s < N_STATIONS; s++) begin
      if (!i_rst_n || !i_request[s] || i_grant[s]) begin
        waited_r[s] <= '0;
      end else begin
        waited_r[s] <= waited_r[s] + WAIT_W'(1);
      end
    end
  end

  a_one_token :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (|i_request) |-> $onehot(i_grant))
  else $error("column_sva: %0d grants with requests %h", $countones(i_grant), i_request);

  a_no_idle_grant :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(|i_request) |-> (i_grant == '0))
  else $error("column_sva: grant %h without a request", i_grant);

  a_grant_requested :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (i_grant & ~i_request) == '0)
  else $error("column_sva: grant %h outside requests %h", i_grant, i_request);

  a_bus_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_bus_valid == (|i_request))
  else $error("column_sva: bus valid %b with requests %h", i_bus_valid, i_request);

  a_bus_station :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_bus_valid |-> (int'(i_bus_station) < N_STATIONS) && i_grant[i_bus_station])
  else $error("column_sva: bus station %0d is not the granted one", i_bus_station);

  for (genvar s = 0; s < N_STATIONS; s++) begin : g_service
    a_service :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) waited_r[s] < WAIT_W'(N_STATIONS))
    else $error("column_sva: station %0d not served within %0d crossings", s, N_STATIONS);
  end

endmodule

// Signals that cross between the bus and tile-control reset domains must only
// change right after a clk_i edge, even when a reset asserts between edges.
module xdomain_edge_check #(
  parameter int unsigned Width = 1
) (
  input logic             clk_i,
  input logic [Width-1:0] sig_i
);

  timeunit 1ns;
  timeprecision 1ps;

  realtime last_edge = -1.0;
  bit      seen_edge = 1'b0;

  always @(posedge clk_i) begin
    last_edge = $realtime;
    seen_edge = 1'b1;
  end

  always @(sig_i) begin
    if (seen_edge && $realtime != last_edge) begin
      cpn_model_pkg::check_fail($sformatf("%m: crossing signal changed at %0t, away from the clock edge at %0t",
                                          $realtime, last_edge));
    end
  end

endmodule

bind cpn_tile_ctl xdomain_edge_check #(
  .Width(3)
) u_xdomain_in (
  .clk_i(clk_i),
  .sig_i({test_req_i, capture_req_i, scan_active_i})
);

bind cpn_core_slice xdomain_edge_check #(
  .Width(5)
) u_xdomain_in (
  .clk_i(clk_i),
  .sig_i({grant_i, refuse_i, scan_allow_i, capture_done_i, capture_err_i})
);

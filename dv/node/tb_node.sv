module tb_node;

  timeunit 1ns;
  timeprecision 1ps;

  import cpn_pkg::*;

  localparam int unsigned Benches = 3;
  localparam real HalfPeriod = 1.25;

  logic clk;
  logic [Benches-1:0] done;
  logic [Benches-1:0] failed;
  string test_name;
  longint unsigned max_cycles;
  longint unsigned cycles;

  initial clk = 1'b0;
  always #(HalfPeriod) clk = ~clk;

  // first, second and last node, so the verdict is both written and compared
  node_bench #(
    .NodeId(0)
  ) u_first (
    .clk_i   (clk),
    .done_o  (done[0]),
    .failed_o(failed[0])
  );

  node_bench #(
    .NodeId(1)
  ) u_second (
    .clk_i   (clk),
    .done_o  (done[1]),
    .failed_o(failed[1])
  );

  node_bench #(
    .NodeId(MaxCores - 1)
  ) u_last (
    .clk_i   (clk),
    .done_o  (done[2]),
    .failed_o(failed[2])
  );

  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "basic";
    if (!$value$plusargs("max_cycles=%d", max_cycles)) max_cycles = 3000000;
    cycles = 0;
    while (done !== '1 && cycles < max_cycles) begin
      @(posedge clk);
      cycles++;
    end
    if (done !== '1) begin
      $display("TEST %s FAIL watchdog: not finished after %0d cycles", test_name, max_cycles);
      $error("watchdog");
    end else if (failed[0]) begin
      $display("TEST %s FAIL node 0: %s", test_name, u_first.first_error);
      $error("test failed");
    end else if (failed[1]) begin
      $display("TEST %s FAIL node 1: %s", test_name, u_second.first_error);
      $error("test failed");
    end else if (failed[2]) begin
      $display("TEST %s FAIL node %0d: %s", test_name, MaxCores - 1, u_last.first_error);
      $error("test failed");
    end else begin
      $display("TEST %s PASS (%0d cycles)", test_name, cycles);
    end
    $finish;
  end

endmodule

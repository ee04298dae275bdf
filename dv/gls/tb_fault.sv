// The testbench's own fault helper forces a beat inside the RTL hierarchy,
// which the netlist does not have. A test that asks for that fault fails
// here instead of passing without it.
module tb_fault
  import cpn_tb_pkg::*;
#(
  parameter int unsigned NumCores = 2
) (
  input logic clk_i
);

  always @(posedge clk_i) begin
    if (fault_verdict_force) begin
      $error("the verdict fault reaches into the RTL and cannot run on the netlist");
    end
  end

endmodule

module tb_fault
  import cpn_tb_pkg::*;
#(
  parameter int unsigned NumCores = 2
) (
  input logic clk_i
);

  // The beat from node 0 to node 1 (the output of slice 0) is forced to carry the apply verdict. Its encoding is
  // learnt from the name of the value that node 1 sees on an applying header.
  if (NumCores >= 2) begin : g_verdict
    logic [7:0] apply_value;

    function automatic bit names_apply(string name);
      string lower;
      lower = name.tolower();
      for (int i = 0; i + 5 <= lower.len(); i++) begin
        if (lower.substr(i, i + 4) == "apply") return 1'b1;
      end
      return 1'b0;
    endfunction

    always @(posedge clk_i) begin
      if (!verdict_apply_known && tb_top.u_dut.g_core[1].u_slice.up_valid_i &&
          names_apply(tb_top.u_dut.g_core[1].u_slice.up_beat_i.tag.verdict.name())) begin
        apply_value = 8'(tb_top.u_dut.g_core[1].u_slice.up_beat_i.tag.verdict);
        verdict_apply_known = 1'b1;
      end
    end

    always @(fault_verdict_force) begin
      if (fault_verdict_force) begin
        force tb_top.u_dut.g_core[0].u_slice.dn_beat_o.tag.verdict =
            type(tb_top.u_dut.g_core[1].u_slice.up_beat_i.tag.verdict)'(apply_value);
      end else begin
        release tb_top.u_dut.g_core[0].u_slice.dn_beat_o.tag.verdict;
      end
    end
  end

endmodule

module cpn_phase_shifter
  import cpn_pkg::*;
(
    input  logic [    RingW-1:0] ring_i,
    output logic [NumChains-1:0] chains_o
);

  for (genvar i = 0; i < NumChains; i++) begin : g_chain
    assign chains_o[i] = ring_i[cpn_ring_table_pkg::PhaseTap[i][0]] ^
        ring_i[cpn_ring_table_pkg::PhaseTap[i][1]] ^ ring_i[cpn_ring_table_pkg::PhaseTap[i][2]];
  end

  initial begin
    assert (cpn_ring_table_pkg::RingW == RingW && cpn_ring_table_pkg::NumTapChains == NumChains)
    else $fatal(1, "ring table does not match the package geometry");
  end

endmodule

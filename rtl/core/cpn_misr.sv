`include "cpn_assert.svh"

module cpn_misr
  import cpn_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic                clear_i,
    input logic                update_i,
    input logic [CompactW-1:0] data_i,

    output logic [MisrW-1:0] signature_o
);

  localparam int unsigned Spacing = MisrW / CompactW;

  logic [MisrW-1:0] misr_q;
  logic [MisrW-1:0] spread;
  logic [MisrW-1:0] misr_next;

  // input bit k enters at position 8k
  always_comb begin
    spread = '0;
    for (int unsigned k = 0; k < CompactW; k++) begin
      spread[Spacing*k] = data_i[k];
    end
  end

  assign misr_next = {misr_q[MisrW-2:0], 1'b0} ^ (misr_q[MisrW-1] ? MisrFeedback : '0) ^ spread;

  // a clear in the same cycle as an update wins
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      misr_q <= '0;
    end else if (clear_i) begin
      misr_q <= '0;
    end else if (update_i) begin
      misr_q <= misr_next;
    end
  end

  assign signature_o = misr_q;

  `CPN_ASSERT_KNOWN(MisrKnown, misr_q, clk_i, rst_ni)
  `CPN_ASSERT(MisrNoClearWithUpdate, !(clear_i && update_i), clk_i, rst_ni)

  initial begin
    assert (Spacing * CompactW == MisrW)
    else $fatal(1, "compactor outputs must spread evenly over the MISR");
  end

endmodule

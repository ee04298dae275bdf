`include "cpn_assert.svh"

module cpn_decomp
  import cpn_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic                   step_i,
    input logic                   clear_i,
    input logic [NumChannels-1:0] channels_i,
    input logic                   load_i,
    input logic [      RingW-1:0] seed_i,

    output logic [NumChains-1:0] chains_o
);

  logic [    RingW-1:0] ring_q;
  logic [    RingW-1:0] ring_start;
  logic [    RingW-1:0] ring_next;
  logic [    RingW-1:0] ring_d;
  logic [NumChains-1:0] chains_d;
  logic [NumChains-1:0] chains_q;

  // ring step with injection
  always_comb begin
    ring_start = clear_i ? '0 : ring_q;
    ring_next  = {ring_start[RingW-2:0], 1'b0};
    if (ring_start[RingW-1]) begin
      ring_next = ring_next ^ cpn_ring_table_pkg::FeedbackMask;
    end
    for (int unsigned k = 0; k < NumChannels; k++) begin
      ring_next[cpn_ring_table_pkg::InjectPos[k]] ^= channels_i[k];
    end
  end

  always_comb begin
    if (load_i) begin
      ring_d = seed_i;
    end else if (step_i) begin
      ring_d = ring_next;
    end else begin
      ring_d = ring_q;
    end
  end

  // The chain inputs always follow the ring, so they need no load enable.
  // They only matter in the cycle after a shift word's step.
  cpn_phase_shifter u_phase_shifter (
      .ring_i  (ring_d),
      .chains_o(chains_d)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ring_q   <= '0;
      chains_q <= '0;
    end else begin
      ring_q   <= ring_d;
      chains_q <= chains_d;
    end
  end

  assign chains_o = chains_q;

  `CPN_ASSERT_KNOWN(DecompRingKnown, ring_q, clk_i, rst_ni)
  `CPN_ASSERT(DecompNoLoadWithStep, !(load_i && step_i), clk_i, rst_ni)

  initial begin
    assert (cpn_ring_table_pkg::NumInject == NumChannels)
    else $fatal(1, "ring table injector count does not match the channel count");
  end

endmodule

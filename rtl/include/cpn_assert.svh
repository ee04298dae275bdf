`ifndef CPN_ASSERT_SVH
`define CPN_ASSERT_SVH

// Concurrent checks are left out of synthesis and of the elaboration check.
`ifndef SYNTHESIS
`define CPN_ASSERT(name, prop, clk, rst_n) \
  name: assert property (@(posedge clk) disable iff ((rst_n) !== 1'b1) (prop)) \
    else $error("%m: %s failed", `"name`");

`define CPN_ASSUME(name, prop, clk, rst_n) \
  name: assume property (@(posedge clk) disable iff ((rst_n) !== 1'b1) (prop));

`define CPN_COVER(name, prop, clk, rst_n) \
  name: cover property (@(posedge clk) disable iff ((rst_n) !== 1'b1) (prop));

`define CPN_ASSERT_KNOWN(name, sig, clk, rst_n) \
  `CPN_ASSERT(name, !$isunknown(sig), clk, rst_n)
`else
`define CPN_ASSERT(name, prop, clk, rst_n)
`define CPN_ASSUME(name, prop, clk, rst_n)
`define CPN_COVER(name, prop, clk, rst_n)
`define CPN_ASSERT_KNOWN(name, sig, clk, rst_n)
`endif

`endif

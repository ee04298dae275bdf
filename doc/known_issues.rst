Known issues
============

Each item names a failing test, a missed target or a feature not yet built, with its reason. An item for a test starts with the test name as literal text (for example ``top_smoke_c2``), and the regression runner reports that test's failure here rather than as a new failure.

Failing tests
-------------

* ``top_reset_bus_c2``: the test still expects ``in_ready_o``, ``out_valid_o``,
  scan enable and shift to drop at the moment ``rst_ni`` falls and the first
  APB access after the reset to be served. The specification now lets the bus
  domain take its reset on the second or third clock edge and lets a transfer
  in the first cycles after the reset end with PSLVERR, so the test must be
  brought in line. It also reports an APB read started during the reset whose
  PREADY never came, which is not yet explained.
* ``top_reset_bus_capture_c2``: as ``top_reset_bus_c2``, with the reset inside
  a capture window. The capture-request check of the core slice fires in the
  edges before the reset takes effect.
* ``top_reset_apb_c2``: expects the first write after the power-up reset to be
  served, where the specification allows PSLVERR in the first cycles.
* ``top_reset_tile_ctl_c2``: expects the tile requests to drop at the moment
  ``tile_ctl_rst_ni`` falls, where the specification allows up to three clock
  edges.

Features not yet complete
-------------------------

* LBIST, the ownership arbiter and the diagnosis log are built in the core
  slice, but their register windows are not built yet, so the top level ties
  their inputs off and no top-level test reaches them.

Weaknesses found by the protocol models
---------------------------------------

The epoch model (see the protocol models section) passes only under rules
that the design does not have yet. These are open:

* A replacement CONFIG that is lost (bad CRC, or a header error followed by
  SYNC) leaves the earlier pending layout in force, so the next DATA packet is
  shifted under a layout the source meant to replace.
* Two rejected CONFIG packets in a row can bring a source that alternates
  epochs back to the active epoch, and its DATA is then shifted under the old
  layout. The same happens when a CONFIG with the active epoch is rejected.
* A register launch must be refused when its epoch equals the active epoch,
  and the ingress's copy of the pending state must follow exactly the nodes'
  rules, frame-length mismatch included.

Known issues
============

Each item names a failing test, a missed target or a feature not yet built, with its reason. An item for a test starts with the test name as literal text (for example ``top_NAME_c2``), and the regression runner reports that test's failure here rather than as a new failure.

Failing tests
-------------

No test of the regression list fails at present.

Features not yet complete
-------------------------

* The protocol models (``make model``) run outside CI. The layout flow,
  equivalence checks and gate-level simulation are not built.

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
* The ingress's copy of the pending and active sets, which decides the
  refusal of a register launch, follows the nodes' rules as built, so it
  shares the two weaknesses above.

Cover points
------------

The loss events of the epoch protocol, a rejected CONFIG or a SYNC after a
header error retiring the layout sets, have no register or port in the
specification yet. Their cover points are written against an input of the
cover module that is tied low, and are counted as not hit until that input is
connected to the flag that shows the retired set:

* ``LossRejectRetiresSets``: not yet hooked, no observable flag for a set
  retired by a rejected CONFIG packet.
* ``LossResyncRetiresSets``: not yet hooked, no observable flag for a set
  retired by a SYNC after a header error.

These cover points are not hit by any test of the coverage list, so the
stimulus they name is not yet tested:

* ``StaleActiveLength``: no test sends a DATA packet with the active epoch,
  no layout pending and another frame length.
* ``cg_reset_tile.reset_state.bus_x_drain``: no bus reset while a tile waits
  for its drain acknowledge.
* ``cg_reset_tile.reset_state.tile_ctl_x_drain``: no tile-control reset while
  a tile waits for its drain acknowledge.
* ``cg_reset_tile.cp_state.drain``: no reset of either domain while a tile
  waits for its drain acknowledge.
* ``cg_reset_tile.reset_state.bus_x_isolate``: no bus reset while a tile waits
  for its isolation acknowledge.
* ``cg_reset_tile.reset_state.tile_ctl_x_isolate``: no tile-control reset
  while a tile waits for its isolation acknowledge.
* ``cg_reset_tile.cp_state.isolate``: no reset of either domain while a tile
  waits for its isolation acknowledge.
* ``cg_reset_tile.reset_state.bus_x_tile_reset``: no bus reset during a tile
  reset handshake.
* ``cg_reset_tile.reset_state.tile_ctl_x_tile_reset``: no tile-control reset
  during a tile reset handshake.
* ``cg_reset_tile.cp_state.tile_reset``: no reset of either domain during a
  tile reset handshake.
* ``cg_reset_tile.reset_state.bus_x_release_isolation``: no bus reset while
  the isolation is released (a tile-control reset there is tested).
* ``cg_reset_tile.reset_state.bus_x_release_drain``: no bus reset while the
  drain is released after a test.
* ``cg_reset_tile.reset_state.tile_ctl_x_release_drain``: no tile-control
  reset while the drain is released after a test.
* ``cg_reset_tile.cp_state.release_drain``: no reset of either domain while
  the drain is released after a test.

Mutants
-------

The mutant table holds deliberate test bugs, each applied to a copy of the
RTL. These rows are open:

* ``M014`` (waived): the sequencer may owe one more response word than its
  buffer holds. The node stops offering shift words while eight are
  unanswered, which equals the sequencer's own limit, so the extra credit can
  never be used with the node in front of it, and no bench drives the
  sequencer without the node. An EQY run at the sequencer alone fails at
  ``word_ready_o``, as it must with free inputs, and no proof over the node
  and the core slice together has been made.
* ``M029`` (waived): the reset value of the staged append flag becomes one.
  The flag is loaded by every LAUNCH write in the same edge that starts the
  launch, and the launch unit reads it only during a launch, so its reset
  value is never seen. An EQY run at the staging registers alone fails at
  ``append_o``, where the reset value is visible, and no proof over the
  registers and the launch unit together has been made.
* ``M019`` survives its named test and every TAP test, including the test of
  APB and TAP accesses that meet. It waits for a test of the arbiter's
  arrival order when a TAP request has waited behind an APB one.

Other weaknesses
----------------

* One run of the top-level testbench saw a staging write about 50 cycles of
  ``clk_i`` after the power-up reset end with PSLVERR, later than the window
  that the register section allows. It was not reproduced or explained; the
  tests now wait 100 cycles after reset before their first access.

* The four-phase port request of a handshake can rise again while its
  acknowledge is still high if the handshake's allow input falls and rises
  while the request is up (for the OCC request, a glitch of the isolation
  acknowledge). The formal proof of the handshake holds only with allow held
  high.
* A timeout setting below the synchronizer depth gives one timeout pulse after
  every reset of the tile-control domain.
* From a random two-state start with TCK stopped during power-up, ``tdo_o``
  can read 1 under ``trst_ni`` before the first TCK edge, and the TAP
  crossing's own check of a request falling on its answer can fire. The
  likely cause is a reset that is low from time zero and so never makes the
  falling edge that the asynchronous reset waits for in simulation. It is not
  confirmed, and the default power-up of the TAP bench, which clocks TCK in
  reset, does not show it.
* The whole-node formal checks are bounded: the shift words to depth 15 and
  the frame beats to depth 17, which reach only the first shift words and
  field beats of a frame, and stage B's wait with a core in error to depth 32.
  The induction proofs of stage A and stage B hold beyond these depths, but
  they do not cover the wiring between the stages or the wait bound.
* Stage A is proved only with a mode change offered when no earlier change
  is still on its way through the unit, so two mode changes close together
  are covered by simulation alone.
* The lane proof of the ingress covers the gearbox alone, not the port
  register, the framer or the CRC check.

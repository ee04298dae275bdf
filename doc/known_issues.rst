Known issues
============

Each item names a failing test, a missed target or a feature not yet built, with its reason. An item for a test starts with the test name as literal text (for example ``top_NAME_c2``), and the regression runner reports that test's failure here rather than as a new failure.

Failing tests
-------------

One test of the regression list fails, for the reason given.

* ``vl_tap_tie_order``: the tie-order test passes in the simulator
  (``tap_tie_order``) but fails when the TAP testbench is built with
  Verilator: the APB read 0.357 ns after the TAP write reads the
  old value (0x3f3) where the register section's order gives the TAP's value
  (0xd77). The test places the two requests a fraction of a nanosecond apart
  on two unrelated clocks, so the two simulators may order the edges
  differently. The cause is not yet found. The coverage list leaves this test
  out until it is, because a failed run stops the coverage figures.

Targets not met
---------------

* The 30-minute aim of ``.ci/run`` on an 8-core machine has not been measured
  with the present Verilator benches, which share one coverage build between
  the regression, payload share and coverage steps. A run pinned to two cores of a
  shared machine took 1,833 s against the 120-minute limit, with the regression
  at 1,096 s, of which about 540 s went to building the Verilator benches. The
  unit benches were compiled at ``-O1`` in that run.

Features not yet complete
-------------------------

* The protocol models (``make model``) run outside CI. So do the layout flow,
  its equivalence check and the gate-level runs (``make pnr``, ``make gls``).

Cover points
------------

These cover points are not hit by any test of the coverage list, so the
stimulus they name is not yet tested:

* ``cg_field_span8.cp_span.one``: no test of the coverage list now presents
  a field that lies within one bus word at 8-bit width (an 8-bit stream field
  on a byte boundary). The random-layout test drew one with seed 1 before the
  error-injection change to that test, and seeds 1 to 11 do not now. Fields
  over two and three bus words at 8-bit width are hit.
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
* ``M019`` (equivalent): the arbiter's flag of a TAP request that waited
  behind an APB one is set only in the cycle after an APB access was taken,
  when that port's busy flag already keeps it out of the choice, and the
  mutant sets it only in the cycle after a TAP access was taken, when the TAP
  port is busy. The flags never decide a choice in either design, so the
  order is APB first on a tie and the passed-over TAP request next. An eqy
  proof (``dv/mutants/eqy/M019/run.sh``, abc pdr) finds every output of the
  two arbiters equal. ``tap_tie_order`` tests that order and passes on the
  mutant.

Other weaknesses
----------------

* A header error in any packet, a DATA packet included, retires the stream's
  active layout when the search ends, so the tester must send a CONFIG packet
  with a new epoch before its next DATA packet. The epoch model needs the
  retirement only for lost CONFIG packets, but the ingress cannot tell which
  packet a search skipped.
* The epoch model has a single launched epoch, so it never reaches a launched
  layout retired by a launch that fails the content check. That case is
  checked by the top-level test ``epoch_launch_loss`` and the node test
  ``launch_loss`` only.
* Only the epoch loss tests and ``random_layouts`` with ``+inject`` compare
  ``ERR`` bit 11 and ``EPOCH`` bit 5 with the model. The other top-level tests
  keep their older register masks, so a layout lost event or a retired set
  that they provoke (a rejected CONFIG in ``crc_errors``, for example) is
  checked only through the stale packets that follow it.
* The layout, its timing at the slow and fast corners and its equivalence
  check cover the top at 2 cores only, the largest size under the 40,000-cell
  limit. The 16 and 24-core tops are timed by synthesis alone, before
  placement and without hold or the fast corner.
* The equivalence check runs with three clocks and so does not look for
  glitches on clocks and resets or check the crossings between the clocks.
* The gate-level runs use no cell delays, and the routed netlist is not
  simulated. In them the testbench's verdict fault (used by one reset test)
  fails at once, and the bound cross-domain edge checks of ``dv/checks/``
  find no target in the netlist and do not run.
* A drain acknowledge stuck high at a test request, a drain acknowledge lost
  under the permit and a stray tile reset or OCC acknowledge have no
  top-level test, because the testbench's tile model cannot hold those
  acknowledges. The isolation acknowledge cases are tested
  (``iso_ack_stuck_join``, ``iso_ack_drop_shift``), and the refusal bound is
  proved for every acknowledge with timeouts of 2 cycles
  (``cpn_tile_ctl_answer``).
* Lost and stray acknowledges outside the restore set ``RESTORE_TIMEOUT``,
  because the status register has no bit of its own for them, so software
  cannot tell them from a timeout of the restore sequence.
* A capture refused because the isolation acknowledge is low when it is
  asked for sets the core's fail flag but no status bit of its own, so
  software sees only that the test failed.
* A test request that waits in Idle or in the release is refused by its own
  wait even when an acknowledge toggles on its own, but with toggling
  acknowledges that is proved only to 72 cycles from reset, and every answer
  proof holds only with timeouts of 2 cycles. With timeouts up to 3 cycles the
  proofs are left undecided at the proof script's limit (Formal proofs, Not
  proved).
* The APB and TAP error windows hold only with ``pclk_i`` no faster than
  ``clk_i`` and TCK at most a quarter of ``clk_i``. With a faster clock a
  request raised just after the window can reach the bus side before it has
  seen the request line low since its reset, and it is then refused. The APB
  testbench also runs at 2000 ps, faster than ``clk_i``, where this was not
  seen with seed 1.
* The APB and TAP testbenches still repeat their harness around ``cpn_top``
  (clocks, tile acknowledges, check and finish tasks) and keep two register
  models of their own.
* A random two-state start of ``cpn_top`` cannot stand for a power-up with
  TCK stopped. A reset synchronizer output drawn low makes no falling edge, so
  the TAP flops behind it keep their drawn values until the first TCK edge,
  while silicon holds them in reset by the level. The TAP testbench therefore
  runs that power-up from X (``tap_fsm_tck_stopped``).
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

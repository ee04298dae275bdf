Known issues
============

Each item names a failing test, a missed target or a feature not yet built, with its reason. An item for a test starts with the test name as literal text (for example ``top_NAME_c2``), and the regression runner reports that test's failure here rather than as a new failure.

Failing tests
-------------

No test of the regression list fails at present.

Features not yet complete
-------------------------

* Line and branch coverage (``make coverage``), the formal proofs
  (``make formal``) and the protocol models (``make model``) run outside CI.
  So do the layout flow, its equivalence check and the gate-level runs
  (``make pnr``, ``make gls``).

Mutants
-------

The mutant table holds deliberate test bugs, each applied to a copy of the
RTL. These rows are open:

* ``M014`` (waived): the sequencer may owe one more response word than its
  buffer holds. The node stops offering shift words while eight are
  unanswered, which equals the sequencer's own limit, so the extra credit can
  never be used with the node in front of it, and no bench drives the
  sequencer without the node.
* ``M029`` (waived): the reset value of the staged append flag becomes one.
  The flag is loaded by every LAUNCH write in the same edge that starts the
  launch, and the launch unit reads it only during a launch, so its reset
  value is never seen.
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
* From a random two-state start with TCK stopped during power-up, ``tdo_o``
  can read 1 under ``trst_ni`` before the first TCK edge, and the TAP
  crossing's own check of a request falling on its answer can fire. The
  likely cause is a reset that is low from time zero and so never makes the
  falling edge that the asynchronous reset waits for in simulation. It is not
  confirmed, and the default power-up of the TAP bench, which clocks TCK in
  reset, does not show it.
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

Known issues
============

Each item names a failing test, a missed target or a feature not yet built, with its reason. An item for a test starts with the test name as literal text (for example ``top_NAME_c2``), and the regression runner reports that test's failure here rather than as a new failure.

Failing tests
-------------

No test of the regression list fails at present.

Targets not met
---------------

* The network's 41 mutant rows hold 20 of control logic, one under half,
  because the 41st (``M072``) is of the datapath. The 40 drawn rows are half
  in control logic (see Mutants).
* The scheduler's 30 mutant rows hold 17 of control logic and 13 of the
  datapath, where the requirements ask for half in control logic (see
  Mutants).
* The scheduler's plan gives about 2,500 to 4,000 lines of RTL and a single
  layout well under 40,000 cells. The scheduler has 4,644 lines under
  ``rtl/sched/`` (counted with ``wc -l``) and 34,860 cells after synthesis at
  16 tiles (``make pnr``), under the limit of 40,000 but not well under it.
  After layout it has 40,223 logic cells.

Every other figure of the requirements is met in the last runs.

Not run in CI
-------------

* The protocol models (``make model``) run outside CI. So do the layout flow,
  its equivalence check and the gate-level runs (``make pnr``, ``make gls``).

Mutants
-------

The mutant table holds deliberate test bugs, each applied to a copy of the
RTL. It holds 71 rows, 37 of control logic and 34 of the datapath as the draw
script classes them. The network's first 30 rows held 20 of control logic,
because the script takes the larger half of each unit's share from control
logic. Ten datapath rows were then drawn for the network, so its 40 drawn
rows are half in control logic. Its 41st row (``M072``) was not drawn by the
script, and it is of the datapath, so 20 of the network's 41 rows are of
control logic. The scheduler's 30 rows were drawn with the same
default split for each of its seven units, which gives 17 rows of control
logic and 13 of the datapath. The class is the script's reading of a line's
names and operators, and no line's class was reviewed by hand. A row leaves
the table only when the logic under its line leaves the design, which has
happened once (``M019``, see Verification, Mutants), and no row's fault has
been rewritten or redrawn.

These rows survive their tests. All but ``M036`` and ``M059`` are proved
equivalent by EQY instead (``make mutants``, see Verification, Mutants), and
those two are waived, one in each block. Each proof holds for the unit or
pair of units it names, and rests on the rule given for it.

* ``M029``: the reset value of the staged append flag becomes one. The proof
  covers the staging registers and the launch unit, connected as in
  ``cpn_top`` (``dv/mutants/equiv/cpn_reg_stage_launch.sv``). The launch unit
  reads the flag only in its CRC state, which it reaches only after a
  ``LAUNCH`` write has loaded the flag, and the flag reaches no register read.
  The register access and ingress inputs are free.
* ``M033``: the reset value of the field extractor's mask-reload flag becomes
  one. The flag is loaded with the mode at every layout switch, and until the
  first switch the only word the extractor can offer is an end marker. The
  wrapper ``dv/mutants/equiv/cpn_node_extract_word.sv`` shows mask reload only
  on a valid word that is not an end marker. That rule is taken from the
  sequencer's RTL, which acts on the bit only for a shift word it takes, and
  from the decompressor's, which reads the ring clear only with a ring step.
  The Core slice section does not state it for an end marker.
* ``M036`` (waived): the reset value of the configuration check's flag that
  marks the next CONFIG word as the global word becomes one. The flag is read
  only with a CONFIG word, and both sources of such words, the framer and the
  launch unit, send a CONFIG header first, which sets it. The ingress alone
  cannot be proved, because its insertion port is free there and can offer a
  CONFIG word right after reset. EQY over the ingress and the launch unit,
  connected as in ``cpn_top`` (``dv/mutants/equiv/cpn_ingress_launch.sv``),
  with every other register checked, did not end within 1,800 s at
  ``NumCores`` = 1 or 2 (PDR), nor within 13 minutes with a wrapper that also
  shows the flag once it has been written, when it was stopped.
* ``M047``: the reset value of the scheduler's per-tile flag that marks an
  overdue interval as reported becomes one. The flag is cleared in the first
  cycle after reset, because the tile's ENABLE is then either low or rising.
* ``M054``: the reset value of the command unit's flag that the read DMA has
  taken the stream request becomes one. The flag is written in every cycle
  and read only in the stream issue state.
* ``M059`` (waived): the reset value of the read DMA's odd-word flag becomes
  one. While no request is in progress the flag is loaded from the request
  port in every cycle, and it is read only when a word moves, which needs a
  request. EQY proved the row equivalent in one ``make mutants`` run, at the
  wrapper ``dv/mutants/equiv/cpn_sched_dma_settled.sv`` that also shows the
  flag from the first edge after reset (k-induction with Bitwuzla, depth 3,
  engine ``smtbmc bitwuzla``). The proof took 1,369 s on a shared machine,
  too close to the runner's limit of 1,800 s for CI, so the row is waived and
  runs against its test.
* ``M067``: the reset value of the return checker's delayed idle flag becomes
  zero. It follows the idle flag from the first cycle after reset and is read
  only in an armed wait.
* ``M071``: the APB master's response register takes the timeout response in
  every cycle with neither an answer nor an expiry, instead of holding. EQY
  proves the unit equivalent at a wrapper that shows the response only with
  its valid (``dv/mutants/equiv/cpn_sched_apb_answer.sv``), because the
  command unit reads it only then.

Every proof but that of ``M071`` leaves out the mutated flag and checks
every other register of the unit or pair in every cycle, with the flag's
effect on them. The proofs of ``M047``, ``M054`` and ``M067`` are made over
the whole unit at its default parameters. That of ``M047`` uses a wrapper
that also shows the flags from the first edge after reset
(``dv/mutants/equiv/cpn_sched_pick_settled.sv``), which gives the proof the
fact it rests on.

The team's equivalence checker also proved ``M054`` and ``M059`` equivalent
from reset, run by hand in both directions between the reference of one unit
and the synthesized netlist of the other, and found the observable control
(``tools/mutant-equivalence.rst``). ``M059`` took about 300 s each way
there. The mutant runner does not run that checker, since it needs a
synthesized netlist of each mutant, so ``M059`` stays waived, and ``M036``
was not tried with it.

A proof holds for the parameters of its row only. The by-hand proof of the
read DMA is made with its 64-bit AXI port, and with a 32-bit port the DMA
never reads the odd-word flag.
The units are read with ``SYNTHESIS`` defined, so their assertions are not
part of a proof. EQY steps every register on each cycle, so a fault that
moved a register to another clock would not be seen. Every unit of the table
has one clock.

Other weaknesses
----------------

* A fault that drops the record-count term of the CONFIG content check
  (``cpn_cfg_check``) changes no output of ``cpn_top``, and no test or proof
  covers that term. The framer passes exactly as many records as the count
  gives, and more than ``NumCores`` records cannot all carry ascending node
  numbers below ``NumCores``, so the node rule rejects such a packet before
  its CRC word is judged.

* In ``crc_errors`` the CONFIG with an illegal width is followed by one with
  the same epoch and a bad CRC, whose loss drops any pending set and whose
  rejection sets the same ``ERR`` bit. The model ends that test with the same
  registers whether the first packet is rejected or not, so that test does
  not show the width check. ``config_rules`` checks the registers after every
  rejected packet, the width rule included.

* The sequencer testbench connects ``cpn_seq``, ``cpn_decomp`` and
  ``cpn_compactor`` as the Core slice description implies, with a queue depth
  of 8, because the specification gives no port table for them. Both modules
  default ``RespDepth`` to 5. Its results hold for the core slice only as far
  as the slice connects them the same way, which the bench does not check.

* A header error in any packet, a DATA packet included, retires the stream's
  active layout when the search ends, so the tester must send a CONFIG packet
  with a new epoch before its next DATA packet. The epoch model needs the
  retirement only for lost CONFIG packets, but the ingress cannot tell which
  packet a search skipped.
* The epoch model has a single launched epoch, so it never reaches a launched
  layout retired by a launch that fails the content check. That case is
  checked by the top-level test ``epoch_launch_loss`` and the node test
  ``launch_loss`` only.
* The 2-core network is 39,920 cells after synthesis (``make pnr``), 80
  under the 40,000-cell limit of one layout, so a small addition to the RTL
  will push it over, and the layout would then have to move to 1 core or to
  units.
* Of the top-level rejoin tests, the directed rows and ``rejoin_random`` with
  seed 2 fail on the design before the permit mask, but the random rows with
  seeds 1, 3 and 4 do not reach that fault, because too few of their rounds
  land in its window.
* After ``presetn_i`` a served APB transfer waits until the sixth ``pclk_i``
  edge, because a request cut by a reset shorter than a ``clk_i`` cycle may
  still reach the bus side. RTL simulation cannot show the sampling window,
  so the field check of the APB testbench saw no change of the request fields
  on the design before or after that wait was added at ``pclk_i`` of 20 ns,
  and the wait rests on counting edges.
* The lint waivers of ``SYNCASYNCNET`` are scoped to the four reset
  synchronizers, ``presetn_i`` and the scheduler's reset, but Verilator
  reports every clocked read of a synchronized reset under the synchronizer's
  stage vector, so a later clocked read of one of these four resets would be
  hidden by its waiver.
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
* A bus reset in the drain or isolation wait of a join is tested only with the
  acknowledge returning well before its timeout. Tile control (Timeouts and
  errors) does not say whether a drain or isolation timeout that expires after
  the test request has fallen, before the permit, is the refused event or the
  restore timeout event, so no expected status could be written.
* The reset sweeps hold no acknowledge past the drain timeout, to keep them
  short. A drain acknowledge held past its timeout is tested in the restore
  (``drain_ack_lost_permit``) and at a join (``late_acks``,
  ``drain_ack_stuck_join``), but not after a reset.
* In the reset sweeps core 0 takes part alone, so each reset meets the other
  tile idle. In a trial with both cores in the test, a tile-control reset at
  the start of core 0's tile reset met core 1's last capture still waiting
  (its OCC request up), which ends core 1's test with a capture error and the
  fail flag. That outcome depends on timing the sweep does not control, so it
  is not checked there.
* The refusal of a join behind a stuck acknowledge is checked at the top level
  only to lie between 200 cycles before and 100 cycles after the timeout,
  because ``CORE_STATUS`` is read through the APB port. The bound of
  ``T + 4`` cycles is proved for every acknowledge with timeouts of 2 cycles
  (``cpn_tile_ctl_answer``).
* The tile model keeps its chains through a tile-control reset, although that
  reset is asserted only together with the tiles' own resets. The tests
  therefore check a test served again after a tile-control reset against the
  chains the tile held before it.
* A test request's own wait keeps the limit ``L`` it took when it began
  (Tile control, Timeouts and errors). When the timeout registers are lowered
  after a restore wait has begun and before the request's wait begins, a
  restore that meets its own timeouts can outlast ``L``, and the request is
  then refused although the tile would have returned.
* The proofs of the tile controller and the handshake hold the timeouts
  constant, so the rule that a wait keeps the timeout it began with is
  checked by assertions in simulation only (``TcWaitKeepsTimeout``,
  ``HsTimeoutHeld``, ``TcRequestLimitHeld``, ``TcQuiesceTakesTimeout``). The
  stray acknowledge and capture refused events and the phase are not
  connected in the proof harnesses.
* At power-up the scan port and the tile requests hold their power-up values
  until the reset has reached their domains on edges of ``clk_i`` (two edges
  for the scan port, four for the tile requests), so a tile can see scan
  enable or a request in those first cycles. The tiles are in reset then as
  well, and the reset synchronizers assert on clock edges by design (Clocks
  and resets).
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
* The 16-core copies of the launch unit, the staging registers, the register
  file and the core slices of cores 2 to 15 reach 16 of 36, 4 of 8, 34 of 42
  and 118 of 140 branch points in ``make coverage``, because Verilator counts
  every parameter specialization apart and only the eight 16-core rows reach
  them. Those rows neither launch nor write the staging registers. Which
  points of the register file and core slice copies are missed was not
  looked at, since the 16-core bench was not built for that work, and no
  16-core row has been added for them. The 2-core copies reach every
  reachable point (Top-level verification, Missed points).
* Five branch points and one line point of the 2-core and unit benches
  cannot be reached by a test: two launched-word waits at 2 cores, the
  framing state's ``default`` item, the node-0 verdict arm in the node copies
  of index 1 and 17, and the tile controller's request limit. Each reason is in Top-level verification,
  Missed points. The request limit is reached by the tile controller's unit
  tests, whose bench is not among the coverage runs. The ``default`` item carries no exclusion pragma yet, so it
  counts in the figures.
* In the TAP testbench the busy tasks run behind request servers, whose
  processes Verilator wakes through a wait on class members. Verilator
  commits a nonblocking assignment made by such a process only when a trigger
  of another process that writes the same variable fires (for the master's
  signals the next ``pclk_i`` edge), so the shared APB master
  writes its setup phase from a process of its own, and an assertion in it
  catches an access phase without a setup phase. A nonblocking assignment
  added later to a request server's task would meet the same fault. Verilator
  also warns that the master's ``sel`` and ``enable`` are written by two
  processes with different timing controls (MULTIDRIVEN). Both testbenches
  pass with it, and the warning is not waived.

Field test scheduler
--------------------

* The proofs of the read DMA's word order and of the rewriter are bounded at
  shallow depths (13 and 12 for the DMA at 32 and 64-bit data, 12 and 15 for
  the rewriter), because the solver slowed down sharply past them. They reach
  the first words of a request and images of at most 10 words with valid
  headers and OKAY responses. Word order across an abort, that every word
  eventually leaves, and the DMA's own FIFO room checks are not proved. These
  are checked by the concurrent assertions in simulation only.
* The rewriter's proof computes its expected CRCs with the network's CRC-32
  unit rather than an independent implementation. The unit bench and the
  reference model use CRC functions of their own.
* The pick's progress bound is proved at 2 to 4 tiles only (3, 7 and 13
  cycles of ``pick_ready_i``). It grows as ``N * (N - 1) + 1``, because
  run-now and due picks share the last-picked pointer, so tiles above a
  run-now pick can be served again before a waiting tile. The simulator
  checks the same bound at 16 tiles.
* A fault that leaves a held-off tile eligible is caught by the pick's proof
  but not by the standalone test ``sched_hold_stopped_c4``.
* The standalone bench accepts some slack where the reference model cannot
  know the exact cycle: an abort may act up to 12 stream words after its
  write, a pick within a few cycles of a tick, an idle change or a register
  write may go to any tile the model allows at either side of it, and a
  return wait whose next word comes within 4 cycles of ``RETURN_TIMEOUT`` may
  end either way. The model does not yet follow the timer's cycle rule and
  the abort bound of 7 words that the interface now gives (Return checking,
  Errors).
* A run's returned words are counted from its marker. Words of an earlier run
  are taken for the marker when that run started 65,535 runs before or before
  a reset of the scheduler, or when one of its DATA payloads holds the three
  marker words in a row (Return checking). No test reaches the run number's
  wrap from 65,535 to 1 (it was seen in a scratch run only), the stand-in
  network empties its queue at a reset, so no word from before a reset
  returns after it, and no committed test sends a marker whose CONFIG header
  has a bad check code. In the random test with late words, runs give up only
  in the reset sequence's wait.
* When a run's first marker did not return, the error sequence's wait can
  never see equal counts and always waits for the timer.
* The interface leaves open whether an abort written while a mismatching
  ``CHECK`` read is answered, or while a return wait ends in a return error,
  ends the run with ``ABORT`` or with its own result (the meeting-point row
  for an abort and the run's own end in the same cycle can be read either
  way), and whether a ``POLL`` read already in its access phase is finished
  before an abort takes effect. The standalone bench accepts either outcome.
* No lower bound is given for ``RETURN_TIMEOUT`` against the time the network
  can hold a joining tile's applying header (its drain and isolation
  timeouts). Below it, a run queued behind a slow join ends with a return
  error although its tile is healthy.
* When the run's ``EPOCH`` read fails, its error sequence takes the next
  epoch with an empty skip set, which can equal the network's active or
  pending epoch, so that CONFIG can be taken as a loss of the stream source.
* A bus-domain reset of the network in the middle of an image makes its
  ingress search for SYNC, and a payload word equal to the SYNC code can end
  that search inside a packet.
* A random flip of the flash image tool that landed in bits 31:16 of a stored
  CONFIG global word would now end the run with ``FORMAT`` at that word, while
  the image's manifest would expect ``FLASH_DATA`` at the CRC word. None of the
  present flips lands there.
* The scheduler's slack after synthesis at 16 tiles is +64.2 ps at the slow
  corner and +36 ps by the layout estimate (``make pnr-sched``), met but
  close. Synthesis merges load selects into the read DMA's burst arithmetic,
  so small changes elsewhere move that path by about 100 ps.
* Counter saturation at ``0xFFFF`` is not reached by any test, and clears of
  ``HOLD``, ``OVERDUE`` and ``STATUS.STOPPED`` in the same cycle as the event
  that sets them are not swept.
* After an error the filler of the open packet starts about four cycles after
  the failing word has left, so the stream has a gap there. Words of an image,
  frames and packets otherwise leave without gaps.

Top-level verification
======================

The top-level testbench drives ``cpn_top`` at ``NumCores`` = 2 through its
ports only, at 4 for ``config_rules``, and at 16 and 24 for the smoke test
and the 16-tile tests. A tester model sends packets over the
ingress lanes, a monitor takes every egress transfer under random
backpressure, and behavioural models stand in for the tiles, their on-chip
clock controllers, their fabric and their power controllers. A transaction-level
reference model, written from the specification, predicts every egress word,
the error flags and counters, the epoch registers and each core's status, and
the contents of every chain at every capture. Expected values come from the
model, from the pattern tool's files or from the tile models, never from the
design.

The bench runs in the simulator and in Verilator 5.052 (``--binary --timing
--assert``), which also measures line and branch coverage. It uses classes, a
virtual interface, queues and concurrent assertions, and draws its random
values with ``$urandom``, so a seed fixes a run within one simulator.

Structure
---------

.. list-table:: Bench files
   :header-rows: 1

   * - File
     - Contents
   * - ``dv/model/cpn_model_pkg.sv``
     - reference model: ingress framing, check codes, CONFIG content rules,
       epoch sets, per-core word streams, decompressor, chains, compactor,
       compare, egress CRC regeneration, register predictions
   * - ``dv/tb/cpn_tb_pkg.sv``
     - packet builders, per-core stimulus streams, the tester's frame packer,
       pattern file reader, knobs and counters shared by the bench
   * - ``dv/tb/tb_test_pkg.sv``
     - APB master tasks, common steps, the tests and their cover points
   * - ``dv/tb/tb_tile.sv``
     - tile model with 256 chains of 32 flops, OCC model, fabric and power
       controller models
   * - ``dv/tb/tb_reset_tests.svh``
     - reset tests, the capture-window reset sweeps and the tests of later
       review findings, included in the test class
   * - ``dv/tb/tb_xing_tests.svh``
     - register access after each reset with a TAP driver of its own, the
       isolation acknowledge glitch and the drain timeout behind a held
       header, included in the test class
   * - ``dv/tb/tb_perf_tests.svh``
     - throughput and reconfiguration tests at 16 tiles and the port sampler
       they measure with, included in the test class
   * - ``dv/tb/tb_lbist_tests.svh``
     - logic BIST, ownership and first-fail log tests, included in the test
       class
   * - ``dv/tb/tb_net_tests.svh``
     - the LBIST run held off on its final word, the timeout registers, the
       stray acknowledge, refused capture and tile phase status, and the fail
       clear in the error state, included in the test class
   * - ``dv/tb/tb_rejoin_tests.svh``
     - a core that joins again while the release of its last test runs, and
       the watcher that judges each such rejoin, included in the test class
   * - ``dv/tb/tb_checks.sv``
     - concurrent assertions on the top-level ports
   * - ``dv/checks/xdomain_edge_check.sv``
     - checker bound to the crossing inputs of the tile controllers and core
       slices
   * - ``dv/tb/tb_fault.sv``
     - fault injection on the beat from node 0 to node 1
   * - ``dv/tb/tb_if.sv``, ``dv/tb/tb_top.sv``
     - clocks, the design, tile models, tester driver, egress monitor and
       scoreboard, cycle watchdog
   * - ``dv/tb/tb.f``
     - file list, read from the repository root, including the design's list

Tester and monitor
~~~~~~~~~~~~~~~~~~

Tests build packets as words (SYNC, CONFIG with check code and CRC, DATA with
one CRC word per frame) and the driver cuts each word into lane transfers at
the width the test last wrote to ``WIDTH``. Unused lanes carry random values.
Valid is dropped at random (``valid_percent``). Stray lane transfers, bad check
codes, bad CRC words and illegal records are written on purpose by the error
tests. The frame packer is the tester's own: it takes each active core's in
stream as a queue of shift words and places them at the field's bit offset in
frame after frame, with random bits outside every field. A width change is
written only when the driver is idle, so it always falls between packets.

The monitor drives ``out_ready_i`` low at random (``ready_percent``), collects
the transfers of each egress word at the width the model predicts for it,
checks that the unused lanes are low and compares the whole word with the
model.

A transfer can carry a mark from the test (payload or CRC word, and the start
or end of a measured window or of a layout). The driver presents the
mark beside ``in_data_i``, and a port sampler records ``in_valid_i``,
``in_ready_o``, the mark and whether the egress took a word at every rising
edge of ``clk_i``. A test that measures from this record first checks that it
holds exactly the transfers the test sent.

Tile and handshake models
~~~~~~~~~~~~~~~~~~~~~~~~~

Each tile model holds the 8192 chain flops, shifts them on a rising edge of
``clk_i`` that ends a cycle with ``scan_en_o`` and ``shift_o`` high and shows
the tails on ``scan_out_i`` combinationally. Its capture function is the
``tile_capture`` module of the pattern tool, with the base or the X-heavy list
of X sources. The initial chain state is random.

.. list-table:: Environment models
   :header-rows: 1

   * - Model
     - Clock
     - Behaviour
   * - OCC
     - 3.3 ns, random phase
     - two-flop synchronizer on ``occ_req_o``, two functional pulses, each
       with fresh random X fill, then ``occ_ack_i``. Drops the acknowledge after
       it sees the request low. Can be set never to answer.
   * - Fabric
     - 4.1 ns, random phase
     - answers ``drain_req_o`` after a random delay (2 to 12 cycles by
       default). Can be set slow or never to answer, and answers late when
       released.
   * - Power controller
     - same as the fabric
     - isolation (1 to 10 cycles) and tile reset (1 to 8 cycles). A tile reset
       loads a new random chain state.

A test can also fix each handshake delay of a tile. The fabric and power
controller models then take the rise delay of each acknowledge from its
range (minimum equal to maximum) and the fall delay from a knob of its own
(``drain_fall``, ``iso_fall``, ``reset_fall``), which takes the rise range
when it is below zero. The OCC model waits ``occ_rise`` cycles before its
first pulse and ``occ_fall`` cycles after the request falls before it drops
the acknowledge. Both are 0 by default.

The tile model reports each capture (chain state before and after), tile reset
and bus reset to the reference model, tagged with the number of shifts the tile
has made. A test can hold any of the four acknowledges (drain, isolation,
tile reset, OCC) high at the port, or pull it low, for as long as it chooses,
while the model behind the port runs its handshake on unchanged, so a held-low
isolation acknowledge leaves the tile isolated and a held-high one does not
keep it isolated. The tile model fails the test when a tile that is not isolated sees
``scan_en_o``, ``shift_o`` or ``occ_req_o``, when a capture pulse meets scan
enable high, when isolation is released with scan enable high, and when a tile
reset arrives at a tile that is not isolated.

Reference model
---------------

The model takes the lane transfers accepted at the ingress, in order, with
their width. It follows the Stream and packets specification for
synchronization (the last 32 bits received are compared with the SYNC code
after every transfer), header checks, framing, CRC checks and the CONFIG
content rules, and the Epoch protocol specification for the active and pending
sets, the verdicts and the losses of each source. For every DATA word it does
not drop it records which field bits belong to which core and appends them to
the core's in stream, which it cuts into mask, init and shift words by the
pattern position of the core.

Egress words are resolved when the monitor completes them. A payload word then
needs the out bits of the shift words that overlap it, and the core model runs
its queued words up to them: mask words fill the staging mask, init and shift
words step the 48-bit ring with the constants of the ring table package, shift
words load the phase shifter bits into the chains, and the tails before the
shift are masked and compacted. The design must have made those shifts before
the egress word can leave, so the tile's reports of captures up to that shift
are already in place. At each capture the model compares its own chain state
with the state the tile held when the OCC pulsed it, then continues from the
tile's state after the two pulses. A capture that comes at any other shift
count, a missing capture and a tile shift count that differs from the model's
fail the test. The egress CRC of each frame is recomputed over the predicted
payload words and inverted when the ingress check of that frame failed.

Test knobs tell the model what the environment will do and the design cannot
know in advance: a core whose OCC never answers goes into error after its
first capture request, and a core whose fabric never drains is refused at its
join. After a bus reset the model drops its queued words and predicted egress
words and takes the chain state that the tile holds when the reset ends.

The model holds every bit of ``CORE_STATUS``. The owner and the permit follow
from the layout sets and the LBIST runs, and the sticky bits are cleared by
the bench's own writes of 1. A test that provokes a tile event sets the
matching bit in the model where it provokes it: a restore timeout, a stray
acknowledge, an OCC timeout, a refused capture (a knob that names the shift
count after which the capture is refused) and the outcome of an LBIST run as
the pattern tool's signature decides it. The tile phase is idle, or in a test
while the core is granted, unless the test holds a restore waiting on an
acknowledge. A restore or a join can still run when the traffic has ended, so
before every comparison of ``CORE_STATUS`` the bench waits until each tile is
where the model has it: every request low, with no acknowledge high that the
test does not hold itself, for an idle phase, and isolated for a granted core.

Checks
------

.. list-table:: Scoreboards
   :header-rows: 1

   * - Check
     - Compared with
   * - every egress word, every bit, in order, with its width and low unused
       lanes
     - model
   * - chain contents of every core at every capture
     - model (stimulus bits land in order in exactly one position each)
   * - shift count and capture count of every tile at the end of a test
     - model
   * - ``ERR``, ``STALE_CNT``, ``CRC_CNT``, ``EPOCH``, the five timeout
       registers and every ``CORE_STATUS``, each with all 32 bits, and
       ``irq_o`` with all interrupts enabled
     - model, at the end of each test and at checkpoints
   * - cared out bits of a pattern file
     - pattern tool's expected values
   * - ``LBIST_SIGNATURE``, ``lbist_pass`` and the chain loads of every LBIST
       capture
     - pattern tool's signature, and the model's own run over the tile's
       capture records
   * - ``DIAG_COUNT`` and ``DIAG_ENTRY`` of a compare test
     - model, and the wrong expected words of the pattern file

Because every node's field bits are checked in every frame, a node that applied
a layout at another frame than the others shows up as a wrong egress word. A
test fails when the egress scoreboard compared no word, and each test requires
its own minimum of checked captures, restored tiles or provoked errors.

.. list-table:: Port assertions
   :header-rows: 1

   * - Assertion
     - Rule
   * - ready and valid in reset
     - ``in_ready_o`` and ``out_valid_o`` low from the third clock edge after
       ``rst_ni`` falls until the second edge after it rises
   * - scan in a bus reset
     - ``scan_en_o`` and ``shift_o`` low over the same cycles
   * - tile-control reset
     - drain, isolation, tile reset and OCC requests, scan enable and shift low
       from the third clock edge after ``tile_ctl_rst_ni`` falls until the
       second edge after it rises
   * - egress hold
     - a word offered and not taken stays, unchanged
   * - APB
     - a wait state on every access without error, ``pready_o`` only in an
       access phase, ``pslverr_o`` only with ``pready_o``
   * - permit
     - scan enable, shift and OCC request only with drain, isolation request
       and isolation acknowledge high. While a test pulls the acknowledge low,
       and for 8 cycles after, only the next check applies.
   * - isolation gate
     - scan enable and shift only while the isolation acknowledge has been
       low for fewer than 5 samples, and an OCC request rises only while it
       has been low for fewer than 3, which allows for the synchronizer and
       the port registers
   * - isolation holds
     - ``iso_req_o`` never falls with scan enable high
   * - settle
     - a shift pulse at least ``CORE_SETTLE`` cycles after scan enable rose, a
       capture request at least that long after it fell
   * - capture
     - scan enable and shift low while a capture request waits for its
       acknowledge
   * - order
     - isolation requested only after the drain acknowledge, tile reset only
       while isolated
   * - four-phase pairs
     - for OCC, drain, isolation and tile reset, a request never rises with its
       acknowledge high and never falls before it
   * - four-phase pairs, synchronized
     - the same pairs against the acknowledge as the design sees it through
       two flops: a request never rises when the acknowledge was high on the
       second, third and fourth edge before, and never falls unless it was
       high on one of them

Assertions start three cycles into the first reset, so values from before the
first reset are not judged. A reset input low on fewer than three edges is not
judged, because the domain may miss it.

A bound checker on the crossing inputs of every tile controller and core slice
fails the test when one of them changes at any time other than a rising edge
of ``clk_i``.

Register access near a reset is judged by the reference model against the
windows of the interface section (Register access near a reset). The model
records the edges of ``clk_i``, ``pclk_i`` and ``tck_i`` and the reset
inputs, and places the entry and exit edges of the bus domain, the third port
edge after entry and the clearing edge. Every APB transfer of every test passes
the model's judge. A transfer that must end with PSLVERR in its first access
cycle (counted from the third ``pclk_i`` edge after ``presetn_i`` rose when it
was held there) fails the test otherwise, and a transfer the window says is
served fails the test on PSLVERR unless the register file may refuse it. The
TAP launches of the first-access test are judged the same way, a dropped
launch with ``DROPPED`` set and zero read data, or ``IGNORED`` set. Where two
readings of an edge are possible (see Model assumptions) and they give
different outcomes, either result is accepted, and a served read must still
return the right data. A write answered with PSLVERR must leave the register
unchanged. After every reset of ``reset_all`` the first access of a test
starts on the first ``pclk_i`` edge past the window.

Tests
-----

Each test is selected with ``+test=NAME``, prints one line ``TEST NAME PASS``
or ``TEST NAME FAIL reason`` and ends the run. A cycle watchdog
(``+cycles=N``, default 400,000) fails a test that hangs. Every test runs with
egress backpressure, except the throughput tests below, which measure with the
egress never stalled.

.. list-table:: Tests
   :header-rows: 1

   * - Test
     - Stimulus and checks
     - Covers
   * - ``smoke``
     - every core in stream mode, two patterns and the unload
     - end to end at 2, 16 and 24 cores
   * - ``stream_widths``
     - stream mode with mask reload, width 32, then 16, then 8 between
       packets, ending with an empty DATA packet
     - lanes and width, end of a test, review M4
   * - ``compare_widths``
     - compare mode at widths 8, 16 and 32, random expected and compare mask
       bits, then a fail clear
     - compare, sticky fail and its clear
   * - ``split_fields``
     - width 8, a 16-bit stream field over three bus words, a 24-bit compare
       field over three bus words and two internal words
     - corner case of a field split across three bus words
   * - ``xheavy_compare``
     - compare mode with the X-heavy capture function and sparse masks
     - corner case of X-heavy responses
   * - ``crc_errors``
     - a bad frame CRC at widths 32 and 16, CONFIG with an illegal width, a bad
       CRC and the registers' epoch bit, CONFIG with the active epoch, counter
       clear and flag clear
     - CRC inversion, ``CRC_CNT``, configuration errors
   * - ``config_rules``
     - CONFIG packets that each break one rule of Stream and packets, Frame
       layout rules: epoch bit 28 from the bus, fields that overlap (the
       first pair and, at 4 cores, the last pair) or lie out of order, a
       field at offset 0 after one ending at bit 16,384, fields past the frame end (also at bit
       offset 16,383 of a 512-word frame), stream fields 0, 12 and 72 bits
       wide, compare fields 0 and 32 bits wide, node 0 and node 1 repeated,
       descending nodes (1 then 0 and, at 4 cores, 0, 2, 1 and 3), one record
       more than ``NumCores`` (which also names node ``NumCores``), modes 0
       and 3, node ``NumCores`` and node 31, and a launched CONFIG with
       overlapping fields. Between them, legal layouts at the limits (fields
       back to back, a field ending at the frame end and at the end of a
       512-word frame, the widest and the narrowest field of each mode) carry
       DATA. ``ERR``, ``EPOCH`` and the status registers are compared with the
       model after every rejected CONFIG, then ``ERR`` is cleared, and after
       the DATA of every accepted one
     - the content check of every layout rule (the record count only with the
       node rule), at 2 and 4 cores
   * - ``header_resync``
     - bad check code with a good packet behind it, unknown type, resync after
       three stray bytes at width 8, after a SYNC two bytes into a word while
       synchronized, and after one stray transfer at width 16
     - header errors and resynchronization in mid-word
   * - ``stale_config``
     - DATA before any layout, an unknown epoch right behind a CONFIG, old
       epoch DATA right behind a CONFIG, a frame length mismatch, a stale
       packet of the old epoch, two CONFIG packets before one DATA
     - corner case of a stale packet next to a new configuration, review m1
   * - ``join_slow_drain``
     - width change while the excluded tile runs, then a core joins while its
       fabric takes 600 to 900 of its cycles to drain
     - review S1, corner case of a width change with an excluded tile
   * - ``join_drain_timeout``
     - the fabric never drains, the join is refused and the field passes
       unchanged for the epoch, the late acknowledge completes, and a later
       join is granted
     - review S1 and S5
   * - ``leave_boundary``, ``leave_mid_pattern``
     - a compare core leaves right after its last capture or four shift words into a
       pattern, then joins again in stream mode
     - review S2
   * - ``occ_dead``
     - one core's OCC never answers, the other core is checked bit for bit,
       then the late acknowledge completes and the tile is restored
     - review S4
   * - ``random_layouts``
     - six random layouts with random modes, mask reload, offsets, widths,
       frame lengths, packet sizes and backpressure. With ``+inject=N`` each
       CONFIG packet and each DATA packet gets an error with N percent: a bad
       CRC word or a broken header and a SYNC for CONFIG, a bad frame CRC or a
       broken header and a SYNC for DATA. The model judges every packet, and
       the test then checks every tile's chains, ``ERR`` bit 11 and
       ``EPOCH`` at the end. ``+epochs=N`` sets the number of layouts.
     - throughput of legal layouts, layout changes, losses at random
   * - ``pattern_sets``
     - plays the pattern files given as ``+patterns0=FILE``, ``+patterns1=FILE``
       and checks every cared out bit against the file as well as the model.
       Fails when no file is given.
     - responses against the pattern tool
   * - ``registers``
     - identity and reset values, a refused ``WIDTH`` write, a write to a
       read-only register, unmapped global and core-window addresses, the
       core window past ``NumCores``
     - register map and access rules
   * - ``reset_bus``, ``reset_bus_capture``
     - bus reset alone in mid-traffic, or inside a capture window, an access
       started once the domain is in reset, an access in flight when the reset
       asserts, accesses from the first cycle after each reset until one past
       the window is served, resync one byte into a word and a new test
     - reset of one domain alone, corner case of a reset during a capture
       window, review S3, M7 and R3
   * - ``reset_apb``
     - accesses from the first cycle after the power-up reset, APB reset inside
       a write, three times, then an access at once
     - review M7
   * - ``reset_tile_ctl``
     - tile-control reset with the tiles restored, and with a test granted and
       idle at a pattern boundary, then the test goes on. Requests and scan
       enable low by the third edge, no tile reset until the next grant.
     - review S5
   * - ``reset_bus_mid_cycle``
     - twelve resets of ``rst_ni`` or ``tile_ctl_rst_ni`` at random points
       between clock edges, in traffic and in capture windows, then a test
       checked bit for bit. The crossing signals between the two domains are
       checked to change only on clock edges.
     - review R1, clocks and resets
   * - ``first_access``
     - from a random start, power-up with ``presetn_i`` released before, with
       or after ``rst_ni`` and an APB transfer in the first ``pclk_i`` cycle,
       then 36 resets alone in random order (bus, APB, tile-control,
       ``trst_ni`` idle or cutting a TAP write, and a bus reset with a TAP read
       waiting in Pause-DR and launched on a chosen TCK edge, from the second
       edge before the rise of ``rst_ni`` to the seventh after it, but no
       earlier than five edges after the scan). After each, an APB transfer
       starts at the first ``pclk_i`` edge and transfers follow back to back
       for 100 cycles of ``clk_i``, or a TAP read is launched right after the
       scans. Every outcome is judged by the model's window, and the TAP
       launches must reach both the drop and the served window. Then a test
       checked bit for bit.
     - register access after each reset, power-up, interface section
       (Register access near a reset)
   * - ``iso_ack_glitch``
     - in six captures of core 0 and nine of core 1, the isolation
       acknowledge is pulled low for 1 or 2 cycles in the cycle of the OCC
       request's rise or the next, and each capture happens exactly once at
       its shift count with every egress bit checked. Then, in the next
       capture of core 0, it is pulled low for 30 cycles from 2 cycles after
       the request rose, over the rise of the OCC acknowledge and the cycles in
       which the slice wants scan enable again. That capture happens once,
       core 0's test ends with an error (fail flag, no further shift, scan
       enable low), and core 1 is checked bit for bit. The isolation request
       must stay high in every glitch, and the port checks of the isolation
       gate and of the synchronized four-phase pairs apply throughout.
     - OCC request with the isolation acknowledge glitching, tile control
       (Captures), core slice (Scan held off)
   * - ``drain_timeout_queued``
     - core 1 runs a stream test with mask reload, and the CONFIG and DATA
       that add core 0 arrive while core 1 is in the shift words of its fourth
       pattern. Core 0's fabric never drains, so node 0 holds the applying
       header for the drain timeout with core 1's words queued behind it (the
       ingress must stall for at least 3,000 cycles in a row). Core 0 is
       refused and its field passes unchanged, every bit of core 1 is checked,
       the stream completes, the drain request is held until the late
       acknowledge, and a later join of core 0 is granted and checked.
     - review S4 and S1, drain timeout behind a held header
   * - ``sweep_bus_reset_capture``, ``sweep_tile_ctl_reset_capture``
     - one reset alone, at every cycle offset from the fall of scan enable
       before the first capture of core 0 to the first shift after that
       capture (measured on a capture without a reset) plus four cycles, 20
       offsets at seed 1, each followed by a new test on both tiles checked
       bit for bit with two captures per tile and both tiles restored. The
       port checks of the four-phase pairs hold throughout, so the OCC request
       never falls before its acknowledge outside a tile-control reset. After
       a tile-control reset both tests must end with the fail flag. The offsets
       must meet a waiting OCC request, a high OCC acknowledge and the settle
       time with no capture. Runs with ``+cycles=2000000``.
     - review S3, corner case of a reset in a capture window
   * - ``second_test_ring``
     - a compare test to its end, then a second test on the same cores whose
       first pattern has corrupted channel bits. Every chain load at capture is
       compared with the clean stimulus run from a cleared ring, and only the
       corrupted pattern may differ.
     - review R2
   * - ``first_config_reset_epoch``
     - after each bus reset, DATA before any CONFIG (stale), then the first
       CONFIG with epoch 0, a middle epoch and epoch 7, each applied by DATA
       with no configuration epoch error
     - review M8
   * - ``late_acks``
     - a drain timeout and an isolation timeout at a join, each refused, the
       request held until the late acknowledge and released, then a join that
       is granted
     - review S5
   * - ``tile_ctl_reset_mid_test``
     - tile-control reset alone while shift words flow, with the bus domain
       running. Requests, permit and scan enable drop, no tile reset is asked
       for, and a new test after it is checked bit for bit.
     - review S5, reset of one domain alone
   * - ``lbist_signature``
     - one run per case of ``+lbist_cases=FILE`` on alternate cores, and one with
       a wrong expected value. Writes to the run registers during a run are
       refused. Checks signature, pass, done, busy, owner, ``ERR`` bit 8 and
       ``irq_o``, the drain, one isolation and one tile reset per run and ``P``
       captures, then a stream test on the same tiles.
     - Logic BIST run, result and restore, register write refusal
   * - ``lbist_mixed``
     - a run on core 0 while the last core runs a stream test checked bit for
       bit. At 16 cores the other tiles run inference and must see no drain,
       isolation, scan enable, shift or capture.
     - LBIST beside stream traffic, excluded tiles
   * - ``owner_race``
     - START on core 0 and the CRC word of a stream CONFIG naming core 0, the
       CRC word delayed 0 to 31 cycles from the start of the START write. Exactly
       one of accepted and refused, both orders seen, and the stream test that
       follows is checked bit for bit. An accepted run keeps the tile isolated
       into the stream test and leaves the fail flag set.
     - review M6, ownership
   * - ``diag_log``
     - compare sets given as ``+diag0=FILE`` and ``+diag1=FILE`` with wrong
       expected values at chosen shift words, then the count and the four
       entries against the model and the file, and a log clear
     - first-fail log and its clear
   * - ``launch_basic``
     - staging registers written and read back, ``LAUNCH`` with the empty DATA
       packet from an idle tester, ``LAUNCH_STATUS`` and ``EPOCH`` with the
       source bit set, no launched word at the egress, stream DATA of the
       launched epoch checked bit for bit, then a stream CONFIG and DATA that
       replace the launched layout
     - configuration staging, launched packets
   * - ``launch_refusals``
     - ``LAUNCH`` behind a pending tester CONFIG (refused, ``ERR`` bit 10, the
       tester layout applies to its DATA), ``LAUNCH`` with the active epoch
       (refused), and a launch held behind a slow DATA packet while a second
       ``LAUNCH`` and every staging register are written. Those writes must
       answer with an error and change nothing, and the held launch must use
       the values it found.
     - review S6, launch refusals
   * - ``launch_race``
     - ``LAUNCH`` written with a stream CONFIG stopped after each of its words
       but the last. The launch is refused and the tester's CONFIG and DATA
       survive. Then ``LAUNCH`` without the DATA packet just before a stream
       CONFIG, which goes first and whose pending set the stream CONFIG
       replaces. DATA of the launched epoch is then stale.
     - review S6, ingress insertion point
   * - ``epoch_lost_replacement``
     - layout A in force partway into every core's test, CONFIG E2 pending,
       then a CONFIG E2 with another layout of the same frame length and a bad
       CRC word, DATA E2, DATA of the retired E1 and DATA of E1 with another
       frame length. Then a new layout E3 and the same loss with the
       replacing CONFIG's header corrupted and a SYNC. After each loss no
       tile may shift or capture, no tile of an active core may reset, every
       active tile stays isolated, and ``ERR`` bit 11,
       ``EPOCH.ACTIVE_RETIRED``, ``STALE_CNT`` and the interrupt of bit 11
       follow the model. A new epoch then continues every
       test, and every tile's chains are compared with the model before the
       cores leave, including the shifts that no capture has checked.
     - epoch losses, retired sets, no layout mismatch on a retired epoch
   * - ``epoch_active_config``
     - a CONFIG with the active epoch and another layout, DATA of that epoch
       at both frame lengths, then a second CONFIG with the retired epoch,
       which commits nothing and raises no layout lost event. Same checks as
       above.
     - CONFIG with the active epoch
   * - ``epoch_lost_wraps_active``
     - active E1, CONFIG E2 with a bad CRC, DATA E2, CONFIG E1 with a bad CRC,
       DATA E1 at both frame lengths, then the same with the last CONFIG E1
       good. Same checks as above.
     - two losses that wrap back to the active epoch
   * - ``epoch_header_sync``
     - a DATA header with a bad check code, the SYNC that ends the search,
       DATA of the old active epoch, then at width 8 two stray bytes before a
       second broken header, which finds nothing left to retire. The next
       layout turns the last core off, judged against the retired set, and
       the one after brings it back with a new test.
     - search after a header error
   * - ``epoch_launch_loss``
     - a launched layout active while the stream loses a DATA header and a
       CONFIG: stream DATA of the launched epoch is still processed. A LAUNCH
       over a stream pending set is refused and accepted once a lost CONFIG
       has dropped that set. A launched pending set survives a stream search
       and still refuses a LAUNCH. A launched CONFIG with an illegal width
       retires the launched layout, after which a LAUNCH with the retired
       epoch is refused, and under a stream layout it leaves that layout in
       force. A LAUNCH during a search over a stream pending set is refused,
       because the loss comes with the SYNC, and one without a pending set is
       applied and outlives the SYNC. Every tile's chains are compared with
       the model before the cores leave.
     - losses of each source, launch refusals by the tracker
   * - ``epoch_launch_race_loss``
     - a stream CONFIG pending, then ``LAUNCH`` written inside a second stream
       CONFIG with a bad CRC word, stopped after each of its words but the
       last. The tracker has dropped the pending set by the time the launch
       is decided, so the launch goes in and its layout applies. Then a bus
       CONFIG with a launched epoch, which is rejected as a loss of the stream
       and leaves a launched pending set in force.
     - ingress tracker and loss in the same packet, source of a rejected
       CONFIG
   * - ``epoch_dropped_join``
     - the last core off, then a CONFIG that names it: its tile must be
       isolated and ``CORE_STATUS`` bit 8 set. A lost CONFIG drops that
       pending set, the tile is restored, bit 8 falls, and a later layout joins
       the core with a new test.
     - a dropped pending set that had prepared a tile
   * - ``disagree_fault``
     - the verdict tag on the beat from node 0 to node 1 is forced to apply on
       an active DATA header, and ``ERR.DISAGREE`` is checked. The force is the
       only place where the bench names a signal inside the design, and the
       verdict's encoding is taken from the name of the value seen on an
       applying header.
     - epoch protocol, node disagreement
   * - ``sweep_bus_reset_steps``, ``sweep_tile_ctl_reset_steps``
     - one reset alone while core 0 is held in a step of its tile controller
       by its tile model (drain or isolation acknowledge held low at a join,
       tile reset acknowledge held low under the request or held high after
       it, isolation or drain acknowledge held high in the release), at three
       offsets per step from the first cycles of the step to 80 cycles into
       it. A new test of core 0 is asked for right after the reset, while
       the step is still held. After a bus reset the raised requests stay up
       until their acknowledges and are released in order, with no isolation
       after a cut drain and no tile reset after a cut join, a restore goes on
       with exactly one tile reset, and the new test starts only once the
       tile is idle. After a tile-control reset every request is down by the
       fourth edge, no request rises before every acknowledge of the tile has
       been low, no tile reset is asked for, and a cut join is served again.
       Every test that runs is checked bit for bit and counted in tile resets
       and captures. Each round compares ``CORE_STATUS`` and the other
       registers with the model. Acknowledges held past the
       isolation or tile reset timeout must set ``RESTORE_TIMEOUT`` and get
       the waiting test refused (a join served again after a tile-control
       reset is refused by its own isolation timeout), and a test on both
       tiles ends the sweep. The order of every release is checked
       throughout.
     - tile control (Resets, Test sequence, Timeouts and errors), reset of
       one domain alone, cover points ``cg_reset_tile``
   * - ``drain_ack_stuck_join``
     - the last core's drain acknowledge rises in Idle and stays up. A join
       asked for before the drain timeout waits, and ``CORE_STATUS`` reads no
       refusal 200 cycles before the timeout and ``REFUSED`` with
       ``STRAY_ACK`` 100 cycles after it. The drain is never requested.
       After the fall a join is granted. A second stuck acknowledge falls
       before its timeout, and the join waiting on it is granted and checked
       with no status bit.
     - tile control (Timeouts and errors), stuck acknowledge at a test
       request
   * - ``drain_ack_lost_permit``
     - core 0's drain acknowledge falls under the permit for 40 to 120 cycles
       while it shifts, and the test goes on with no status bit. In the next
       test it falls in the first pattern and stays low past the drain
       timeout. The test goes on to its end, the restore resets the tile and
       releases the isolation, the drain request is held until the
       acknowledge returns, and ``RESTORE_TIMEOUT`` is set. Every bit of both
       tests and of a third test is checked.
     - tile control (Test sequence, Timeouts and errors), lost acknowledge
   * - ``tile_rst_ack_stray``
     - a tile reset acknowledge with no request: in Idle past the tile reset
       timeout (``STRAY_ACK`` set, not before the timeout, and a join
       then refused with no drain, isolation or tile reset request), under
       the permit for 40 to 100 cycles (no status bit), and under the permit
       from the third pattern past the timeout into the restore (the test goes
       on and ends well before the timeout, which then falls in the restore
       and sets ``RESTORE_TIMEOUT`` with ``TILE_PHASE`` at 2, the isolation is
       kept and the tile reset is asked for only after the acknowledge falls,
       exactly once).
     - tile control (Timeouts and errors), stray acknowledge
   * - ``occ_ack_stray``
     - an OCC acknowledge with no request: in Idle past the OCC timeout
       (``OCC_TIMEOUT`` alone, not before the timeout, and a join then
       refused), in Idle for 120 to 200 cycles with a join waiting (no drain
       request while it is high, then granted), and under the permit in the
       shift words of a pattern for 60 to 200 cycles (no OCC request while it
       is high, every capture made and checked, no status bit).
     - tile control (Captures, Timeouts and errors), stray acknowledge
   * - ``lbist_final_drop``
     - core 0's isolation acknowledge drops for 6 cycles, placed 0 to 9 shifts
       before the final shift of an LBIST run of the fewest patterns in
       ``+lbist_cases=FILE``. The tile's shift count tells which word was held
       off. A run with no word held off passes against the pattern tool and
       the model. A held-off run ends with done, pass low and the fail flag
       clear, and no shift reaches the tile after the drop. The final word
       and an earlier word must each be held off at one offset at least, and
       every next run passes, which needs the end marker of the aborted run.
       A clean run and a stream test follow.
     - core slice (Scan held off), the LBIST controller leaving its drain
       step to send the end marker
   * - ``timeout_drain``, ``timeout_iso``
     - core 0 joins alone with a fabric (or power controller) latency set
       well inside or well past ``DRAIN_TIMEOUT`` (``ISO_TIMEOUT``) at counts
       of 200, 50 with ``TIMEOUT_SCALE`` 3, 50 and the minimum of 2. A join
       past the timeout is refused and its release times out too, which sets
       ``RESTORE_TIMEOUT``. The default timeouts would grant every one of
       these joins. Every register is compared with the model after each
       round.
     - Registers (Tile timeouts), tile control (Timeouts and errors)
   * - ``timeout_reset``
     - core 0 runs a test whose tile reset takes well inside or well past
       ``RESET_TIMEOUT`` at a count of 100, and at the minimum of 2.
       ``RESTORE_TIMEOUT`` is set exactly when the tile reset is late.
     - Registers (Tile timeouts), restore timeout
   * - ``timeout_occ``
     - ``OCC_TIMEOUT`` at 40, where every capture is made and checked, and at
       the minimum of 2, where the first capture times out, the test ends
       with an error and ``OCC_TIMEOUT`` and the fail flag are set.
     - Registers (Tile timeouts), OCC timeout
   * - ``timeout_refused_write``
     - writes of 0, 1 and ``0xFFFF0001`` to every count register end with
       ``PSLVERR`` and change nothing, ``0x00030002`` is taken as 2 and
       ``0xA5A5FFFF`` as 65,535, and every ``TIMEOUT_SCALE`` value is taken. A
       refused write leaves a drain wait at its old count, and a bus reset
       returns every reset value.
     - Registers (Tile timeouts, refused writes)
   * - ``timeout_write_running``
     - ``DRAIN_TIMEOUT`` is lowered from 4,096 to 100 while core 0's join
       waits 334 cycles for its drain acknowledge. The join is granted with
       the count it began with, the release of that test takes the new count
       and times out, and the next join is refused.
     - a wait keeping the timeout it began with
   * - ``timeout_params``
     - run with the bench's timeout parameters passed to the top
       (``-GTimeoutScale=1 -GDrainTimeout=300`` and the other three). The
       registers come out of reset with the parameter values, a drain at half
       the timeout is granted and one at one and a half times it is refused,
       where the default timeout would grant it, and a bus reset returns the
       parameter values. A simulator row only, because a Verilator bench is
       built once per core count with the default parameters.
     - Interface (Parameters), Registers (Tile timeouts)
   * - ``stray_ack_status``
     - the last core's drain acknowledge rises in Idle and stays up past a
       drain timeout of 100. ``STRAY_ACK`` and ``ERR`` bit 12 are set, not
       ``RESTORE_TIMEOUT`` or ``ERR`` bit 7, and ``irq_o`` follows
       ``IRQ_EN`` bit 12 alone and not bit 7 alone. A write of 1 clears it.
     - Registers (``STRAY_ACK``), tile control (stray acknowledge event)
   * - ``capture_refused_status``
     - core 0's isolation acknowledge drops after the last shift of its
       second pattern, with 12 settle cycles, so the capture is asked for
       with the acknowledge low under the permit. ``CAPTURE_REFUSED``,
       ``FAIL`` and ``ERR`` bit 13 are set with the interrupt of bit 13
       alone, no capture reaches the tile, and the test ends with an error.
     - Registers (``CAPTURE_REFUSED``), tile control (capture refused event)
   * - ``restore_phase_poll``
     - with ``RESET_TIMEOUT`` at 100, the tile reset acknowledge of core 0 is
       held low. ``CORE_STATUS`` is polled for 1,500 cycles after the test
       and never reads idle (``OWNER`` and ``TILE_PHASE`` 0), while it shows
       phase 2 and ``RESTORE_TIMEOUT``. Once the acknowledge comes, the first
       idle read shows ``RESTORE_TIMEOUT``, and so does the first idle read
       after a restore whose tile reset takes 172 cycles.
     - Registers (``TILE_PHASE``), tile control (Phase)
   * - ``fail_clear_error_wait``
     - core 0's isolation acknowledge drops for 8 cycles in the shift words
       of its second of six patterns, so its test ends with an error and sets
       ``FAIL``. A ``FAIL`` clear written while the sequencer waits in its
       error state, with the test's packets still flowing, sticks through
       the rest of the packets and the end marker.
     - core slice (Scan held off, the fail flag set on the error event)
   * - ``rejoin_stale_permit``
     - core 0 runs a test to its end, then in four rounds joins, leaves after
       0 to 3 idle cycles behind its last DATA packet, and joins again 2 idle
       cycles behind the leaving layout, every word at one per cycle and with
       fixed handshake delays. A rejoin whose pending set names the core
       before the slice has drained must run in the same isolation with no
       tile reset, drain or isolation release in between. Any other rejoin
       must see the tile reset, the release and a new isolation. From one
       idle cycle on, the rejoin must be restored with its CONFIG header at
       the port before the tile reset begins. Every egress word, register
       and capture is compared with the model, and each shift must fall in
       an isolation that has not been reset.
     - Epoch protocol (Joining and leaving), core slice (Tile-controller
       outputs)
   * - ``rejoin_stale_permit_wide``
     - ``rejoin_stale_permit`` with 64-bit fields, two frames per round, 7
       idle cycles before the rejoin and other handshake delays
     - as ``rejoin_stale_permit``
   * - ``rejoin_random``
     - 40 rounds (``+rounds=N``) in which core 0 joins with a random mode,
       mask reload, field and handshake delays, and leaves within 3 idle
       cycles of its last DATA packet or after the egress has drained, with
       0 to 8 idle cycles before the next join. The watcher of
       ``rejoin_stale_permit`` judges every rejoin. The run prints the
       carried-over and restored rejoins and fails unless each kind occurs
       at least once, with at least one restored rejoin whose header reached
       the port before the tile reset began.
     - as ``rejoin_stale_permit``

Throughput and reconfiguration tests
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

These tests run at ``NumCores`` = 16 and measure at the ingress port from the
port sampler's record, while every egress bit is still checked against the
model. In the measured windows the tester has a word valid in every cycle, and
a test fails if the record shows a cycle without one.

The payload share is taken over the cycles from the one in which the first
transfer of the first DATA header is taken to the one in which the last CRC
word of the last frame is taken. A cycle with ``in_valid_i`` high and
``in_ready_o`` low is a stall cycle. Stall cycles are counted per pattern (the
pattern of the frame at the ingress in that cycle), and up to 16 of them per
pattern are excluded as capture stalls. The share is the number of cycles that
take a payload word divided by the window less the excluded cycles.

The reconfiguration gap is the number of cycles from the one that takes the
last transfer of the old layout's last payload word to the one that takes the
first transfer of the new layout's first payload word. The frame's CRC word
and the next header lie between them, so a change with no hold measures 3
cycles at 32-bit width, 5 at 16-bit width and 9 at 8-bit width.

.. list-table:: Throughput and reconfiguration tests
   :header-rows: 1

   * - Test
     - Stimulus and checks
     - Covers
     - Figure printed
   * - ``payload_share``
     - the intended compare layout (16 fields of 168 bits, 84-word frames) with
       mask reload, 200 patterns and the unload pattern in packets of 255
       frames, the CONFIG sent and every permit granted before the window.
       Fails below 97 %.
     - payload share target, review M2
     - payload and stall cycles, excluded cycles, share
   * - ``payload_share_noreload``
     - as ``payload_share`` with mask reload off (38-word patterns)
     - payload share target, review M2
     - as above
   * - ``reconfig_gap``
     - dense layouts of 16-bit stream and 24-bit compare fields at widths 8,
       16 and 32. At each width every node joins once and leaves once (node
       ``c`` joins, then node ``c + 2`` leaves), with the next CONFIG sent
       ahead of the last packet of the old layout, which lasts at least 200
       cycles. Cores that stay keep their streams across the change. Fails
       above 32 cycles.
     - reconfiguration target, review S1
     - largest gap per width, joining and leaving
   * - ``full_rate_widest``
     - every core with a 64-bit stream field, then a 240-bit compare field,
       each at three offsets and field gaps, with mask reload. From 200 words
       after the header to the end of each packet, consecutive words must be
       taken at the ingress and sent at the egress in consecutive cycles (every
       word of these packets leaves the egress, so word ``n`` in is word ``n``
       out).
     - node throughput, review M1 and M3
     - steady words, cycles lost at each port, latency through the ring
   * - ``end_empty_data``
     - a mixed stream and compare test on every core, ended by a CONFIG with
       no record and a DATA packet with a frame count of zero. Each tile must
       be released (drain and isolation low, scan enable low) with exactly one
       tile reset, the empty layout active and nothing pending.
     - end of a test, review M4
     - cycles from the empty packet at the egress to the last tile released
   * - ``width_change_excluded``
     - tiles 3 and 12 are in no layout while the others run a mixed test
       through widths 32, 8, 16 and 32 and a layout change at 16. The port
       sampler fails the test when an excluded tile sees scan enable, shift,
       an OCC, drain or isolation request, or when any tile's isolation
       request falls with scan enable high, and the excluded tiles must make
       no shift and no isolation.
     - corner case of a width change with an excluded tile, invariant on
       isolation
     - events seen at the excluded tiles
   * - ``stale_config_16``
     - compare layouts on all 16 cores: an unknown epoch right behind a CONFIG,
       old-epoch DATA right ahead of and right behind a CONFIG, the pending
       epoch with a wrong frame length, active-epoch DATA with a layout
       pending, and a stale packet between two CONFIG packets. The stale
       packets sent must equal ``STALE_CNT``, and no stale packet may shift a
       tile.
     - corner case of a stale packet next to a new configuration at 16 tiles
     - stale packets sent and counted

``+patterns=N`` sets the pattern count of the two payload share tests (200 by
default). The whole 200-pattern set takes about 12 minutes in the simulator,
so the simulator's regression rows run 20 patterns and only the figures in the
table below come from the full set. With 7 shift words per frame and no mask
reload, the first shift word of a pattern arrives exactly one frame after the
last shift word of the one before, so the capture is hidden in both payload
share tests and no stall cycle is seen.

.. list-table:: Measured figures, ``NumCores`` = 16, seed 1, the simulator
   :header-rows: 1

   * - Figure
     - Target
     - Measured
     - Test
   * - payload share, compare mode, mask reload, 200 patterns
     - at least 97 %
     - 98.819 % (118,188 payload cycles in 119,601, no stall cycle, none
       excluded)
     - ``payload_share``
   * - payload share, compare mode, no mask reload, 200 patterns
     - at least 97 %
     - 98.818 % (91,728 payload cycles in 92,825, no stall cycle, none
       excluded)
     - ``payload_share_noreload``
   * - reconfiguration gap, largest of 32 changes per width
     - 32 cycles
     - 9 cycles at 8-bit, 5 at 16-bit and 3 at 32-bit width, the same for a
       joining and a leaving core, every bit matching the model
     - ``reconfig_gap``
   * - words lost at widest fields, 6 layouts, 6,652 steady words
     - none
     - none at the ingress or the egress, latency through the ring 231 to 280
       cycles
     - ``full_rate_widest``
   * - tile release after an empty DATA packet
     - every tile released with one tile reset
     - all 16 released 63 cycles after the packet left the egress
     - ``end_empty_data``
   * - scan or handshake activity at excluded tiles
     - none
     - none
     - ``width_change_excluded``

Sequencer unit tests
~~~~~~~~~~~~~~~~~~~~

Behind the node the sequencer's own limit of 8 owed responses can never be
reached, because the node holds back shift words at the same count. These
tests drive the sequencer with the decompressor and the compactor on their
own (see Sequencer testbench), with a node stand-in that offers words whenever
it has them.

.. list-table:: Sequencer tests
   :header-rows: 1

   * - Test
     - Stimulus and checks
     - Covers
   * - ``seq_random``, ``seq_random_s2``, ``seq_random_s3``
     - random segments of stream and compare patterns, cut patterns, end
       markers and restarts, random backpressure at both ports, random
       settle, capture errors. Every response word, chain input, tail and
       scan port event against the model.
     - Core slice, Pipeline, Sequencer and Scan port timing
   * - ``seq_credit``
     - word valid in every cycle and long response stalls, so a word waits
       with 8 responses owed for at least 20 cycles
     - the queue bound of 8 owed responses, mask and init words taken with
       credit left
   * - ``seq_full_rate``
     - both ports at full rate, whole patterns
     - one word per cycle within a pattern, at most 4 responses owed
   * - ``seq_capture_error``
     - capture errors in 40 % of the requests
     - Capture error: zero answers, no scan activity until an end marker
   * - ``seq_scan_allow``
     - scan allow dropped for one cycle between shift words, and inside
       capture windows before the answer
     - Scan held off: the error state on the next edge, zero answers, and a
       harmless drop in a capture window
   * - ``seq_reset``, ``seq_reset_short``
     - bus resets of 2 to 5 edges, and of one edge, during scan, with
       responses owed and with a capture request up
     - Bus-domain reset

Each runs in the simulator, and each but ``seq_random_s2`` and
``seq_random_s3`` also in Verilator, with the prefix ``vl_``.

Tile controller unit tests
~~~~~~~~~~~~~~~~~~~~~~~~~~

A test request reaches its own limit ``L`` only when the acknowledges keep
every handshake busy without letting a wait time out, which the tile models of
the top-level bench never do. These tests drive ``cpn_tile_ctl`` alone from
``dv/tile/tb_tile_ctl.sv`` (filelist ``dv/tile/tile_ctl.f``, top
``tb_tile_ctl``). The bench reads the outputs and drives the inputs at the
falling edge, and it toggles two acknowledges out of step, each high for less
than its timeout, or holds the OCC acknowledge high with an OCC timeout above
``L``. Every expected cycle is counted from the first cycle of the request's
wait, with ``L`` computed as in Tile control, Timeouts and errors.

.. list-table:: Tile controller tests
   :header-rows: 1

   * - Test
     - Stimulus and checks
     - Covers
   * - ``tile_ctl_limit``
     - a request in Idle behind toggling or held acknowledges, at eight
       settings from ``L`` = 30 (every timeout 2 cycles, settle 0) through
       the reset values to the largest register values (``L`` = 2,621,435).
       The refused event must come in wait cycle ``L + 1`` and ``refuse_o``
       rise in cycle ``L + 2`` and stay high until the request falls, with
       neither earlier, no grant, no tile request and no other event.
     - the request's own limit, and a wait that keeps the ``L`` of the cycle
       before it began when the settings change in that cycle or in the first
       cycle of the wait
   * - ``tile_ctl_limit_drain``
     - every synchronized acknowledge falls first in wait cycle ``L - 1``,
       ``L`` or ``L + 1``, at two settings
     - Drain in the cycle of the limit wins, with grant and restore after
       it, and a refusal one cycle later holds the request out of Drain
   * - ``tile_ctl_limit_reset``
     - a request already up when the tile-control reset ends, with toggling
       acknowledges and other settings in reset and after the first cycle
     - the wait starting in the second cycle after the reset with the ``L``
       of the first

Each runs in the simulator and in Verilator, with the prefix ``vl_``.

Probe tests
~~~~~~~~~~~

The probe tests combine stimulus that the tests above apply one at a time.
Each draws everything from its seed, runs 12 epochs back to back by default
(``+epochs=N``) and checks every egress word, every tile event and the chains
against the model. Every fourth epoch the stream is left to go quiet, and the
chains, ``ERR``, ``EPOCH``, ``STALE_CNT``, ``CRC_CNT``, every ``CORE_STATUS``
and every diagnosis log are compared with the model before the log is
cleared. The same checks end the test.

An epoch is one of four layout kinds: an ordinary random layout, the smallest
(a one-word frame with 8-bit fields on byte boundaries, or one 24-bit compare
field), the largest (fields of 64 and 240 bits, the last one ending at the
last bit of a frame of up to 512 words) and one with every core off, applied
by an empty DATA packet. The bus width changes between packets. The egress
ready is drawn in bursts between 30 and 100 % with stretches of no ready at
all, up to 1,500 cycles long (4,000 in ``probe_compare_stall``, set by
``+max_stall=N``). With the percentage ``+inject=N`` (default 12) each packet
is preceded by one of: a DATA packet with a frame length one word off, a
DATA packet of an epoch nobody holds, an empty DATA packet, a width change, or
a header of no packet type followed by SYNC, which retires the stream layout
and ends the epoch. With the same percentage a DATA packet carries a bad frame
CRC, a CONFIG packet is first sent with a bad CRC or a bad check code and then
again intact, a stale DATA packet follows a new CONFIG packet at once, and a
``WIDTH`` write is made while a DATA packet is partly through the ingress (the
rest of the packet keeps the old width).

While the DATA packets flow, an APB process writes and reads back ``IRQ_EN``
and ``CORE_SETTLE(0)``, reads ``ID`` and ``WIDTH``, and writes an LBIST run
register of a core that the stream owns, which must be refused and set
``WRITE_REFUSED``. A TAP process writes and reads back
``CORE_SETTLE(NumCores-1)``. In a third of the epochs of ``probe_traffic`` the
new layout comes from the staging registers. Once everything of the old
layout's apply has left the egress, ``LAUNCH`` is written while DATA packets
of the old layout keep arriving, and no CONFIG packet is sent until
``LAUNCH_STATUS`` is decided. The wait is needed because the ingress decides
a launch against the layouts it has seen itself, which may trail the words
that the port has already taken. Every packet boundary of that stretch then gives
the same sets, so the model takes the launched packet at the next boundary it
sees and predicts ``LAUNCH_STATUS``.

.. list-table:: Probe tests
   :header-rows: 1

   * - Test
     - Stimulus beyond the common one
   * - ``probe_traffic``
     - stream and compare fields, launches beside DATA packets
   * - ``probe_compare_stall``
     - compare fields only, random compare masks and X-heavy tiles, longer
       stalls, no TAP process and no launch
   * - ``probe_resets``
     - at most one reset per epoch at a random packet: ``presetn_i`` alone with
       a write in the first cycle after it, ``trst_ni`` alone with a TAP read
       right after it (with or without a TAP write cut), ``rst_ni`` alone
       followed by accesses from the first cycle after it, or
       ``tile_ctl_rst_ni`` alone, after which the responses of the cores in a
       test are not predicted until a layout turns them off
   * - ``probe_settle_race``
     - ``CORE_SETTLE(0)`` written every 0 to 60 cycles with values from 2 to
       15 while 12 patterns shift. Each scan enable stretch before a first
       shift and before a capture request is measured at the ports and must be
       at least the smallest value in force over the stretch.
   * - ``probe_settle_lower``
     - ``CORE_SETTLE(0)`` set to 15, and lowered to 2 between 0 and 40 cycles
       after each capture request of core 0, then raised again after the first
       shift, with the same port measurement
   * - ``probe_width_split``
     - ``WIDTH`` written while a DATA packet is partly through the ingress,
       for every pair of widths, with cuts from behind the header to the last
       word, with and without a bad frame CRC, the egress running
   * - ``probe_width_backlog``
     - the same write with the egress held low until the block is full, the
       tester handing over the packet head while the egress takes two words
       every 100 cycles. Every other round cuts the packet right behind its
       header.
   * - ``probe_width_header``
     - one such write right behind a DATA header, with the block full or with
       the egress running (``+from=W``, ``+to=W``, ``+stall=0`` or ``1``)

Ten seeds of each random probe test were run in the simulator at 2 cores
(``+epochs=12``, about 20 to 30 s each), and one seed each of
``probe_traffic`` with 30 epochs and ``probe_resets`` with 24. Apart from the
faults below, no egress word, register, chain or tile event differed from the
model. A ``WIDTH`` write right behind a DATA header with the block full loses
the packet and stops the stream (first seen as a hang of
``probe_compare_stall`` seed 9, reduced to ``probe_width_backlog``). A
``CORE_SETTLE`` write during a settle count trips the design's own settle
assertions, in about a quarter of the random runs. The failing rows are named
in the known-issues list.

In Verilator at 2 cores ``probe_traffic``, ``probe_resets`` and
``probe_width_backlog`` run with seed 1 in the regression (about 7 s each),
where the draws differ from the simulator's, and pass. Outside the list, 15
Verilator seeds each of ``probe_traffic``, ``probe_compare_stall`` and
``probe_resets``, 10 of ``probe_traffic`` and 15 of ``probe_resets`` with
``+slow_tiles +all_epochs +words_max=24`` and 30 to 40 epochs, and 15 of
``probe_compare_stall`` with ``+slow_tiles +all_epochs`` and 20 epochs were
run. Ten of these stopped at the design's settle assertions, and one
(``probe_compare_stall`` seed 39 with those switches) lost a SYNC word's
upper half and the stream after a ``WIDTH`` write right behind a DATA header,
the fault of ``probe_width_backlog``. The others passed.

Three switches widen the random tests without changing what the default
seeds draw: ``+all_epochs`` takes stream epochs 0 to 7 in turn (1 to 7
without it), ``+words_max=N`` caps the shift words per core and epoch (140
by default, so a small value gives epochs of one or two packets), and
``+slow_tiles`` draws drain acknowledges of up to 600 cycles and isolation
acknowledges of up to 60 for each tile. In ``probe_resets``,
``+reset_only=N`` gives reset kind ``N`` every time (0 ``presetn_i``, 1
``trst_ni``, 2 ``rst_ni``, 3 ``tile_ctl_rst_ni``).

The coverage list runs ``probe_traffic``, ``probe_compare_stall``,
``probe_resets``, ``probe_width_split`` and ``probe_width_header`` with seed 1,
and ``probe_resets`` with ``+slow_tiles +all_epochs +words_max=24
+epochs=30`` and seeds 30 and 33, whose tile-control resets fall while a tile
waits for its drain or isolation acknowledge, in its tile reset handshake and
while its drain is released, and with ``+reset_only=2`` and seeds 50 and 55,
whose bus resets fall while a tile waits for its drain acknowledge and while
its drain is released.

``+trace`` prints each ``WIDTH`` and ``CORE_SETTLE`` write, each DATA packet,
the port states every 20,000 cycles and, between ``+trace_from=NS`` and
``+trace_to=NS``, every egress word checked, and ``+settle_fixed`` writes the
reset value in place of each random ``CORE_SETTLE`` value without changing
the random draws.

Running
-------

The bench is built from ``dv/tb/tb.f`` with ``tb_top`` as the top module and
``-GNumCores=N``. The simulator runs it with the random two-state start of
``cpn_top`` (the make include gives the command). With Verilator:

.. code-block:: sh

   verilator --binary --timing --assert -Wno-fatal --x-assign unique \
     --x-initial unique dv/tb/bench.vlt -f dv/tb/tb.f --top-module tb_top \
     -GNumCores=2 -Mdir build/tb/vl -o sim
   build/tb/vl/sim +verilator+seed+1 +verilator+rand+reset+2 +test=smoke

The configuration file ``dv/tb/bench.vlt`` keeps the large units of the design,
the tile model and its capture function as modules of their own instead of
letting Verilator flatten them into every instance. The tile model takes its
core index as a port rather than a parameter, so all tiles share one module,
and ``tile_capture`` computes the capture function with shifts and masks over
the whole 8192-bit state rather than one assignment per flop. With these the
16-core bench of ``make test`` is built from about 62 MB of C++, where the
flattened bench needed about 307 MB.

Pattern files are written by the pattern tool into a build folder before the
``pattern_sets`` test, for example with ``write-set --mode compare
--mask-reload 1 --patterns 4``. A file whose comment names the X-heavy capture
function switches that core's tile model to it.

Continuous integration
~~~~~~~~~~~~~~~~~~~~~~

``.ci/run`` installs what it uses, writes the pattern sets, and runs lint,
elaboration, the regression, the 200-pattern payload-share runs, coverage, the
formal proofs and the mutants. Every step fails CI when it fails. Lint,
elaboration and coverage count once each, every row of the regression and of
the payload-share list once, every proof once and every mutant row once, and
the last line gives the sums as ``N passed, N failed``. ``--jobs N`` sets the
number of cores it plans for, the number of processors by default.

The regression builds every Verilator bench, so the payload-share and coverage
steps start after it and find the builds done. The 16-core bench is the only
large build, and the lock on its folder lets no second build of it start
beside the first.

.. list-table:: Order of the steps
   :header-rows: 1

   * - Step
     - Six cores or more
     - Fewer cores
   * - lint, elaboration
     - side by side, all cores each
     - one after the other, all cores
   * - regression
     - all cores, beside the proofs and the mutants
     - alone, all cores
   * - formal proofs
     - two at a time, beside the regression
     - two at a time, after coverage
   * - mutants
     - half the cores, beside the regression
     - all cores, last
   * - payload share
     - two runs, beside coverage
     - alone, all cores
   * - coverage
     - all cores but two
     - alone, all cores

On fewer than six cores the steps run one after the other, so that every test
and every proof keeps a core of its own within its wall-clock limit.

Coverage
--------

Line and branch coverage of the RTL is measured with Verilator, because the
simulator counts none. Every Verilator bench (``tb_top`` at ``NumCores`` = 2
and 16, ``tb_node``, ``tb_seq``, ``tb_apb`` and ``tb_tap``) is built once with
``--coverage-line --coverage-user``, and the regression, ``make
payload-share`` and ``make coverage`` all run on that build. A bench is
rebuilt only when its command or a source under ``rtl/``, ``dv/`` or
``formal/`` changes, and a lock on its build folder keeps two runners from
building it at the same time. The C++ of ``tb_top`` is compiled at ``-O1``, because
its tests run three to eight times slower at ``-O0``, which costs more than the
shorter build saves. The node, sequencer, APB and TAP benches are compiled at ``-O0``,
because at ``-O1`` they take longer to compile than all their tests take to
run.

Every Verilator run of the regression writes its coverage file and a record of
its bench, seed, arguments, the contents of the pattern files it names, and
its result. ``make coverage`` takes the passed runs of the regression that
match a row of ``dv/tests/coverage.tsv`` exactly, runs the other rows, and
merges all coverage files with ``verilator_coverage``. Run on its own, it
builds and runs whatever its list needs. It writes a summary per file, the ten
least covered files and every cover point with its hit count to
``build/cov/summary.txt``, and the annotated sources to
``build/cov/annotated``. CI runs it after the regression.

The list holds every top-level test of the regression at 2 and 16 cores
(the payload share tests over 20 patterns), and every node, sequencer, APB
and TAP bench test, with the seeds and pattern files of the regression rows. Verilator
starts every state at a random value drawn from the seed.

Verilator's line points are blocks of statements (a process body, an arm of
an ``if`` or a case item). Its branch points are the two arms of every
conditional operator and the empty arm of every ``if`` without ``else``.
Only points in files under ``rtl/`` enter the figures, so testbench files are
excluded. The points of a module are merged over its instances and the
benches, but each parameter specialization keeps its own points.

The run fails when lines or branches fall below 90 %, when a cover point
that the known-issues list does not name is not hit, when a build fails, a
test does not pass, a run leaves no coverage file, a line of a coverage file
cannot be read, or the sums per file differ from the totals of
``verilator_coverage``. A listed cover point that is not hit is reported
apart, and one that is hit is reported as ready to leave the list.

Exclusions
~~~~~~~~~~

Excluded code sits between a ``/* verilator coverage_off */`` pragma, with
its reason in a comment on the same line, and a ``/* verilator coverage_on */``
pragma in the same file. The run fails when an exclusion has no reason or is
not closed.

.. list-table:: Coverage exclusions
   :header-rows: 1

   * - Code
     - Reason
   * - ```ifndef SYNTHESIS`` blocks of ``cpn_node`` and ``cpn_core_slice``
     - bookkeeping for concurrent assertions only, never synthesized
   * - ``step_matrix`` of ``cpn_crc32`` and ``header_check_matrix`` of
       ``cpn_pkg``
     - constant functions of a localparam, evaluated at elaboration
   * - ``default`` items of the state case statements of ``cpn_owner``,
       ``cpn_seq`` (pattern phase) and ``cpn_tap_fsm``
     - every value of the state enum is listed, and the state is reset to and
       loaded with listed values only

The assertion bookkeeping of ``cpn_apb_if`` (the ``pclk_i`` edge after a reset
pulse) and the ``default`` item of the bus-side state case of ``cpn_tap_if``
would be excluded for the same reasons, but carry no pragma yet, so they count
in the figures.

Cover points
~~~~~~~~~~~~

The cover points of the test plan are written in ``dv/tb/tb_cover.sv``, which
is bound into ``tb_top``. Each is an SVA cover property or a covergroup bin,
and the coverage run reports each by name from Verilator's coverage data
(covergroup bins as ``group.point.bin``). The module watches the top-level
ports, the tester's lane width and the reference model's ingress state, so
each point names an event of the specification, not a state of the design.

.. list-table:: Cover points
   :header-rows: 1

   * - Cover point
     - Event
   * - ``cg_width_mode.width_mode`` (six bins)
     - payload bits taken for a core in stream or compare mode at bus width
       8, 16 and 32
   * - ``cg_field_span8.cp_span`` (``one``, ``two``, ``three``)
     - payload bits taken at width 8 for a field that lies in exactly one,
       two or three bus words of its frame
   * - ``cg_reset_tile.reset_state`` (16 bins)
     - ``rst_ni`` or ``tile_ctl_rst_ni`` falling while a tile is in each step
       of its controller as the ports show it: idle, drain, isolate, isolated
       (granted or quiesce, which the ports cannot tell apart), capture, tile
       reset, release of isolation and release of drain
   * - ``StaleNoLayout``, ``StaleUnknownEpoch``, ``StalePendingLength``,
       ``StaleActiveLength``
     - a stale DATA header with no layout applied, with an epoch of neither
       set, or with the pending or active epoch and another frame length
   * - ``StaleBehindConfig``
     - a stale DATA header right behind the CRC word of a CONFIG packet
   * - ``LossConfigRejected``, ``LossSyncAfterHeaderError``
     - a CONFIG packet rejected while a layout is active or pending, and a
       SYNC found after a header error
   * - ``LossRejectRetiresSets``, ``LossResyncRetiresSets``
     - the layout sets retired by those two losses (not yet observable)
   * - ``LaunchRefusedPending``, ``LaunchRefusedActiveEpoch``
     - a launch refused at the ingress behind a pending layout, or with the
       active epoch, seen in ``LAUNCH_STATUS``
   * - ``LaunchWriteRefused``, ``StageWriteRefused``
     - a ``LAUNCH`` write or a staging write answered with PSLVERR while a
       launch is outstanding
   * - ``XHeavyCompareCapture``
     - a capture of a compare-mode core whose tile has the X-heavy capture
       function
   * - ``CaptureStall``
     - ``in_valid_i`` high and ``in_ready_o`` low while an OCC request is up

Measured figures
~~~~~~~~~~~~~~~~

.. list-table:: RTL coverage, ``make coverage``, 142 tests
   :header-rows: 1

   * - Figure
     - Target
     - Measured
   * - lines
     - at least 90 %
     - 97.2 % (990 of 1,019 points)
   * - branches
     - at least 90 %
     - 93.5 % (1,549 of 1,656 points)
   * - cover points of the test plan and the RTL
     - every one hit
     - 60 of 60
   * - cover properties of the RTL
     - every one hit
     - 5 of 5

.. list-table:: Ten least covered files
   :header-rows: 1

   * - File
     - Lines
     - Branches
   * - ``rtl/regs/cpn_reg_stage.sv``
     - 23 of 34 (67.6 %)
     - 12 of 16 (75.0 %)
   * - ``rtl/bus/cpn_launch.sv``
     - 41 of 54 (75.9 %)
     - 50 of 72 (69.4 %)
   * - ``rtl/node/cpn_node.sv``
     - 51 of 51
     - 120 of 136 (88.2 %)
   * - ``rtl/node/cpn_node_epoch.sv``
     - 289 of 289
     - 461 of 510 (90.4 %)
   * - ``rtl/core/cpn_core_slice.sv``
     - 64 of 64
     - 178 of 192 (92.7 %)
   * - ``rtl/bus/cpn_framer.sv``
     - 16 of 17 (94.1 %)
     - 18 of 18
   * - ``rtl/regs/cpn_regs.sv``
     - 118 of 122 (96.7 %)
     - 103 of 104 (99.0 %)
   * - ``rtl/tile/cpn_tile_ctl.sv``
     - 51 of 51
     - 57 of 58 (98.3 %)
   * - ``rtl/bus/cpn_cfg_check.sv``
     - 16 of 16
     - 28 of 28
   * - ``rtl/bus/cpn_egress.sv``
     - 18 of 18
     - 18 of 18

Every other file reaches all its points. ``cpn_crc32`` and
``cpn_phase_shifter`` hold no point.

The tests hit every width in both modes, fields within one, two and three
bus words at width 8, each reset in each tile-control step, both loss events
with a set retired, a stale DATA packet with the active epoch and another
frame length, both LAUNCH refusals at the ingress and both refused writes,
X-heavy compare captures and capture stalls.

The figures above come from one run of ``.ci/run`` pinned to six cores of a
shared machine, where the coverage step took 87 s. It took 65 of its 128 runs
from the regression and ran the other 63.

Missed points
~~~~~~~~~~~~~

The files below 90 % of branches in the table above fall short in the
instances of the 16-core bench. Verilator keeps the points of every parameter
specialization apart, so ``cpn_launch``, ``cpn_reg_stage`` and ``cpn_regs``
each count a ``NumCores`` = 2 and a ``NumCores`` = 16 copy, and
``cpn_core_slice`` and ``cpn_node`` count one copy per core index. Only the
eight 16-core rows reach the copies of the 16-core top, and none of them
writes the staging registers or ``LAUNCH``.

A run of the 2-core and unit rows of the coverage list, with the tests of the
table below added, was made with ``dv/coverage.py`` on that subset (the
16-core bench was not built for it). All 94 runs passed. They reached 545
of 547 line points (99.6 %) and 799 of 806 branch points (99.1 %), every file
at least 91.7 % of its branches, and 45 of the 58 cover points, the other 13
being the listed resets in the tile steps. Taking the 2-core copies of that run from the figures
above leaves these counts for the 16-core copies, which were not measured
apart:

.. list-table:: Branch points of the 16-core copies, by difference
   :header-rows: 1

   * - File
     - Copies
     - Branches hit
   * - ``cpn_launch``
     - ``NumCores`` = 16
     - 16 of 36, no launch at 16 cores
   * - ``cpn_reg_stage``
     - ``NumCores`` = 16
     - 4 of 8, no staging write at 16 cores
   * - ``cpn_regs``
     - ``NumCores`` = 16
     - 34 of 42
   * - ``cpn_core_slice``
     - cores 2 to 15
     - 118 of 140
   * - ``cpn_node``
     - nodes 1 to 15 and the node bench's node
     - every branch but the one arm per copy that is constant false (see
       below)

Which points of the ``cpn_regs`` and ``cpn_core_slice`` copies are missed was
not looked at, because the 16-core bench was not built. A 16-core row of
``launch_basic`` and ``launch_refusals`` in the coverage list should reach the
launch unit and the staging registers at that size. No such row was added,
because neither test has been run at 16 cores.

.. list-table:: Tests written for missed points
   :header-rows: 1

   * - Test
     - Stimulus and checks
     - Point reached
   * - ``byte_fields``
     - width 8, one-byte stream fields on byte boundaries in the first and the
       second payload word, beside a compare field over three bus words, then
       the same layout at width 16 and again at 8. Every egress word is
       compared with the model, and the captures and the restore are checked.
     - cover point ``cg_field_span8.cp_span.one``
   * - ``launch_backpressure``
     - a launch with the empty DATA packet written behind a 57-frame packet
       while the egress is ready in 2 % of cycles, so the nodes are full.
       ``LAUNCH_STATUS`` is read outstanding and then accepted as the model
       predicts, ``EPOCH`` and ``ERR`` follow the model, no launched word
       leaves the egress, and the launched layout runs with every egress word
       checked.
     - the empty DATA header of a launch waiting for the ingress
       (``cpn_launch``)
   * - ``join_withdrawn``
     - the last core joins while its fabric takes 1,200 to 1,500 cycles to
       drain, and a CONFIG without the core replaces the pending layout before
       the drain acknowledge. The drain is released after its acknowledge with
       no isolation, tile reset or status bit, the field passes unchanged, and
       a later join is granted and captures.
     - ``test_req_i`` falling in the drain step (``cpn_tile_ctl``)
   * - ``quiesce_timeout``
     - the last core's OCC never answers, its capture times out and a layout
       without the core follows. After 1,500 cycles ``RESTORE_TIMEOUT`` is
       set (it was clear before the core left) and the drain, isolation and
       OCC requests are still up. Once cleared, the bit stays clear while the
       wait goes on. A join then is refused within 3,000 cycles with the
       field unchanged. The late OCC acknowledge ends the restore,
       and a join after a layout without the core is granted and captures.
     - the quiesce wait timing out (``cpn_tile_ctl``)
   * - ``lbist_tile_refused``
     - an LBIST run on core 0 whose fabric never answers the drain request.
       ``LBIST_DONE`` and ``REFUSED`` are set with pass low, busy low and a
       zero signature, the tile is neither isolated, reset, shifted nor
       captured, and the drain request stays up until its late acknowledge.
       The next run on the core is checked against the pattern tool and the
       model.
     - a run refused by the tile controller (``cpn_lbist_ctl``)

Each of the four tests that reach an RTL point was also run in the simulator
against a copy of the RTL with a one-line fault at that point (deliberate test
bugs, kept out of the product and of the mutant table): the launch unit taking
the empty DATA header without the ingress, the drain step ignoring a falling
request, the LBIST controller staying in its request step after a refusal, and
the quiesce timeout never marked as reported. Each test failed on its fault.

.. list-table:: Points that the tests cannot reach
   :header-rows: 1

   * - Point
     - Reason
   * - ``cpn_launch``, ``StHeader`` and ``StCrc`` with the launched word not
       taken, at 2 cores
     - A launch is decided only when no beat is held between the framing
       register and ``beat_o``, and the output skid buffer's ready is a
       register. With node 0 stopped from the decision on, the buffer takes
       its second beat in the fifth cycle and reports full from the sixth, so
       of the six words of a 2-core launch only the sixth, the empty DATA
       header, can wait (it waited in ``launch_backpressure`` while the CRC
       word never did). With more records the records and the CRC word can
       wait too.
       The global word and record arm was counted once, from the random start
       state before the first reset.
   * - ``cpn_framer``, ``default`` item of the framing state case
     - every value of the state enum is listed, and the state is reset to and
       loaded with listed values only (the reason of the excluded defaults,
       without a pragma yet)
   * - ``cpn_node``, the verdict written at node 0, in the nodes of index 1
       and above
     - ``NodeId`` is a parameter, so the arm is constant false in every node
       but node 0
   * - ``cpn_tile_ctl``, the test request's own wait running out
     - The limit ``L`` is reached only when acknowledges toggle on their own
       through every wait, and the tile models answer each request once or,
       by a knob, hold an acknowledge high or never raise it. The refusal
       within ``L`` is proved by ``cpn_tile_ctl_answer`` with timeouts of
       2 cycles (Formal proofs). The tile controller's unit tests reach it
       (Tile controller unit tests), but their bench is not among the
       coverage runs.

Mutants
-------

``make mutants`` applies each row of ``dv/mutants/mutants.tsv`` whose unit is
listed in ``dv/mutants/units_ready.txt`` to a copy of ``rtl/``, ``dv/`` and
``formal/`` under ``mutants/`` of the run's build folder (``CPN_BUILD``), so
two runs with their own build folders never share a copy, and runs the row's
test on that copy in the simulator. Every named test must first pass on the
unchanged design. A row is killed only when its test prints a FAIL line,
including the cycle watchdog's, or an assertion fails. A build error, a crash
or the wall-clock limit of the test list is no kill.
``MUTANT_ARGS="--only M006"`` runs one row (ids separated by commas run
several). Each killed row names a test that was seen to kill it on its copy.
A row proved equivalent keeps the test it survived, which the run does not
start.

A row listed in ``dv/mutants/equivalent.tsv`` is not run against its test.
EQY compares instead the unit of the row in ``rtl/`` with the one in the copy,
with only the ports matched and all of them in one partition, so the unit is
compared as one sequential circuit from power-up, with its reset as an input,
and with the engine and depth the file names. Every register powers up
unknown in the unchanged unit and with any value in the copy, and the copy
must match the unchanged unit wherever the latter is known. Where the row
names late registers, every other register of the unit is made a port of
both units before the comparison. Those registers must then agree in every cycle as well,
which gives the proof engine the invariant that the two units hold the same
state but for the late registers, and only the late registers may differ for
ever. A proof that fails, ends undecided or passes its limit of 1,800 s
decides nothing, and the row stays open.

Where the unit's consumer ignores a port in some cycles, the row names a
wrapper from ``dv/mutants/equiv/`` that hides the port in exactly those
cycles, or one that joins the unit to its consumer as the design does, and
the wrapper says which rule it rests on. A row with late registers also
names a control, a killed row whose fault lies in the proof's files. The
runner applies the control's fault to its own copy and runs the same check on
it with PDR, which must end with a counterexample, or the equivalence counts
for nothing. This shows that the exposed registers, the wrapper and
the set-up can see a real fault.

A row listed in ``dv/mutants/waived.tsv`` that survives its test counts as
waived, with the reason given there, and the run fails when a block (the
network, or the scheduler under ``rtl/sched/``) has more than two waived rows.
Any other survivor fails the run unless the known-issues list names it. A row
whose line can no longer be found, an undecided proof and a build error fail
it too. The run ends with the counts in one line, ``K killed, P proved
equivalent, W waived, L listed open, F failed``, and ``.ci/run`` adds every
row but the failed ones to its passed count.

.. list-table:: Mutant results, ``make mutants``, the simulator
   :header-rows: 1

   * - Row
     - Unit
     - Test
     - Result
   * - ``M001``
     - node
     - ``node_random``
     - killed, wrong restart flag on a shift word
   * - ``M002``
     - node
     - ``node_random``
     - killed, wrong data on a beat
   * - ``M003``
     - node
     - ``node_random``
     - killed, idle low after a packet
   * - ``M004``
     - node
     - ``node_random``
     - killed, wrong pending set
   * - ``M005``
     - node
     - ``node_random``
     - killed, no progress for 20,000 cycles (bench check)
   * - ``M006``
     - ingress
     - ``top_smoke_c2``
     - killed, wrong egress word
   * - ``M007``
     - ingress
     - ``top_random_layouts_s1_c2``
     - killed, wrong frame CRC at the egress
   * - ``M008``
     - ingress
     - ``top_random_layouts_s1_c2``
     - killed, wrong egress word
   * - ``M009``
     - ingress
     - ``top_smoke_c2``
     - killed, expected egress words never came
   * - ``M010``
     - egress
     - ``top_crc_errors_c2``
     - killed, cycle watchdog
   * - ``M011``
     - core
     - ``top_compare_widths_c2``
     - killed, wrong ``CORE_STATUS``
   * - ``M012``
     - core
     - ``top_compare_widths_c2``
     - killed, wrong chain contents at capture
   * - ``M013``
     - core
     - ``top_compare_widths_c2``
     - killed, wrong chain contents at capture
   * - ``M014``
     - core
     - ``seq_credit``
     - killed, 9 responses owed (bench check)
   * - ``M015``
     - core
     - ``top_compare_widths_c2``
     - killed, wrong egress word
   * - ``M016``
     - tile
     - ``top_join_slow_drain_c2``
     - killed, cycle watchdog
   * - ``M017``
     - tile
     - ``top_tile_ctl_reset_lbist_capture_c2``
     - killed, the tile controller's check ``TcCaptureAnswerAsked`` (a
       capture answer with no capture request) after the tile-control reset
   * - ``M018``
     - tile
     - ``top_tile_ctl_reset_ack_timeout_c2``
     - killed, no restore timeout
   * - ``M020``
     - regs
     - ``apb_registers_p20000``
     - killed, APB access hung
   * - ``M021``
     - regs
     - ``apb_long_bus_reset_p20000``
     - killed, no PSLVERR in a bus reset
   * - ``M022``
     - lbist
     - ``top_lbist_signature_c2``
     - killed, LBIST done never set
   * - ``M023``
     - lbist
     - ``top_tile_ctl_reset_lbist_capture_c2``
     - killed, LBIST done too late after the tile-control reset
   * - ``M024``
     - lbist
     - ``top_lbist_mixed_c2``
     - killed, LBIST done never set
   * - ``M025``
     - diag
     - ``top_diag_log_c2``
     - killed, wrong ``DIAG_COUNT``
   * - ``M026``
     - owner
     - ``top_owner_race_c2``
     - killed, wrong ``ERR`` after a race start
   * - ``M027``
     - launch
     - ``top_launch_basic_c2``
     - killed, wrong ``LAUNCH_STATUS`` reset value
   * - ``M028``
     - launch
     - ``top_launch_basic_c2``
     - killed, wrong ``LAUNCH_STATUS`` reset value
   * - ``M029``
     - launch
     - EQY at ``cpn_reg_stage_launch``
     - proved equivalent (see Known issues)
   * - ``M030``
     - tap
     - ``tap_registers``
     - killed, register access through the TAP not done
   * - ``M031``
     - regs
     - ``apb_registers_p20000``
     - killed, the arbiter's check ``ArbApbAnsweredOnce`` (an APB answer
       while the port is not busy)
   * - ``M032``
     - node
     - ``node_stale_config``
     - killed, an event pulse the model does not expect
   * - ``M033``
     - node
     - EQY at ``cpn_node_extract_word``
     - proved equivalent (see Known issues)
   * - ``M034``
     - core
     - ``top_lbist_signature_c2``
     - killed, wrong ``CORE_STATUS`` after an LBIST run
   * - ``M035``
     - core
     - ``seq_random``
     - killed, wrong response word
   * - ``M036``
     - ingress
     - ``top_smoke_c2``
     - survived, waived (see Known issues)
   * - ``M037``
     - ingress
     - ``top_smoke_c2``
     - killed, wrong egress word
   * - ``M038``
     - launch
     - ``top_launch_basic_c2``
     - killed, an egress word the model does not expect
   * - ``M039``
     - lbist
     - ``top_lbist_final_drop_c2``
     - killed, wrong ``CORE_STATUS`` after a dropped run
   * - ``M040``
     - regs
     - ``apb_bus_reset_access_p2900``
     - killed, wrong read data in a bus reset
   * - ``M041``
     - tile
     - ``tile_ctl_limit``
     - killed, refused event 40 cycles before ``L``
   * - ``M042``
     - regs_s
     - ``sched_registers_c4``
     - killed, no PSLVERR at an unmapped address
   * - ``M043``
     - regs_s
     - ``sched_verdicts_c4``
     - killed, wrong ``PASS_CNT``
   * - ``M044``
     - regs_s
     - ``sched_smoke_c4``
     - killed, PSLVERR at a mapped register
   * - ``M045``
     - regs_s
     - ``sched_verdicts_c4``
     - killed, wrong ``LOG_COUNT``
   * - ``M046``
     - pick
     - ``sched_apb_timeout_c4``
     - killed, wrong ``STATUS`` after an APB timeout
   * - ``M047``
     - pick
     - EQY at ``cpn_sched_pick_settled``
     - proved equivalent (see Known issues)
   * - ``M048``
     - pick
     - ``sched_overdue_c4``
     - killed, wrong ``DUE``
   * - ``M049``
     - cmd
     - ``sched_abort_c4``
     - killed, ``RESULT`` ABORT where FLASH_DATA is expected
   * - ``M050``
     - cmd
     - ``sched_smoke_c4``
     - killed, cycle watchdog
   * - ``M051``
     - cmd
     - ``sched_abort_c4``
     - killed, ``RESULT`` ABORT where FLASH_DATA is expected
   * - ``M052``
     - cmd
     - ``sched_smoke_c4``
     - killed, stream or network accesses differ from the model
   * - ``M053``
     - cmd
     - ``sched_apb_timeout_c4``
     - killed, wrong ``RESULT`` after an APB timeout
   * - ``M054``
     - cmd
     - EQY at ``cpn_sched_cmd``
     - proved equivalent (see Known issues)
   * - ``M055``
     - cmd
     - ``sched_return_errors_c4``
     - killed, wrong ``RESULT`` after a return fault
   * - ``M056``
     - dma
     - ``sched_dma_resets_w32``
     - killed, wrong word data after a reset
   * - ``M057``
     - dma
     - ``sched_dma_random_w64``
     - killed, cycle watchdog
   * - ``M058``
     - dma
     - ``sched_dma_random_w32``
     - killed, cycle watchdog
   * - ``M059``
     - dma
     - ``sched_dma_random_w64``
     - survived, waived (see Known issues)
   * - ``M060``
     - rewrite
     - ``sched_rewrite_basic``
     - killed, the rewriter's check ``OutHeaderCode``
   * - ``M061``
     - rewrite
     - ``sched_rewrite_basic``
     - killed, the rewriter's check ``SentConfig``
   * - ``M062``
     - rewrite
     - ``sched_rewrite_abort``
     - killed, the rewriter's check ``FillerCrcBad``
   * - ``M063``
     - rewrite
     - ``sched_rewrite_axi``
     - killed, too few words sent
   * - ``M064``
     - rewrite
     - ``sched_rewrite_basic``
     - killed, too few words sent
   * - ``M065``
     - rewrite
     - ``sched_rewrite_resets``
     - killed, cycle watchdog
   * - ``M066``
     - rewrite
     - ``sched_rewrite_resets``
     - killed, wrong word of the reset sequence
   * - ``M067``
     - return
     - EQY at ``cpn_sched_return``
     - proved equivalent (see Known issues)
   * - ``M068``
     - return
     - ``sched_return_outcomes``
     - killed, RETURN_MISSING after a clean reset sequence
   * - ``M069``
     - return
     - ``sched_return_outcomes``
     - killed, RETURN_CRC after a clean reset sequence
   * - ``M070``
     - return
     - ``sched_return_outcomes``
     - killed, RETURN_CRC after a clean reset sequence
   * - ``M071``
     - apb
     - EQY at ``cpn_sched_apb_answer``
     - proved equivalent (see Known issues)
   * - ``M072``
     - ingress
     - ``top_config_rules_c2``
     - killed, ``ERR`` reads zero after a CONFIG with overlapping fields

Every kill above is a FAIL line of the test, of the bench's own checks or of
an assertion of the RTL. Besides the renames of the regression's tests, the
test column was changed after the draw in these rows, and the fault, file and
line text of no row has changed. Five rows name a shorter test that also
kills them: ``M006`` and ``M009`` (``top_smoke_c2``), ``M024``
(``top_lbist_mixed_c2``) and ``M027`` and ``M028``
(``top_launch_basic_c2``). Eleven name another test than the one first
chosen. For ``M014`` (``seq_credit``), ``M017``, ``M018`` and ``M023`` (the
tile-control reset tests), ``M034`` (``top_lbist_signature_c2``), ``M040``
(``apb_bus_reset_access_p2900``) and ``M041`` (``tile_ctl_limit``) the first
test did not kill the row. For ``M021``, ``M039``, ``M042`` and ``M048`` the
record gives no reason beyond naming the test that kills it. Each was run on
its mutant copy with ``--only`` or from a scratch copy of the table. Rows ``M011``, ``M012``,
``M013`` and ``M015`` are also killed by the sequencer testbench (Sequencer
unit tests) but keep their top-level test.

``M014`` survives every top-level test, because the node holds back shift
words at the sequencer's own limit. It is killed by ``seq_credit`` of the
sequencer testbench, run with ``--only M014``, where the bench counts 9
responses owed. The sequencer's assertion ``SeqOwedBound``, the compactor's
``CompactorNoOverflow`` and the response scoreboard also fail on it when the
bench's count check is taken out of a scratch copy.

Row ``M019`` has left the table because its line is gone. It inverted the
update of the register arbiter's flag for a TAP request passed over on a tie.
That flag and its APB twin never decided a choice, because the port just
taken is busy in the next cycle, so both were removed from the arbiter. The
row had survived its test and been proved equivalent by EQY before. It does
not come back as an extra row, because the arbiter no longer records which
request waited: the tie is decided by ``take_tap = tap_ok & ~apb_ok`` alone,
and a fault there would be a new fault, not that of ``M019``. ``M031`` was
then drawn for the same unit by ``dv/mutants/draw.py`` and run with
``--only``. No other row has left the table, and none has been redrawn.

Rows ``M032`` to ``M071`` were drawn by ``dv/mutants/draw.py`` after the first
30 rows had been run. Ten are datapath rows of the network, drawn with
``--only-class datapath`` because the first 30 held 20 rows of control logic.
They are spread over the network's units by each unit's share of the first 30
rows (node 2, core 2, ingress 2, launch 1, lbist 1, regs 1, tile 1, by largest
remainder), each unit over the files of its earlier rows. The other 30 are
rows of the scheduler, spread over its seven units by the lines of each unit's
file at the draw (3,941 lines in all by ``wc -l``: ``regs_s`` 4, ``pick`` 3,
``cmd`` 7,
``dma`` 4, ``rewrite`` 7, ``return`` 4 and ``apb`` 1), with the script's
default split, which takes the larger half of each unit's share from control
logic. The draw skips every line that an earlier row stands on, also after
later edits have moved it. Each new row was run with ``--only`` and, where its
first test did not kill it, against the other tests of its unit that should.
The script run again on the committed files of that draw gives the same rows
for every unit but ``cmd``. For ``cmd`` it gives other lines, so ``M049`` to
``M055`` were drawn from a version of ``cpn_sched_cmd.sv`` that was never
committed, and ``M050`` carries a fault that the script would not pick for
its line now.

``M072`` was not drawn by the script. Its fault drops the line of
``cpn_cfg_check`` that stores the end of a record's field, so fields that
overlap or lie out of order and fields past the frame end are all accepted.
Of the top-level tests, only ``config_rules`` sends such packets, and it
kills ``M072`` at the first overlapping packet. Twenty-three more one-line
faults of ``cpn_cfg_check`` (deliberate test bugs, kept out of the product
and of the table) were run against ``top_config_rules_c2`` and
``top_config_rules_c4``, and both rows kill every one but the fault that
drops the record-count term, which changes no output (see Known issues).

``M060``, ``M061`` and ``M062`` fall on lines that feed the rewriter's own
checks, so those checks kill them. ``M057`` lies in the branch of the read DMA
for a 64-bit AXI port and is named a test of that bench. ``M034`` survives
every test of the sequencer testbench, which runs no logic BIST. ``M040``
survives the bus reset tests at the 20,000 ps APB clock and is killed at 2,900
ps.

``M049`` and ``M051`` survived every standalone and integration test of the
scheduler, because none aborted a STREAM after the rewriter had found an
error of its own. The abort test ``sched_abort_c4`` gained two cases for them,
in ``dv/sched/sched_abort_error_tests.svh``: an abort after a flipped payload
bit of the first frame, and one after an AXI SLVERR on an image beat, both
while the rewriter completes the packet with filler. The run must end with
the rewriter's error, since the result is the first error of the run.

Six rows change a value that no output shows and are proved equivalent by
EQY instead, as given in Known issues: ``M029`` and ``M033`` of the network
and ``M047``, ``M054``, ``M067`` and ``M071`` of the scheduler. For
``M033``, ``M047``, ``M054`` and ``M067``, EQY had compared the whole unit
through its ports alone before, and those runs did not end within 1,800 s.
With every register but the mutated one made a port, each proof ends in
minutes. ``M029`` was waived before and ``M033``,
``M047``, ``M054`` and ``M067`` were open. ``M047`` is proved at a wrapper
that also shows the mutated flags from the first edge after reset, when both
units hold the same value. ``M036`` and ``M059`` are waived. The proof of
``M036`` needs the launch unit, because the ingress alone lets a CONFIG word
arrive on the insertion port right after reset, which only ``cpn_launch``
drives in the design, and always after a header, and over the two units EQY
did not end within 1,800 s. ``M059`` was proved the same way as ``M047``, in
1,369 s, which is too long for CI.

Of the 71 rows, 63 are killed by their tests, six are proved equivalent,
``M036`` and ``M059`` are waived, and none is open. In the CI run on 8 cores
(``make mutants`` with ``MUTANT_ARGS="--jobs 4"`` beside the regression and
the formal proofs), the whole step took 302 s. By the times of their files,
the proofs took 6 s (``M071``) to 155 s (``M047``) and the controls 17 s to
144 s (``M050``, the control of ``M054``).

Model assumptions
-----------------

The specification leaves these points open, and the model takes the reading
given here.

* A DATA packet that is stale is still CRC-checked by the ingress, so a bad
  frame CRC in it counts in ``CRC_CNT``. No test depends on it.
* ``STALE_CNT`` counts one event per stale packet.
* A mask word received in a test that ends early stays in the staging mask for
  the core's next test, since only a reset returns the masks to all ones.
* The shift pulse is high only while scan enable is high.
* An APB transfer held by ``presetn_i`` raises its request at the third
  ``pclk_i`` edge after ``presetn_i`` rose, so it holds the APB flag when that
  edge comes before the bus domain leaves reset.
* A named edge that comes within 5 ps after the event it is counted from may
  be that edge or the next one, and both readings are computed.
* A start that loses to a pending stream layout is refused with
  ``lbist_refused`` alone. A start that wins leaves the pending layout waiting,
  sets the core's fail flag through the node's refusal but not ``REFUSED``, and
  the layout takes the core when the run has ended.
* After a tile-control reset in the middle of a test, the stream goes on but
  the tile's responses are not predicted. The model checks every egress word
  outside that core's field bits, and takes the chains from the tile before the
  next test.

Not covered
-----------

At the top level the TAP is driven only by the reads of ``first_access``. The
owner race shows both outcomes across the sweep, but the ports cannot show that
one delay put both claims in exactly the same cycle. LBIST runs under a bus
reset or a capture timeout, and a layout applied during a run, are not tested. After a tile-control reset in a test the responses of that
test are not compared, because the specification does not give the stream's
outcome. The rule that a waiting transfer with a request older than three
``pclk_i`` cycles ends before the bus reset ends is not checked, because the
request is not visible at the ports.

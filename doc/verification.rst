Top-level verification
======================

The top-level testbench drives ``cpn_top`` at ``NumCores`` = 2 (and 16 for the
smoke test) through its ports only. A tester model sends packets over the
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
   * - ``dv/tb/tb_checks.sv``
     - concurrent assertions on the top-level ports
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

The tile model reports each capture (chain state before and after), tile reset
and bus reset to the reference model, tagged with the number of shifts the tile
has made. It fails the test when a tile that is not isolated sees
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
sets and the verdicts. For every DATA word it does not drop it records which
field bits belong to which core and appends them to the core's in stream, which
it cuts into mask, init and shift words by the pattern position of the core.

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
   * - ``ERR``, ``STALE_CNT``, ``CRC_CNT``, ``EPOCH``, ``CORE_STATUS`` bits 2:0
       and 8, ``irq_o`` with all interrupts enabled
     - model, at the end of each test and at checkpoints
   * - cared out bits of a pattern file
     - pattern tool's expected values

Because every node's field bits are checked in every frame, a node that applied
a layout at another frame than the others shows up as a wrong egress word. A
test fails when the egress scoreboard compared no word, and each test requires
its own minimum of checked captures, restored tiles or provoked errors.

.. list-table:: Port assertions
   :header-rows: 1

   * - Assertion
     - Rule
   * - ready and valid in reset
     - ``in_ready_o`` and ``out_valid_o`` low while ``rst_ni`` is low
   * - egress hold
     - a word offered and not taken stays, unchanged
   * - APB
     - a wait state on every access without error, ``pready_o`` only in an
       access phase, ``pslverr_o`` only with ``pready_o``
   * - permit
     - scan enable, shift and OCC request only with drain, isolation request
       and isolation acknowledge high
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

Assertions start three cycles into the first reset, so values from before the
first reset are not judged.

Tests
-----

Each test is selected with ``+test=NAME``, prints one line ``TEST NAME PASS``
or ``TEST NAME FAIL reason`` and ends the run. A cycle watchdog
(``+cycles=N``, default 400,000) fails a test that hangs. Every test runs with
egress backpressure.

.. list-table:: Tests
   :header-rows: 1

   * - Test
     - Stimulus and checks
     - Covers
   * - ``smoke``
     - every core in stream mode, two patterns and the unload
     - end to end at 2 and 16 cores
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
       frame lengths, packet sizes and backpressure
     - throughput of legal layouts, layout changes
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
       during it, an access in the first cycle after it, resync one byte into
       a word and a new test
     - reset of one domain alone, corner case of a reset during a capture
       window, review S3 and M7
   * - ``reset_apb``
     - APB reset inside a write, three times, then an access at once
     - review M7
   * - ``reset_tile_ctl``
     - tile-control reset with the tiles restored, and with a test granted and
       idle at a pattern boundary, then the test goes on
     - review S5

Running
-------

The bench is built from ``dv/tb/tb.f`` with ``tb_top`` as the top module and
``-GNumCores=N``. The simulator runs it with the random two-state start of
``cpn_top`` (the make include gives the command). With Verilator:

.. code-block:: sh

   verilator --binary --timing --assert -Wno-fatal --x-assign unique \
     --x-initial unique -f dv/tb/tb.f --top-module tb_top -GNumCores=2 \
     -Mdir build/tb/vl -o sim
   build/tb/vl/sim +verilator+seed+1 +verilator+rand+reset+2 +test=smoke

Pattern files are written by the pattern tool into a build folder before the
``pattern_sets`` test, for example with ``write-set --mode compare
--mask-reload 1 --patterns 4``. A file whose comment names the X-heavy capture
function switches that core's tile model to it.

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

Not covered
-----------

LBIST, the diagnosis log, register launch of layouts, the TAP and the
disagreement error by fault injection are not tested at the top level.
A tile-control reset during a capture or while shift words are flowing is not
tested, because the specification does not give the stream's outcome.

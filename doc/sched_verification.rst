Field test scheduler verification
=================================

The standalone testbench drives ``cpn_sched_top`` through its ports only, at
4 and 16 tiles (a few tests also at 24) and with 64-bit and 32-bit flash
data. An AXI flash model
answers the read port, a network stand-in answers the APB master and returns
the outgoing stream, and a transaction-level reference model, written from the
scheduler interface specification without reference to the RTL, predicts
every outgoing stream word, every network register access, the result of
every run and the registers that follow from it. Expected values come from the
model or from the test's own stimulus, never from the design.

The bench runs in the simulator, with a random initial state of the design,
and in Verilator 5.052 (``--binary --timing --assert``) for line and branch
coverage. Its random values come from the seeded generator of
``dv/common/cpn_prng_pkg.sv``, seeded from the simulator's seed, so a row's
seed fixes its run.

Structure
---------

.. list-table:: Bench files
   :header-rows: 1

   * - File
     - Contents
   * - ``dv/sched/cpn_sched_model_pkg.sv``
     - reference model: check code and CRC-32, flash contents, the stand-in's
       plan, the run predictor (epochs, rewriting, filler, return outcome,
       program, error sequence) and the register and scheduler state
   * - ``dv/sched/sched_if.sv``
     - the scheduler's ports as one interface
   * - ``dv/sched/sched_env_pkg.sv``
     - the bench class, for one tile count and one flash width. Its members
       come from the files below. The models, checks and tests are class
       methods so that Verilator compiles each once.
   * - ``dv/sched/sched_bench.sv``
     - the scheduler, the interface and the bench class, with the clock, the
       flops that drive the models' outputs and the address-channel assertion
   * - ``dv/sched/sched_flash.svh``
     - AXI flash model and its protocol checks
   * - ``dv/sched/sched_standin.svh``
     - network stand-in: APB slave, egress of the returned stream, faults,
       ingress backpressure and the idle inputs
   * - ``dv/sched/sched_monitor.svh``
     - run capture, pick check, APB master protocol, tick estimate and the
       judgement of every run against the model
   * - ``dv/sched/sched_driver.svh``
     - register port tasks, run helpers and flash layout
   * - ``dv/sched/sched_tests.svh``
     - directed and random tests
   * - ``dv/sched/tb_sched.sv``
     - top, with ``NumCores`` as the scheduler's ``NumTiles``. It holds one
       bench with 64-bit and one with 32-bit flash data. The one named by
       ``+axi=64`` (default) or ``+axi=32`` runs, and the other stays idle
       without a clock.

Reference model
---------------

The model is not cycle accurate. It predicts a run as a sequence of stream
words and a sequence of network register accesses, and compares sequences,
not cycles. A cycle is checked only where the specification gives a cycle
rule (one wait state on the register port, ``APB_TIMEOUT``,
``POLL_TIMEOUT``, ``RETURN_TIMEOUT``, ticks of ``WAIT``). For the last two
the model reads the port timing of the run: the cycle of every word sent, the
cycle of every word returned at the egress port, and the setup and answer
cycles of every network access.

At the start of each run the bench takes a copy of the register state and of
the stand-in's plan. At the end of the run the model predicts the run from
these copies and the flash contents. The prediction covers the EPOCH read, the
reset sequence, every command in order with tile-relative addresses, the
rewritten images (epochs from the skip set, the two-entry epoch map, record
node numbers, check codes, the CONFIG CRC, inverted where the stored one
failed), the filler of an open packet, the outcome of every return wait, and
the error sequence. The bench counts the run number from reset, and the model
puts it into the global word of both reset sequences. The bench also keeps
the last epoch that the judged run allocated, cleared at reset, and the model
starts the next run's epochs after it. Its check code is the
remainder of the header bits by the check polynomial and its CRC-32 is table
driven, so neither shares code with the design. The result, error code,
command index and log value of the run then update the model's registers:
``RESULT``, the counters, the log, ``IRQ_STATUS``, ``HOLD`` and
``STATUS.STOPPED``.

The model's return checker takes the words returned during the run in their
order. It ignores every word up to the run's marker, then frames, checks and
counts as the specification gives. A return wait begins at the cycle of the
command's last word and ends at the first of these: a fault or a count above
the one sent, counts equal, or a returned word that comes ``RETURN_TIMEOUT``
or more cycles after the previous one or after the start. A ``POLL`` whose
reads mismatch ends at the first read answered ``POLL_TIMEOUT`` or more
cycles after the setup cycle of its first read, from the cycles of the reads
that the run made.

Where a run's outcome depends on timing that the model does not follow, it
predicts every outcome that the specification allows and the bench accepts a
run that matches one of them exactly:

* After ``CTRL.ABORT`` the model predicts an abort at every point of the run
  (after the EPOCH read, after the reset sequence, at each command fetch, in
  each command and at each word of a ``STREAM``). Only points within 12 words
  after the stream position at the abort write are taken (the most seen is
  7, from the skid buffer and the rewriter's pipeline). Where the matching
  points give different results, the test reads the log entry to choose.
* A return wait whose next returned word comes within 4 cycles of
  ``RETURN_TIMEOUT`` may end either way. The model was written before Return
  checking gave the timer's exact cycle rule and does not follow it yet. It
  predicts both outcomes of up to four such waits in a run.

The scheduler state follows every register write of the bench, counts ticks
from the bench's own prescaler estimate and gives the tiles that may be picked
from the run-now requests, due flags, hold-off bits, ``STOPPED`` and the idle
inputs. Near a tick, for tiles whose idle input changed within 8 cycles, and
within 4 cycles after a register write, both outcomes are allowed. The estimate starts 400 cycles after the block
leaves reset and reloads ``PRESCALE`` at each tick. A pick is seen one edge
after it took effect, when ``busy_o`` rises, so the model applies it before a
tick of that last edge, and a tick at the pick's own edge does not count the
picked tile's grace. Where the pick is known only from the run's first fetch,
the ticks since the pick are replayed for the picked tile.

Flash model
-----------

The flash model holds the memory image that the test builds. It answers every
burst after a set latency, with ``arready`` and ``rvalid`` each high with a set
probability, and gives ``SLVERR`` or ``DECERR`` for the whole beat at chosen
addresses and bit flips at chosen words. Words that no test wrote read as a
pattern of their address. It checks every burst:

* ``araddr`` aligned to the beat, ``arlen`` at most 15, ``arsize`` of the
  data width, ``arburst`` INCR;
* no burst crosses a 4 KB boundary;
* at most four bursts outstanding when a burst is issued;
* no burst while no run is in progress;
* ``rready`` is high whenever a beat is valid, and the address is held until
  it is taken.

Network stand-in
----------------

The stand-in answers the APB master from a register model that the test
programs: a value per address (the ``EPOCH`` register, a tile's status and
fail bits at its tile-relative address), a queue of values that successive
reads return before the stored value, ``PSLVERR`` at chosen addresses, and a
hang (no ``m_pready_i``) at chosen addresses. Writes are stored. Each access
takes 0 to ``wait_max`` wait states.

It frames the outgoing stream and returns each packet after a programmable
delay, with random gaps, as the network's egress does. Words leave in the
order they came, each no earlier than the delay after its packet was
complete, so when the delay is lowered between runs the words of the earlier
run still return first. DATA payload words are replaced by other values, and
every frame CRC is recomputed over the returned words and inverted where the
incoming CRC did not match. SYNC words and CONFIG packets return unchanged.
Faults are set by the packet's index within the run, counted from the SYNC of
the reset sequence:

.. list-table:: Return faults
   :header-rows: 1

   * - Fault
     - Returned stream
   * - drop
     - the packet is left out
   * - header
     - bit 0 of the header (or of the SYNC word) is inverted
   * - CRC
     - bit 0 of the CONFIG CRC or of the first frame CRC is inverted
   * - extra
     - an extra packet of another kind than this packet (a SYNC word or an
       empty DATA packet) is returned just ahead of it

A packet is returned only once all its words have been received, so a fault on
a command's last packet is seen while the scheduler waits.

The bench also drives random backpressure on ``out_ready_i`` and the idle
inputs, either held by the test or toggled at random with at least 40 cycles
between changes of one tile.

Checks
------

Every run is judged when ``busy_o`` falls. The stream words of the run must
equal the prediction word for word, and the network accesses must equal it in
order, address, direction and write data. The first burst of a run must fetch
the program of a tile that the model allows to be picked. After every run the
test reads ``RESULT`` of the tile, the counters, the log, ``IRQ_STATUS``,
``HOLD`` and ``STATUS``, and compares ``irq_o``.

Other checks run at all times:

* the handshakes of every port are low in reset;
* no stream word, network access or burst while ``busy_o`` is low, and
  ``busy_o`` never falls inside a packet;
* ``out_valid_o`` and ``out_data_o`` hold until taken, and ``in_ready_o`` is
  high from the third cycle after reset;
* the APB master has a setup phase before every access phase, drops
  ``m_psel_o`` for at least one cycle between accesses, holds address and data
  during an access, and drops the access after exactly ``APB_TIMEOUT`` access
  cycles;
* no CONFIG packet with a good CRC carries a record naming another tile than
  the run's;
* a tile that the model finds eligible is picked within 24 cycles;
* the register port answers every access with one wait state, read data zero
  on writes and errors, and ``pslverr_o`` exactly for unmapped addresses. An
  access that begins within six cycles of the release of ``rst_ni`` may take
  up to six access cycles, because the block leaves reset two edges after
  ``rst_ni`` rises.

A mismatch prints a line beginning with ``MISMATCH``, and a failed assertion
of the design or of the bench prints an error. A test ends with ``TEST <name>
PASS`` only when it made at least one check and none failed. A cycle watchdog
(400,000 cycles unless ``+cycles`` sets it) ends a test that hangs as failed.

Tests
-----

Every test runs through ``+test=<name>``. The regression rows are named
``sched_<test>_c4`` and ``sched_<test>_c16`` for the simulator (with a random
initial state of ``cpn_sched_top``), ``sched_<test>_a32_c4`` with 32-bit flash
data (``_a32`` in other names too), ``sched_<test>_c24`` for ``registers``,
``smoke``, ``pick_order``, ``random`` and ``sched_random`` at 24 tiles, and
``sched_vl_<test>_c<N>`` for Verilator. The rows ``sched_random_late_*`` run
``random`` with ``+late``. Every row takes less than 15 seconds.

.. list-table:: Tests
   :header-rows: 1

   * - Test
     - What it checks
   * - ``smoke``
     - a passing run of the first and of the last tile
   * - ``registers``
     - reset value of every address below ``0x300``, ``pslverr_o`` on
       unmapped, unaligned and out-of-range tile addresses, read-back of every
       read-write register with random data, read-only and clearing registers
       after writes of ones, run-now requests pending while no tile is idle and
       then served in order
   * - ``commands``
     - every command (absolute and relative ``WRITE``, ``CHECK``, ``POLL``
       after two mismatching reads, ``WAIT``, ``STREAM`` with and without
       retarget and of length zero, ``END``) on three tiles with a non-default
       ``TILE_STRIDE``
   * - ``wait_ticks``
     - ``WAIT`` of 1, 3 and 7 ticks spans that many ticks (one more allowed),
       also when ``PRESCALE`` is written during the wait
   * - ``verdicts``
     - ``CHECK`` and timed-out ``POLL`` with FAIL and NOT RUN, the poll limit in
       cycles, exactly one read with ``POLL_TIMEOUT`` 0, a fifth log entry
       counted and not kept, ``irq_o`` against ``IRQ_STATUS`` and ``IRQ_EN``,
       ``COUNTER_CLEAR`` and ``LOG_CLEAR``
   * - ``flash_errors``
     - stored CONFIG CRC, a record bit, a payload bit of the first of three
       frames, the last frame CRC, DATA and CONFIG header check codes; the bad
       CRC leaves inverted or unchanged, never laundered, and the next run
       passes
   * - ``axi_errors``
     - ``SLVERR`` and ``DECERR`` on the first command word, a ``WRITE`` value,
       a ``CHECK`` expected value, a ``STREAM`` address, a payload word and the
       first image word, and ``EXOKAY`` taken as an okay response
   * - ``format_errors``
     - opcodes 7 and 15, a ``STREAM`` address with bits 1:0 set, header type 3,
       CONFIG with the source bit and with two records, DATA epochs not in the
       map and pushed out by a third CONFIG, images that end inside a CONFIG and
       inside a frame
   * - ``command_limit``
     - 4,095 commands pass, and fetching command 4,095 is a format error
   * - ``t5``
     - an image naming another tile, without retarget, ends in a format error
       and no record for the other tile leaves in a good CONFIG
   * - ``return_errors``
     - ``RETURN_MISSING``, ``RETURN_TIMEOUT``, ``RETURN_EXTRA`` and
       ``RETURN_CRC`` from drops, extra packets, bad CRCs and bad headers, in
       a ``STREAM`` and in the reset sequence, where a lost SYNC or CONFIG, or
       a DATA packet between them, loses the marker and a packet returned
       ahead of the marker is not counted
   * - ``late_words_timeout``
     - a run that gives up on a network with a delay of 400 cycles, then at a
       delay of 10 cycles a run whose reset sequence is lost while the ten
       late words return during its wait (``RETURN_TIMEOUT``)
   * - ``late_words_pass``
     - the same late words, returned during a run of ``WAIT``, ``STREAM`` and
       ``END`` that passes
   * - ``late_words_partial``
     - the network stalls in the middle of a DATA packet (``RETURN_MISSING``),
       and the rest of the packet and the error sequence, with a bad CRC and a
       bad header, return during the next run, which passes
   * - ``global_word``
     - stored CONFIG global words with bits 31:16 set, with and without
       records and ``RETARGET`` and after a whole packet, end in a format error
       logged at the word, and bits 15:0 pass as stored
   * - ``return_early``
     - a bad header seen before the command's last word was sent
   * - ``return_timing``
     - the error sequence begins ``RETURN_TIMEOUT`` cycles (40 allowed on top)
       after the last word
   * - ``apb_errors``
     - ``PSLVERR`` on the EPOCH read, a relative ``WRITE``, a ``CHECK`` and a
       ``POLL``
   * - ``poll_timing``
     - a ``POLL`` that never matches with ``POLL_TIMEOUT`` 0, 1, 2, 45, 99 and
       118 and 0, 1, 2 or random wait states, and one that matches after three
       mismatching reads with limits from 2 to 26. The number of reads and the
       answer of the last against the first setup cycle are checked
   * - ``apb_timeout``
     - a hung ``WRITE`` and a hung EPOCH read; ``STATUS.STOPPED``, no run while
       stopped, the run-now request served once it is cleared
   * - ``abort``
     - abort in a ``STREAM`` under backpressure, in a ``POLL``, in a ``WAIT``, in
       the EPOCH read, in the return wait of a ``STREAM``, in the error sequence
       (ignored) and while idle (ignored)
   * - ``epochs``
     - ten EPOCH values (active and pending valid or not, source bit set or not,
       wrap-around) with an image of three CONFIGs and DATA packets naming
       both map entries, with and without retarget
   * - ``stale_epoch``
     - runs that read the ``EPOCH`` value of the run before, or one whose
       active and pending epochs are the first two epochs of the run before,
       after a passing run of three CONFIGs and after an error run, take the
       epoch after the last one allocated, and the first runs after a reset
       take it from the value read
   * - ``pick_order``
     - every tile requested at once and served round robin from the reset value
       of the last pick, then random request sets under random idle inputs
   * - ``run_now_due``
     - a due tile and a run-now tile that become eligible in the same cycle
       (the run-now tile first), and a due tile and a run-now request that
       arrive during another run
   * - ``hold_stopped``
     - a held tile keeps its request until ``HOLD`` is cleared, run-now writes
       during the tile's own run serve one run after it, clearing
       ``CTRL.ENABLE`` during a run stops due picks but not run-now picks, and a
       run goes on when its tile's idle input falls
   * - ``overdue``
     - ``DUE``, ``OVERDUE``, ``OVERDUE_CNT`` and ``IRQ_STATUS`` at mid-tick over
       the due interval, at most one overdue event per interval, the flags after
       the tile's run and after ``ENABLE`` is cleared
   * - ``t4``
     - a run of 10 ticks with a grace of 2 raises no overdue for its tile,
       while a tile that is never idle becomes overdue
   * - ``flash_layout``
     - programs and images at odd word addresses and across 4 KB boundaries
       under four flash timings, and a 620-word image that keeps four bursts
       outstanding
   * - ``regs_during_run``
     - writes of ``TILE_STRIDE``, ``EPOCH_ADDR``, ``RETURN_TIMEOUT`` and
       ``PROG`` during a run act at the next run only
   * - ``reset_phases``
     - ``STATUS`` (busy, phase and tile) during the EPOCH read, the reset
       sequence, a ``STREAM`` in mid-packet, a ``POLL``, a ``WAIT`` and the
       error sequence, a reset in each of them, then a run-now write whose
       setup phase is in the first cycle after reset and a passing run from the
       reset values
   * - ``meet_clear``
     - a run of fixed length repeated with a write swept over 17 cycles around
       its end: a clear of ``IRQ_STATUS.FAIL`` never loses the event (the bit
       stays set or ``irq_o`` has risen), ``COUNTER_CLEAR`` leaves ``RUN_CNT``
       and ``FAIL_CNT`` both cleared or both counted, ``LOG_CLEAR`` leaves the
       entry and its count both kept or both cleared, and ``CTRL.ABORT`` swept
       over 33 cycles gives ``ABORT`` or the run's own FAIL as the model allows
   * - ``sched_random``
     - periods, grace, tile enables, run-now requests, clears of ``OVERDUE``
       and ``IRQ_STATUS`` and the idle inputs at random for 150 steps (``+steps``)
       with ``CTRL.ENABLE`` set. Every pick is checked against the model, and
       ``DUE``, ``OVERDUE`` and ``OVERDUE_CNT`` are compared at mid-tick.
       Writes that ticks act on or that clear what a tick sets (``CTRL``,
       ``TILE_CTRL``, ``PERIOD``, ``GRACE``, ``OVERDUE``, ``IRQ_STATUS``) are
       kept 8 cycles away from a tick. A run-now request written within 3
       cycles before its tile's pick may stay pending or be served by it
   * - ``overdue_own_run``
     - a tile with ``PERIOD`` 0 and ``GRACE`` 0 whose run lasts four ticks
       becomes due and overdue during its own run, once per due interval
   * - ``lookalikes``
     - payload words equal to the SYNC word and to good CONFIG and DATA
       headers, returned unchanged, once at full rate and once with
       ``out_ready_i`` high in 3 % of cycles
   * - ``random``
     - 40 run-now runs (``+runs``) of random programs and images on random
       tiles, with random register settings, backpressure, flash and return
       timing, idle inputs and one random fault in most runs: a bit flip in the
       program or an image, an AXI error, ``PSLVERR``, a hang, a return fault,
       an abort, a mismatching ``CHECK`` or a timed-out ``POLL``. With
       ``+late`` about a third of the runs give up on a network delay of 250
       to 549 cycles with a ``RETURN_TIMEOUT`` of 8 to 47, so their words
       return during the runs after them

Cover points
------------

The bench counts the cover points below and prints each that was hit as a
line ``COVER <name> <hits>`` at the end of a test. ``make coverage`` adds up
these lines over the Verilator rows of ``dv/tests/coverage_sched.tsv`` and
fails when a point of ``dv/sched/cover_points.txt`` (every result and error
code, every command, overdue, a run-now against a due tile, an abort taken
and one ignored, a reset in each run phase, the flash and network port
events, a marker after ignored words, a run with no marker and a ``POLL``
ended on its limit) is not hit and not named in the known-issues list.

.. list-table:: Cover points
   :header-rows: 1

   * - Name
     - Event
   * - ``axi_four_outstanding``
     - a burst issued with three others outstanding
   * - ``axi_burst_to_page_end``
     - a burst that ends at a 4 KB boundary
   * - ``axi_sixteen_beats``
     - a burst of 16 beats
   * - ``axi_error_beat``
     - a beat with ``SLVERR`` or ``DECERR`` taken
   * - ``apb_master_wait``, ``apb_master_slverr``, ``apb_master_timeout``
     - a network access with wait states, with ``PSLVERR``, dropped at the
       timeout
   * - ``stream_backpressure``
     - a stream word held by ``out_ready_i``
   * - ``return_fault_<fault>``
     - a returned packet with each fault of the stand-in
   * - ``result_<r>_error_<e>``
     - a run ended with each result and error code
   * - ``filler_sent``
     - an error run whose open packet was completed with filler
   * - ``abort_taken``, ``abort_ignored``
     - an abort that ended the run, and one that the run ignored
   * - ``abort_words_after_write_<n>``
     - an abort that cut the stream ``n`` words after the stream position at
       its write
   * - ``epoch_read_failed``
     - a run whose EPOCH read ended in an error
   * - ``pick_unsure``
     - a pick that the model allowed to more than one tile
   * - ``reset_in_phase_<p>``
     - a reset in each run phase of ``reset_phases``
   * - ``first_access_cycles_<n>``
     - access cycles of the first register access after a reset
   * - ``schedule_compared``
     - a mid-tick comparison of ``DUE``, ``OVERDUE`` and ``OVERDUE_CNT`` in
       ``sched_random`` (the test fails unless one was made)
   * - ``command_<opcode>``
     - a run that executed a command of each opcode
   * - ``overdue``
     - a tick at which a tile became overdue
   * - ``run_now_over_due``
     - a run-now tile picked while periodic runs were enabled and a tile was
       due
   * - ``meet_<write>_<outcome>``
     - in ``meet_clear``, each outcome of each swept write (the test fails
       unless both outcomes of every write are hit)
   * - ``return_marker_after_ignored``
     - a run whose marker returned after ignored words
   * - ``return_no_marker``
     - a run whose reset sequence wait ended without its marker
   * - ``return_wait_near_timeout``
     - a return wait that the model let end either way
   * - ``poll_end_on_limit``
     - a ``POLL`` ended by a read answered exactly ``POLL_TIMEOUT`` cycles
       after the setup cycle of its first read

Not checked
-----------

* The sweeps of ``meet_clear`` check that no event is lost or half applied
  where a clear meets it. They do not tell the exact cycle of the event, so a
  clear that acts one cycle late is not told apart. Clears of ``HOLD``,
  ``OVERDUE`` and ``STOPPED`` that meet their setting event are not swept.
* Counter saturation at ``0xFFFF`` is not reached, nor is the run number's
  wrap from 65,535 to 1. The stand-in empties its queue at a reset, so no
  word of a run from before a reset returns after it.
* The marker's CONFIG header is taken only with a good check code. No test
  returns a marker whose header check code fails.
* A write that a tick acts on, and a clear of what a tick sets, are not placed
  within 8 cycles of a tick in ``sched_random``, because the model cannot tell
  their order there.
* The stream rate is measured by the integration bench, not here.

Scheduler integration testbench
===============================

The integration testbench ``tb_sched_integ`` runs the field test scheduler
against the network itself. ``cpn_sched_top`` with ``NumTiles`` equal to
``NumCores`` drives the ingress of ``cpn_top`` at 4 cores and takes its egress,
both at 32 bits. The scheduler reads its programs and images from an AXI flash
model, and its APB master shares the network's register port with a model of
the safety CPU. Expected results come from the scheduler interface
specification and from the pattern tool's good-machine responses and chain
loads, never from the RTL.

Testbench
---------

.. list-table::
   :header-rows: 1

   * - Part
     - Module
     - Behaviour
   * - Scheduler
     - ``cpn_sched_top``
     - 64-bit AXI read data (32-bit in ``tb_sched_integ_a32``), tile ``t``
       on network node ``t``
   * - Network
     - ``cpn_top``
     - 4 cores, APB on the bus clock, resets asserted together with the
       scheduler's
   * - Tiles, OCC, fabric and power controller
     - ``tb_tile``
     - the network testbench's tile model, with its knobs for slow, missing
       and stuck acknowledges and the X-heavy capture function
   * - Port checks
     - ``tb_checks``
     - the network testbench's assertions on scan enable, isolation, the
       four-phase handshakes and APB
   * - Flash
     - ``sched_integ_flash``
     - INCR bursts in order, 32 cycles of latency by default, optional
       ARREADY and RVALID gaps, SLVERR or DECERR on the beat of a chosen
       word, protocol checks (burst type, size, 16 beats, alignment, 4 KB
       boundary, at most four bursts outstanding)
   * - APB arbiter
     - ``sched_integ_apb_arb``
     - round robin between the scheduler's master and the CPU. A master
       waits in its access phase until the network has served it, and an
       address above the network's 13 bits is answered with an error. A test
       can hang the port for one master's accesses to one address.
   * - Safety CPU
     - tasks of the testbench
     - programs the scheduler through its register port, reads the network
       through the arbiter, and in the periodic test reads ``ID`` and
       ``EPOCH`` of the network throughout

Each tile has an idle input driven by the testbench. A tile that runs its
own work reports busy, and a tile that is tested reports idle. The tile
models and the port checks see the power-up reset four cycles late, because
both designs start from a random state and the network drops its tile
requests only on the fourth edge of its reset.

Flash contents
--------------

``cpn_pattern.py flash-image`` turns a compare-mode pattern set of one tile
into stored images and writes the flash memory file, the chain loads of every
pattern and a manifest that names every program, image, command index and
planted fault. The make rule builds them from a 3-pattern compare set with
mask reload (``build/patterns/sched_compare3.pat``) and the first case of the
LBIST signatures. ``cpn_pattern.py flash-selftest`` checks the encoder
against independent forms of the CRC-32 (zlib on bit-reversed bytes) and the
check code (polynomial division), with the published check values of both,
parses every image back and decodes every program.

The ``compare`` image is a SYNC word, a CONFIG packet with one compare record
for node 0 (frame of 3 words, field of 96 bits at offset 0, mask reload), the
DATA frames with their CRCs, and a CONFIG packet with no records followed by
an empty DATA packet, which ends the tile's test. The other images of the
pattern set are variants of it. The programs stream with ``RETARGET``, so one
program serves every tile.

.. list-table:: Images
   :header-rows: 1

   * - Image
     - Content
   * - ``compare``
     - the pattern set, 49 frames in one DATA packet
   * - ``cfg_flip``
     - ``compare`` with bit 9 of the record flipped, found at the CONFIG CRC
   * - ``data_flip``
     - ``compare`` with bit 5 of payload word 1 of frame 10 flipped, found at
       that frame's CRC
   * - ``split_a``, ``split_b``
     - the same frames in two DATA packets (25 and 24 frames), one image per
       packet, stored back to back
   * - ``stale``
     - a second CONFIG whose compare field is 20 bits wide, which the network
       rejects, so the DATA packet behind it is stale
   * - ``flip0`` to ``flip11``
     - ``compare`` with one bit flipped at a random place outside the SYNC
       words, each with the word at which the flip is found
   * - ``rate``
     - 10,000 words of stream-mode frames of 8 words, for the stream rate

.. list-table:: Programs
   :header-rows: 1

   * - Program
     - Commands
   * - ``compare``
     - ``WRITE`` of 32-bit width, ``WRITE`` clearing the fail flag and the
       sticky bits of ``CORE_STATUS``, ``WRITE`` of ``DIAG_CTRL``, ``STREAM``,
       ``POLL`` until ``TILE_PHASE`` and ``OWNER`` read 0 (NOT RUN), ``CHECK``
       of the refusal, timeout, stray acknowledge and refused capture bits
       (NOT RUN), ``CHECK`` of the fail flag (FAIL), ``END``
   * - ``cfg_flip``, ``data_flip``, ``stale``, ``flip0`` to ``flip11``
     - as ``compare``, with the image of that name
   * - ``split1``
     - as ``compare``, one ``STREAM`` over ``split_a`` and ``split_b``
   * - ``split2``
     - as ``compare``, a ``STREAM`` for each of ``split_a`` and ``split_b``
   * - ``lbist``
     - registers only: the run inputs of the pattern tool's first LBIST case,
       ``START``, ``POLL`` for ``LBIST_DONE`` and for idle (NOT RUN),
       ``CHECK`` of the refusal bits (NOT RUN), ``CHECK`` of ``LBIST_PASS``
       (FAIL), ``END``
   * - ``lbist_wrong``
     - as ``lbist``, with bits 63 and 0 of the expected signature inverted
   * - ``apb_refused``
     - a ``WRITE`` of 3 to the network's ``WIDTH``, which the network refuses
   * - ``rate``
     - ``STREAM`` of the ``rate`` image, ``END``

Checks in every test
--------------------

* A tile that runs its own work sees no scan enable, shift, OCC request,
  drain, isolation or tile reset request in any cycle.
* A drain request rises only while ``busy_o`` is high.
* At every capture request of a tile under check, the tile's 8,192 chain
  flops equal the pattern tool's load for that pattern, and a passing run
  has one capture per pattern of the image.
* The first five words of every run are the reset sequence, with the run's
  number in its global word and the epoch that follows the last epoch of the
  run before (for the first run after reset, the network's ``EPOCH`` value
  read by the run's first access), past the network's epochs of that read.
* The outgoing stream of every run is framed from its headers. Every header
  has a good check code, every CONFIG packet has the next epoch of the run's
  allocation, every DATA packet names one of the two newest CONFIG epochs,
  and a run that ends in error ends with a SYNC word, a CONFIG packet with no
  records and an empty DATA packet.
* The scheduler holds a stream word until it is taken, keeps ``in_ready_o``
  high out of reset and drops ``m_psel_o`` between accesses.
* After a passing run the network's ``ERR`` shows no header, CRC, rejected
  CONFIG, CONFIG epoch, stale, layout or loss flag, and ``DIAG_COUNT`` of the
  tile is zero.
* Every result is read from ``RESULT``, the log entry is compared field by
  field (tile, result, error, command index and value), ``irq_o`` follows
  ``IRQ_STATUS``, and the six counters match the runs at the end.
* The port assertions of the network testbench and of both designs are on.

Tests
-----

Each test is a row of the regression list at 4 cores, with a random start
state of both designs. Five of them run the flash with 20 cycles of latency and
ARREADY and RVALID gaps. The rows ``sched_integ_a32_*`` repeat five tests with
32-bit flash data (``tb_sched_integ_a32``), and the rows ``*_s4_c4`` repeat
two of them with seed 4.

.. list-table::
   :header-rows: 1
   :widths: 18 8 40 34

   * - Row
     - Review finding
     - Stimulus
     - Expected
   * - ``sched_integ_periodic_c4``
     -
     - Every tile enabled with a period of 30 ticks. Tiles 1 and 3 run their
       own work, then tile 1 stops. The CPU reads the network throughout.
     - Tiles 0 and 2 pass in turn, tile 1 passes once it has stopped, tile 3
       is never touched and reads ``NONE``, tiles 1 and 3 are overdue, at most
       one tile is in a test at a time
   * - ``sched_integ_fail_logged_c4``
     -
     - Tile 2 captures with the X-heavy function instead of the one the
       pattern set was made for
     - FAIL at the fail-flag ``CHECK`` with ``CORE_STATUS`` 1 logged, the
       interrupt, then PASS once the tile is healthy
   * - ``sched_integ_lbist_c4``
     -
     - The LBIST program on tile 1, then with a wrong expected signature
     - PASS with the pattern tool's signature and one capture per LBIST
       pattern, then FAIL at the ``LBIST_PASS`` check, then PASS
   * - ``sched_integ_no_drain_c4``
     - T2
     - Tile 3 starts its own work when its drain is requested and does not
       drain until the run has ended
     - NOT RUN, never FAIL, with the tile neither isolated nor shifted, then
       PASS once the tile has drained
   * - ``sched_integ_flash_errors_c4``
     -
     - ``cfg_flip`` on tile 0, a run-now request while held off, then
       ``data_flip``
     - ERROR ``FLASH_DATA`` with the flash address of the CRC word, the
       CONFIG rejected and the tile untouched, the request kept until
       ``HOLD`` is cleared, then PASS. For the DATA frame the network counts
       one CRC event for the stored frame and one for each filler frame
       (39), then PASS.
   * - ``sched_integ_refusal_c4``
     -
     - Tile 1's isolation acknowledge comes after 2,500 cycles of the power
       controller's clock, beyond ``ISO_TIMEOUT``. Then ``apb_refused``.
     - NOT RUN at the refusal check, no shift, then PASS. ERROR ``APB`` with
       the address of ``WIDTH``, then PASS.
   * - ``sched_integ_stale_c4``
     -
     - ``stale`` on tile 2
     - ERROR ``RETURN_MISSING``, ``STALE_CNT`` advanced, then PASS
   * - ``sched_integ_t1_header_c4``
     - T1
     - ``split1`` on tile 2 with check bit 0 of the second DATA header
       inverted at the network's ingress
     - ERROR ``RETURN_MISSING``, the tile released, then two runs that pass
       with every chain load in place
   * - ``sched_integ_t1_boundary_c4``
     - T1
     - ``split2`` on tile 1 with the same fault on the first word of the
       second ``STREAM``
     - ERROR ``RETURN_TIMEOUT`` at the second ``STREAM``, the tile
       released, then two runs that pass with every chain load in place
   * - ``sched_integ_t3_reset_ack_c4``
     - T3
     - Tile 0's tile reset acknowledge never comes during the restore
     - NOT RUN at the idle ``POLL`` with the phase reading 2, never PASS.
       Once the acknowledge comes, ``RESTORE_TIMEOUT`` is set, and the next
       run passes.
   * - ``sched_integ_t6_epoch_c4``
     - T6
     - Tile 0's drain acknowledge comes 500 cycles after its request, its
       program streams a CONFIG and an empty DATA packet with
       ``RETURN_TIMEOUT`` 200, and tile 1 is requested during that run
     - ERROR ``RETURN_MISSING`` for tile 0, PASS for tile 1 and no hold-off
       of it, then both tiles pass. Node 0 releases the header before the
       second run reads ``EPOCH``, so this case does not reach the epoch
       collision of T6, which the standalone test ``stale_epoch`` covers
   * - ``sched_integ_abort_c4``
     -
     - ``CTRL.ABORT`` written once 60 words of tile 1's run have left, and
       in a second run while its ``POLL`` waits for a restore whose tile reset
       acknowledge does not come
     - ERROR ``ABORT`` at the ``STREAM``, filler frames counted as CRC
       events by the network, the tile released, then PASS. ERROR ``ABORT``
       at the ``POLL``, then PASS once the acknowledge comes.
   * - ``sched_integ_apb_timeout_c4``
     -
     - The arbiter never serves the scheduler's accesses to ``CORE_STATUS(0)``,
       with ``APB_TIMEOUT`` at 200. Then a run-now request for tile 1, and
       the port mended.
     - ERROR ``APB_TIMEOUT`` at the status clear with that address, ``STOPPED``
       set and no run picked until it is cleared, then PASS for tile 1 and,
       after ``HOLD`` is cleared, for tile 0
   * - ``sched_integ_axi_errors_c4``
     -
     - SLVERR on an image word of tile 2's run, then DECERR on the first
       word of the program's third command
     - ERROR ``AXI_SLVERR`` with the address of the first word of the
       erroneous beat, then PASS. ERROR ``AXI_DECERR`` at command 2 with
       that word's address, then PASS.
   * - ``sched_integ_run_now_pending_c4``
     -
     - A run-now request for tile 3 while it works, a run of tile 0, then
       tile 3 stops
     - no run of tile 3 and its request pending while it works, then PASS
       and the request cleared
   * - ``sched_integ_reset_mid_run_c4``
     -
     - The scheduler's and the network's bus reset asserted for 10 cycles
       while tile 1 is in the middle of its DATA packet, then a read of the
       scheduler's ``ID`` from the first cycle after the reset
     - the read answered without error once the block has left reset, the
       counters at zero, the tile released by its own controller, then two
       runs that pass with every chain load in place
   * - ``sched_integ_random_s1_c4`` to ``s3``
     -
     - 24 runs, each a scenario of the rows above drawn at random on a random
       tile, with each other tile at work with a chance of 40 %: passing
       compare and LBIST runs, a faulty capture, one of 12 images with a
       random bit flipped outside the SYNC words, an abort at a random word,
       SLVERR or DECERR on a random image word, and a header fault at the
       ingress
     - the outcome of the scenario's directed row. A flipped bit is found at
       its header's check code, or at the CRC word of its CONFIG packet or
       DATA frame, as the manifest gives.
   * - ``sched_image_selftest``
     -
     - the encoder's self-check
     - passes

Stream rate
-----------

``tb_sched_rate`` runs ``cpn_sched_top`` alone with 32-bit AXI data and a
flash that answers every address at once and returns a burst's first beat 32
cycles after its address, then one beat per cycle. The stream output is
always ready and returns every word one cycle later, so the run's return
checks pass. The program streams the 10,000-word ``rate`` image. The share
is the image's words divided by the cycles from the image's first read
address to its last word on the stream. The target is 95 %, and the row
also fails when RREADY falls while read data waits or the run does not pass.

.. list-table::
   :header-rows: 1

   * - Figure
     - Target
     - Measured
     - Make target
   * - Stream share over a 10,000-word image, 32 cycles of latency, 32-bit
       data
     - at least 95 %
     - 99.60 % (10,040 cycles, 628 bursts, at most 4 outstanding)
     - ``make stream-rate`` (row ``sched_integ_stream_rate_c4``)

Running
-------

``make test REGRESS_ARGS="--only sched_integ"`` builds the flash contents and
runs every row above. ``+test=NAME`` selects a test of the testbench, and
``+flash_latency``, ``+flash_ar_ready`` and ``+flash_r_valid`` (percent) set
the flash model.

APB and reset testbench
=======================

The testbench ``tb_apb`` checks register access through the APB port and the
reset of each clock domain alone, at the ports of ``cpn_top`` with
``NumCores`` = 2. Its expected values come from a register model, which is
written from the Registers section and knows nothing of the design's
internals. The model and the harness around ``cpn_top`` (clocks, tile
handshakes and the APB master) are shared with the TAP testbench
(``dv/common``). The testbench is kept apart from the top-level testbench and
is built from the file list ``dv/apb/apb.f``, read from the repository root.

The register model holds every register that the two testbenches reach. The
staging group is mapped in it but not modelled, and neither testbench
accesses it. No LBIST run or diagnosis is started, so the LBIST run registers
and masks are plain storage and no write is refused for ownership.

Environment
-----------

.. list-table:: Models around the block
   :header-rows: 1

   * - Port group
     - Model
   * - ``clk_i``
     - 400 MHz
   * - ``pclk_i``
     - period set by ``+pclk_ps`` (default 20000, that is 50 MHz), with a
       random phase to ``clk_i``
   * - APB
     - the APB master shared with the TAP testbench (``dv/common``), an
       interface with an access task. It drops ``psel_i`` at once when
       ``presetn_i`` falls, as a master reset with the port would. Its own
       assertion fails the test when an access phase does not follow a
       setup phase.
   * - Stream ingress
     - idle, or a source that sends SYNC words and short packets at the width
       held in ``WIDTH``
   * - Stream egress
     - always ready
   * - Tile handshakes
     - every acknowledge follows its request three ``clk_i`` cycles later
   * - TAP
     - tied off

Every access has a cycle watchdog. It fails the test when ``pready_o`` has not
risen after 64 ``pclk_i`` cycles plus the cycles spent with ``rst_ni`` low. A
time watchdog (``+timeout_ns``) ends a test that stops making progress. A test
that made no check fails. Each test prints ``TEST <name> PASS`` or
``TEST <name> FAIL <first failure>`` and calls ``$error`` on a failure.

The testbench also carries concurrent assertions:

* ``pready_o`` is never high in two consecutive ``pclk_i`` cycles;
* ``pready_o`` is low while ``presetn_i`` is low;
* ``prdata_o`` is zero on a write and on an error;
* ``in_ready_o`` is low from the fifth ``clk_i`` edge after ``rst_ni`` falls
  until the second edge after it rises (one edge of margin on entry).

The design's own assertions are held off until the power-up reset has passed
its synchronizers, because they fail on the unknown state of the first cycles.

Judging an access met by a reset
--------------------------------

Before each case every writable register is given a value other than its reset
value, and the access uses a value that differs from both. After the reset the
testbench waits 12 cycles of each clock, reads the target register and then
every register, and applies these rules.

.. list-table:: Accepted outcomes
   :header-rows: 1

   * - Reset
     - Access answered
     - Register afterwards
   * - ``rst_ni``
     - write with ``PSLVERR``
     - reset value
   * - ``rst_ni``
     - write without error
     - reset value or the written value
   * - ``rst_ni``
     - read without error
     - data is the old value or the reset value
   * - ``rst_ni``
     - any
     - every other register holds its reset value
   * - ``presetn_i``
     - write cut by the reset
     - old value or the written value, and a following access sees the same
   * - ``tile_ctl_rst_ni``
     - any
     - no error, no register changes

In every test the request fields must hold still while the bus side issues
them, because they cross without a synchronizer.

Whether the bus domain saw a pulse shorter than a ``clk_i`` period is read
from ``WIDTH``. It then must be either all reset or all unchanged, and a write
answered with ``PSLVERR`` must not have been performed.

Tests
-----

.. list-table:: Tests
   :header-rows: 1

   * - Test
     - Stimulus
     - Checks
   * - ``registers``
     - every mapped register read and written, read-only registers written,
       ``WIDTH`` written with 3, every unmapped kind of address, stream events
       from a bad header, stale DATA packets, a rejected and an accepted
       CONFIG packet, a DATA header that applies it, a frame length mismatch,
       a bad frame CRC, the CONFIG packet repeated with the active epoch,
       which retires the set and sets ``ERR`` bit 11, then a bus reset
     - reset values and ``ID`` fields, masks of reserved bits, ``PSLVERR`` and
       no effect for ``WIDTH`` = 3 and unmapped addresses, write-one-to-clear of
       ``ERR``, ``COUNTER_CLEAR``, counters, ``EPOCH``, ``irq_o``, and reset
       values after the bus reset
   * - ``bus_reset_access``
     - a write and a read to ``IRQ_EN`` or ``CORE_SETTLE`` with ``rst_ni`` low
       for 3 ns, 10 ns, two and three ``pclk_i`` periods and 40 periods (at
       least 400 ns), starting at 20 phases from one ``pclk_i`` period before
       the access to two periods after its end
     - completion within the watchdog, the outcomes above, and that an access
       waiting at least six cycles ends before a long reset does
   * - ``bus_reset_glitch``
     - as ``bus_reset_access`` with ``rst_ni`` low for 0.4, 1.0 and 1.8 ns
     - the same outcomes
   * - ``apb_reset_access``
     - ``presetn_i`` low for 10.3 ns, four periods and 40 periods at 20
       phases, then an access in the first ``pclk_i`` cycle after it rises
     - the cut access as above, and the next access is served without error,
       in order after the cut one
   * - ``first_cycle``
     - an access in the first ``pclk_i`` cycle after power-up (all resets
       released together), after ``rst_ni``, ``presetn_i`` and
       ``tile_ctl_rst_ni`` alone, and a SYNC word offered in the first
       ``clk_i`` cycle after ``rst_ni``
     - the error window of the interface section (Register access near a
       reset), edge by edge: after power-up back-to-back reads end with
       ``PSLVERR`` exactly while the third ``pclk_i`` edge after ``presetn_i``
       rises, or their own setup edge if later, is at most the third edge after
       the bus domain left reset, and the first read after that is served.
       After ``rst_ni`` alone the access ends with ``PSLVERR`` and no wait
       state when it starts from the third edge after the bus domain entered
       reset up to the third after it left, is served later, and may go either
       way earlier. Nothing answered with ``PSLVERR`` is performed. After the
       other two resets an access is served. Where a reset edge falls within
       20 ps of a clock edge both readings are accepted. The SYNC word is taken
       from the third edge on, and a following stale DATA header is counted.
   * - ``long_bus_reset``
     - ``rst_ni`` low for 150 ``pclk_i`` periods (at least 1.5 us) across a
       write, with accesses to random registers during the reset and a SYNC
       word offered throughout
     - every access in the reset ends with ``PSLVERR`` in its first access
       cycle, none is performed, no stream word is taken during the reset and
       one is taken after it
   * - ``answered_read_bus_reset``
     - a read of ``IRQ_EN`` or ``CORE_SETTLE`` answered by the bus side, then
       ``rst_ni`` low for 5 to 25 ns from 0.3 to 5 ns after the ``pclk_i``
       edge that took the acknowledge, 24 cases
     - the read returns the register's value without ``PSLVERR``, at least
       half of the cases meet a refusal of the request after the reset, and
       the answer word holds still meanwhile (an assertion of the design)
   * - ``short_apb_reset``
     - ``presetn_i`` low for 0.2 to 1.7 ns up to 2.4 ns after the request of
       a write rises, then a write in the first ``pclk_i`` cycle after it,
       200 cases
     - the cut write is performed or not, and the next write is served and
       performed

Running
-------

The tests are selected with ``+test=NAME`` and ``pclk_i`` with ``+pclk_ps``.
They were run at 20000 ps (50 MHz), 2000 ps (500 MHz) and the odd periods
7300 ps and 2900 ps. Each test takes a few seconds in the simulator. With
Verilator the testbench is built once::

   verilator --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style \
     -f dv/apb/apb.f --top-module tb_apb -Mdir build/apbtb/vl -o sim
   build/apbtb/vl/sim +verilator+seed+1 +test=bus_reset_access +pclk_ps=2000

Verilator stops at the first failed assertion of the design, before the
``TEST`` line. ``+verilator+error+limit+N`` lets the test run on for
diagnosis, but the run then exits with zero, so it is not used for results.
In ``long_bus_reset``, ``+offset_ns`` fixes where ``rst_ni`` falls relative to
the access so that one case can be repeated.

Coverage
--------

Bits ``DISAGREE`` and ``CORE`` of ``ERR`` and the per-core status bits cannot be
raised from the ports without fault injection or a tile that refuses its
permit, so their write-one-to-clear is not checked here. The TAP port is tied
off and is tested by the TAP testbench. A pulse that both sides might see at different
times, such as ``rst_ni`` falling within picoseconds of a clock edge, is only
reached by the random phases.

Results
-------

The twelve ``apb_`` rows of the regression list (every test at 20000 and
2900 ps, seed 1) pass in the simulator (``make test`` with
``--only '^apb_'``). Every test also passes with seed 1 at 2000 and 7300 ps,
and ``first_cycle`` with seeds 1 to 12 at 20000 and 2900 ps. These runs were
not repeated in Verilator. The twelve ``apb_`` rows of the coverage list (the
same tests and periods, seed 1) pass in Verilator when the regression runner
runs them as plain Verilator rows.

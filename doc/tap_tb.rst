TAP testbench
=============

The testbench ``tb_tap`` checks the test access port at the ports of
``cpn_top`` with ``NumCores`` = 2. A JTAG host built from tasks and the APB
master drive the block, and the expected values come from two models: a model
of the TAP controller with its instruction and data registers, written from
IEEE 1149.1 and the Test access port chapter, and the register model written
from the Registers chapter. Neither knows anything of the design's internals.
The harness around ``cpn_top`` (clocks, tile handshakes and the APB master)
and the register model are shared with the APB testbench (``dv/common``). The
testbench is built from the file list ``dv/tap/tap.f``, read from the
repository root.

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
   * - ``tck_i``, ``tms_i``, ``tdi_i``, ``tdo_o``
     - JTAG host built from tasks. It drives TCK itself, one cycle per call,
       so TCK can stop in any state and its period can change between calls.
       TMS and TDI change after the falling edge and TDO is sampled just
       before the rising edge.
   * - APB
     - the shared APB master (``dv/common``), an interface with an access task
   * - Stream
     - idle ingress, egress always ready
   * - Tile handshakes
     - every acknowledge follows its request three ``clk_i`` cycles later

TCK runs at periods from 3 ns to 100 ns, so both faster and slower than
``pclk_i``. Where TCK is at most a quarter of the ``clk_i`` frequency and
no reset is near, the host waits for the bound of the Register access
section (``BUSY`` is low at a Capture-DR 8 or more TCK edges after the
launch) and checks it. Otherwise it polls ``REG_STATUS`` until ``BUSY`` is
low.

Models and checks
-----------------

The TAP model follows the host's TMS and TDI on every edge and predicts TDO
for every cycle. Bits that come from the bus side (the capture of
``REG_ACCESS`` and ``REG_STATUS``) are marked unknown in the model and are
compared by the access layer instead, which keeps its own count of taken
launches and the predicted outcome of the last one. Every
``REG_ACCESS`` scan captures the outcome of the previous access, and it is
compared field by field: reserved bits, ``BUSY``, ``ERROR``, ``DROPPED``,
``IGNORED``, ``DONE_COUNT`` and the read data.

The host checks that TDO is unchanged between the rising and the falling
edge of every cycle, and a monitor fails the test if TDO changes while TCK is
high and ``trst_ni`` is high.

A cycle watchdog (``+max_cycles``, default 4,000,000 ``clk_i`` cycles) ends a
test that stops making progress, an APB access fails after 200 ``pclk_i``
cycles without ``pready_o``, and a status poll fails after 64 scans with
``BUSY`` set outside a bus reset. A test that made no check fails. Each test
prints ``TEST <name> PASS`` or ``TEST <name> FAIL <first failure>`` and calls
``$error`` on a failure.

Power-up
--------

Every reset is unknown at time 0 and is driven low 1 ps later, as it is low
from power-up in silicon. The fall from X is an edge, so every flop with an
asynchronous reset takes its reset value at once, including the flops behind
the TAP's reset synchronizer while TCK is stopped. ``tdo_o`` must read 0
after the first 8 ``clk_i`` edges. The design's
assertions are switched off with ``$assertoff`` for those 8 edges, while every
reset is held low. Within the same edges the host gives four TCK cycles of
4 ns with TMS high, so that the assertions on TCK also start from reset, and
TDO is not compared with the model in them. ``+tck_idle_at_power_up`` leaves
TCK stopped instead, and the row ``tap_fsm_tck_stopped`` of the regression
list runs ``fsm`` that way. All resets are then released together, followed
by two TCK cycles with TMS high.

A random two-state start of ``cpn_top`` cannot stand for a power-up with TCK
stopped. The output of the TAP's reset synchronizer may be drawn low, and a
net that starts low makes no falling edge, so the flops behind it keep their
drawn values until the first TCK edge, where silicon holds them in reset by
the level. From such a start ``tdo_o`` was seen high under ``trst_ni`` and the
crossing's check ``TapReqFallOnAnswer`` failed at the release (seeds 1 and 6
with ``+tck_idle_at_power_up``). The design is not at fault, and the
TCK-stopped power-up is therefore run from X.

Tests
-----

.. list-table:: Tests
   :header-rows: 1

   * - Test
     - Stimulus
     - Checks
   * - ``fsm``
     - each of the 32 transitions (16 states with TMS 0 and 1), reached from
       Test-Logic-Reset with ``BYPASS`` loaded and followed by a probe that
       scans 40 bits of random data through the data register, the
       instruction register and again the data register. Then five TMS-high
       clocks from every state, and ``trst_ni`` from every state, with TCK
       stopped or running while it is low. TCK at 100, 37, 12 and 4 ns.
     - TDO on every cycle against the model, so the capture of ``0001`` in
       Capture-IR, the length of the bypass and identification registers, and
       the low level outside the shift states. An instruction that an
       unexpected Update-IR would load, or a shift that did not happen, shows
       in the probe. TDO low at once when ``trst_ni`` falls.
   * - ``idcode_bypass``
     - data register scans after power-up, after Test-Logic-Reset through
       TMS and after ``trst_ni``, then every one of the 16 instruction codes
       at 50 and 9 ns
     - ``0x1C0E5001`` with bit 0 first, bypass capture 0, and the length of
       each register from where the shifted-in bits reappear (1 for every
       code other than ``IDCODE``, ``REG_ACCESS`` and ``REG_STATUS``)
   * - ``registers``
     - at TCK periods of 100, 30, 12 and 4 ns: reads of every mapped
       register, writes of every RW register (``WIDTH``, ``IRQ_EN``,
       ``CORE_SETTLE`` and the LBIST run registers and masks of both cores)
       from the TAP and from APB with random reserved bits, writes to
       read-only, write-one-to-clear and control registers (``START`` kept at
       0), ``WIDTH`` written with 3 and reads and writes of 17 unmapped
       addresses of every kind. Then repeated ``REG_STATUS`` scans, and twice
       a second Update-DR four edges after a launch with TCK at 3 ns.
     - read data against the register model through both ports, ``ERROR``
       for refused and unmapped accesses and cleared by the next good one,
       ``DONE_COUNT`` over several wraps, reserved bits zero, no launch from
       ``REG_STATUS``, and ``IGNORED`` set with only the first access
       performed, then cleared by the next taken launch
   * - ``meet``
     - an APB access to ``IRQ_EN`` and a TAP access launched at 48 offsets,
       2.5 ns apart, from 40 ns before to 77.5 ns after the ``pclk_i`` edge
       that starts the APB access, with one random sub-cycle phase. At each
       offset: a TAP read against an APB write, then two writes, then an APB
       read against a TAP write.
     - the TAP read returns the old or the new value, which gives the order
       at that offset. The order changes once over the sweep and both orders
       are reached. The two writes leave the value of the later one, and the
       APB read sees the TAP write exactly when the TAP came first.
   * - ``trst_access``
     - 16 rounds of a TAP write to ``IRQ_EN`` with ``trst_ni`` asserted 0
       to 3 TCK edges after the launch at a random point of the cycle, held
       with TCK stopped or running, then at once a write to
       ``CORE_SETTLE(0)``. TCK at 40 and 12 ns.
     - TDO low under ``trst_ni``, status and read data cleared, the cut
       write performed or not, the next write either ignored (and then not
       performed and repeated) or performed and counted once, and every
       register against the model
   * - ``bus_reset_access``
     - a TAP write with ``rst_ni`` low for 2 to 400 ``clk_i`` cycles starting
       0 to 20 cycles after the launch with TCK running. A launch at the
       first, second, third and sixth TCK edge after a long reset. A write
       with TCK stopped 0 to 3 edges after the launch, through a reset of 2,
       40 or 4000 cycles and for 50 ns or 2 us after it. A write parked in
       Update-DR with TCK stopped over a reset, so that the first edge after
       it launches. TCK at 40 and 12 ns.
     - each access ends exactly once (``DONE_COUNT`` advances by one and
       stays, ``BUSY`` falls within the poll limit, ``ERROR`` clear), a
       dropped write leaves the reset value and a completed one the reset
       value or the written one, a launch at the first three edges after a
       long reset is dropped and one at the sixth is served, and the next
       access is served and read back through both ports
   * - ``tie_order``
     - 36 meetings of an APB access and a TAP access to ``IRQ_EN``, a TAP
       read against an APB write or an APB read against a TAP write. The TAP
       launch edge lies in the same ``clk_i`` cycle as the ``pclk_i`` edge
       that ends the APB setup phase, or one cycle earlier or later, at a
       random phase at least 10 ps from every ``clk_i`` edge. TCK at 20 ns.
     - in the same cycle the APB access is taken first, one cycle earlier
       the TAP access, one cycle later the APB access, each seen in the read
       data. At least 12 meetings of each kind.

Assumptions
-----------

The Test access port chapter leaves these points open, and the testbench
takes the reading given.

* ``IGNORED`` is cleared by the next launch that is taken, because it
  describes the last Update-DR.
* The instruction becomes ``IDCODE`` on the edge that enters
  Test-Logic-Reset. No scan can tell this apart from the next edge.
* After a reset with no access outstanding the crossing is idle, so the
  flag clears at the first or second TCK edge after the bus domain leaves
  reset. With the host releasing ``rst_ni`` half a TCK period before an edge,
  a launch at the sixth edge after the release is served.
* The crossings take as long for a read as for a write, so the order found
  by a read at one offset also holds for a write at the same offset.

Coverage
--------

The interface section states that both crossings take a request to the
register file in the same number of ``clk_i`` edges, so ``tie_order`` knows
which launches meet the APB access in one cycle. ``meet`` only shows one
change of order over its sweep. A write cut by
``trst_ni`` is accepted whether or not it was performed, as the chapter
allows. ``ERR``, ``CORE_STATUS``, the counters and the diagnosis log stay at
zero because the stream is idle and no LBIST run is started, so their
write-one-to-clear, the ownership refusal of the LBIST run registers and the
accesses that meet an LBIST run are not exercised here.

Running
-------

The tests are selected with ``+test=NAME`` (``fsm``, ``idcode_bypass``,
``registers``, ``meet``, ``tie_order``, ``trst_access``,
``bus_reset_access``). Each takes a
few seconds in the simulator. With Verilator the testbench is built once, in
about four minutes, and each test then runs in under 20 seconds::

   verilator --binary --timing --assert -Wno-fatal \
     -f dv/tap/tap.f --top-module tb_tap -Mdir build/taptb/verilator -o tb_tap
   build/taptb/verilator/tb_tap +verilator+seed+1 +test=fsm

Verilator inlines every task at every call, which made the generated code of
the test process too large to compile. The TCK cycle, the two scans, the APB
access and the wait for the end of an access therefore each run in a process
of their own. The tasks of the same names hand them their arguments through
one request server, which takes one caller at a time and fails the test when
a second caller comes before the first has its result.

The APB master writes the setup phase of a transfer from a process of its
own rather than from the caller's. Verilator commits a nonblocking assignment
made by a process that a wait on a class member has woken, as a request
server's process is, only at the next ``pclk_i`` edge and after the design
has sampled ``psel_i`` there. The design then saw no setup phase and took the
APB request one ``pclk_i`` cycle late, so ``tie_order`` found the TAP access
first in every tie and every meeting a cycle later, while the simulator, which
commits the assignment in its own time step, passed. The master's assertion
on the setup phase now catches such a transfer.

Results
-------

Every test passes in the simulator with seeds 1 to 4 at the default
``pclk_i`` period, and ``fsm`` also with ``+tck_idle_at_power_up`` at the
same seeds. The eight ``tap_`` rows and the five ``vl_tap_`` rows of the
regression list pass (seed 1, ``make test`` with ``--only``), and so do the
seven ``tap_`` rows of the coverage list when run as plain Verilator rows by
the regression runner. ``tie_order`` also passes in Verilator with seeds 1 to
6 and in the coverage build of the coverage list. Other ``pclk_i`` periods and
the random two-state start were not run on this tree.

.. list-table:: Results
   :header-rows: 1

   * - Test
     - Checks (seed 1)
     - Simulator
     - Verilator
   * - ``fsm``
     - 11,091
     - pass
     - pass
   * - ``idcode_bypass``
     - 3,370
     - pass
     - pass
   * - ``registers``
     - 142,745
     - pass
     - pass
   * - ``meet``
     - 25,269
     - pass
     - pass
   * - ``tie_order``
     - 6,357
     - pass
     - pass
   * - ``trst_access``
     - 5,975
     - pass
     - pass
   * - ``bus_reset_access``
     - 32,069
     - pass
     - pass

In ``bus_reset_access`` an access cut by a short reset with TCK running was
reported dropped when the reset began a few ``clk_i`` cycles after the launch
and completed when it began later. With TCK stopped at the launch edge or one
edge after it, the access was reported dropped, and with TCK stopped two or
three edges after it, completed. A write parked in
Update-DR over a reset with TCK stopped was served at the first edge.

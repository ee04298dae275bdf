Layout
======

The block is laid out on ASAP7 with the stock OpenROAD flow, from one flow
configuration (``pnr/config.mk``) and the constraints of ``syn/cpn_top.sdc``,
which synthesis reads as well. ``make pnr`` synthesizes the top, places and
routes it, reads the sign-off figures from the flow's reports, proves the
routed netlist equal to the RTL and runs the gate-level checks. It runs
outside CI. The tools that run each step are listed in ``tools/``.

Size laid out
-------------

One layout is limited to 40,000 cells. The top at 16 cores synthesizes to
about 281,000 cells, so the top is laid out whole at the largest
``NumCores`` that stays under the limit. The synthesized cell count grows by
about 16,000 cells a core. The counts at 1 and 3 cores are from the synthesis
target at that size (``make synth SYNTH_SIZES=N``) on an earlier RTL, which
was about 2,300 cells smaller at 2 cores. The count at 2 cores is from the
synthesis step of ``make pnr-net`` on the present RTL, 80 cells under the
limit.

The field test scheduler is laid out whole at 16 tiles, from its own
configuration (``pnr/sched/config.mk``) and constraints
(``syn/cpn_sched_top.sdc``), by ``make pnr-sched``. It has the single clock
``clk_i`` at 400 MHz.

.. list-table:: Synthesized cells by size, ASAP7 slow corner
   :header-rows: 1

   * - ``NumCores``
     - Cells
   * - 1
     - 21,559
   * - 2
     - 39,920
   * - 3
     - 53,246

``NumCores`` = 2 is therefore laid out. Every unit of the design (bus port,
launch, registers, APB front end, TAP, and two cores of node, core slice and
tile controller) is in that one layout, so the unit-by-unit layout is not
needed. The layout does not show that a larger top closes after layout,
because its ring is longer and its register read mux wider. Only the timing
of synthesis covers 16 and 24 cores.

Constraints
-----------

``clk_i`` is timed at 400 MHz (2,500 ps). ``pclk_i`` and ``tck_i`` are timed
at the fastest that the interface allows (Interface, Register access near a
reset), ``pclk_i`` at the ``clk_i`` frequency (2,500 ps) and ``tck_i`` at a
quarter of it (10,000 ps). The scheduler drives the register port from its
APB master on ``clk_i``, so ``pclk_i`` runs at that rate in the field test
system. Every port except the clocks has a maximum and a minimum delay against
its own clock.

.. list-table:: Port delays
   :header-rows: 1

   * - Ports
     - Clock
     - Maximum
     - Minimum
   * - stream, scan, tile requests and ``irq_o``
     - ``clk_i``
     - 20 % of the period
     - 50 ps in, 0 ps out
   * - tile acknowledges, ``rst_ni``, ``tile_ctl_rst_ni``
     - ``clk_i``
     - 20 % of the period
     - 50 ps
   * - APB and ``presetn_i``
     - ``pclk_i``
     - 20 % of the period
     - 200 ps in, 0 ps out
   * - ``tms_i``, ``tdi_i``, ``tdo_o``, ``trst_ni``
     - ``tck_i``
     - 20 % of the period
     - 500 ps in, 0 ps out

The acknowledges, ``rst_ni``, ``tile_ctl_rst_ni`` and ``trst_ni`` each enter
a synchronizer, so paths from them are cut. ``presetn_i`` clears the APB front
end directly and is timed against ``pclk_i`` from placement on.

The clocks are not declared asynchronous groups. The request word of the APB
and TAP crossings and their answer cross beside a handshake bit that passes a
two-flop synchronizer, and each word is read at least two periods of the
capturing clock after it was launched. Every path from one clock to another
is held to one period of the capturing clock by a maximum delay that ignores
clock latency, which leaves half of that settling time as margin. Only the
first flop of each synchronizer is cut, and hold is not checked between the
clocks. ``make synth`` prints these paths in its report, in the sections
headed ``crossing paths``.

Reset pins are not timed before placement, because the reset nets are still
unbuffered. From the floorplan on, a hook of the flow drops that exception and
reads the constraints again with ``TIME_RESET_PINS`` set, so recovery and
removal at every reset pin and the reset-to-output paths between the bus and
tile-control domains are timed through placement, clock tree, routing and
sign-off.

Flow settings
-------------

.. list-table::
   :header-rows: 1

   * - Setting
     - Value
   * - corners
     - ``WC`` (slow, used to build) and ``BC`` (fast), NLDM libraries, RVT
   * - core utilization, aspect ratio
     - 45 %, 1
   * - placement density
     - 0.60
   * - timing repair
     - every failing endpoint, hold margin 10 ps
   * - reset timing
     - ``pnr/time_resets.tcl`` after the floorplan, ``pnr/stage.tcl`` for the
       paths through set and reset pins
   * - sign-off figures
     - ``pnr/signoff.tcl`` after the final report, read by
       ``pnr/read_reports.py``

``pnr/read_reports.py`` fails on a missing report, a missing figure or a line
it cannot parse, and on any unrouted net, router DRC violation or negative
setup or hold slack at either corner.

The sign-off script also asks the timer, for every port but the clocks,
for a timed path at the maximum and at the minimum delay (from an input, to
an output). A port whose minimum or maximum delay is missing has no such
path and fails the run. Twelve ports of the network are left out and counted
apart, because the constraints leave them untimed on purpose: the tile
acknowledges and the ``rst_ni``, ``tile_ctl_rst_ni`` and ``trst_ni`` inputs
enter synchronizers, and ``penable_i`` reaches no register, because the APB
port starts a transfer on ``psel_i`` and checks ``penable_i`` only by an
assertion. Their delays are set in the constraints all the same. Of the
scheduler, 29 ports are left out: the idle inputs and ``rst_ni`` enter
synchronizers, and with 64-bit flash data the burst type, the beat size, the
upper four length bits and the low three address bits are constants driven by
tie cells.

Results
-------

Every figure below was measured on the tree that holds this section, the
network at ``NumCores`` = 2 by ``make pnr-net`` and the scheduler at
``NumTiles`` = 16 by ``make pnr-sched``, the two halves of ``make pnr``. On a
shared 8-core machine, with the layout on 4 cores, ``make pnr-net`` took
4 minutes and ``make pnr-sched`` 3 minutes.

.. list-table::
   :header-rows: 1

   * - Figure
     - Target
     - Network
     - Scheduler
   * - cells after synthesis
     - under 40,000
     - 39,920
     - 34,860
   * - cells after layout (logic, without fill, decap and tap cells)
     - none set
     - 48,517
     - 40,223
   * - signal nets, unrouted nets
     - every net routed
     - 49,303 nets, 0 unrouted
     - 40,569 nets, 0 unrouted
   * - router DRC violations
     - none
     - 0
     - 0
   * - worst setup slack, WC and BC
     - not negative
     - +750.9 ps and +1,363.5 ps
     - +655.9 ps and +1,373.1 ps
   * - worst hold slack, WC and BC
     - not negative
     - +59.9 ps and +24.2 ps
     - +39.9 ps and +24.1 ps
   * - ports with a timed path at their minimum and maximum delay
     - every port but the clocks
     - 1,190 of 1,190, and 12 untimed on purpose
     - 340 of 340, and 29 untimed on purpose
   * - routed netlist against the RTL
     - equivalent
     - equivalent
     - equivalent
   * - test on the synthesized netlist
     - passes
     - ``pattern_sets`` passes, 646 egress words and 457 shifts checked
     - ``smoke`` passes, 189 checks in 2 runs
   * - control outputs after a reset from unknown state
     - all known
     - all known on 200 edges
     - all known on 200 edges

Equivalence
-----------

The equivalence checker compares the routed netlist, with fill, decap and tap
cells removed, with a reference read from the RTL at the same size, using the
inner stages that synthesis kept as hints. Registers are matched freely, and
an unknown value in the RTL may take any value. Because the network has
three clocks, pulses on clocks and resets and the crossings between the
clocks are not checked by it, and the scheduler is checked with the same
settings. Neither block has scan chains of its own, so no port is removed
from either side.

Gate-level checks
-----------------

Both checks run the synthesized 2-core netlist in the simulator with the
kit's cell models, four-state and without cell delays, so every register
starts unknown.

The top-level test is ``pattern_sets`` with the stream and compare pattern
sets of six patterns each, run by the top-level testbench in
``dv/tb/`` through ``dv/gls/cpn_top.sv``, a shell that carries the
``NumCores`` parameter and holds the netlist. The testbench's fault helper
forces a signal inside the RTL and is replaced by ``dv/gls/tb_fault.sv``,
which fails any test that asks for that fault. The bound cross-domain edge
checks of ``dv/checks/`` find no target in the netlist and do not run.

The reset check (``dv/gls/gls_reset_tb.sv``) holds every reset low for 20
``tck_i`` periods with all clocks running, releases them, and then checks for
200 ``clk_i`` edges that scan enable, shift, the four tile requests,
``in_ready_o``, ``out_valid_o``, ``pready_o``, ``pslverr_o``, ``irq_o`` and
``tdo_o`` are known, and that every one of them except ``in_ready_o`` and
``tdo_o`` is low.

The scheduler's synthesized 16-tile netlist is run the same way. Its test is
``smoke`` of the standalone testbench in ``dv/sched/``. Its reset check
(``dv/gls/gls_sched_reset_tb.sv``) holds ``rst_ni`` low, releases it, and then
checks for 200 ``clk_i`` edges that ``arvalid_o``, ``out_valid_o``,
``m_psel_o``, ``m_penable_o``, ``busy_o``, ``irq_o``, ``pready_o`` and
``pslverr_o`` are low and that ``in_ready_o`` and ``rready_o`` are high.

Not run
-------

* Layout at 16 and 24 cores, which are past the cell limit. Their synthesis
  and timing before placement are measured by ``make synth``.
* Layout of the scheduler at 4 and 24 tiles.
* A design rule check other than the router's and an LVS. The kit has no
  sign-off rule deck beyond the flow's.
* Gate-level simulation with cell delays, and of the routed netlist.
* The typical corner.

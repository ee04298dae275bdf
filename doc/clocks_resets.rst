Clocks and resets
=================

The block has three clocks and four resets. Every reset input is active low
and may assert at any time. Inside the block each reset passes a reset
synchronizer, and every flop has an asynchronous reset pin.

.. list-table:: Clock and reset domains
   :header-rows: 1

   * - Domain
     - Clock
     - Reset
     - Contents
   * - Bus
     - ``clk_i``, 400 MHz
     - ``rst_ni``
     - bus port, network nodes, core slices, register file, bus half of the
       APB crossing
   * - Tile control
     - ``clk_i``
     - ``tile_ctl_rst_ni``
     - tile controllers, with the drain, isolation, tile-reset and OCC
       handshakes
   * - APB
     - ``pclk_i``, asynchronous to ``clk_i``
     - ``presetn_i``
     - APB front end
   * - TAP
     - ``tck_i``
     - ``trst_ni``
     - TAP controller and its data registers, TAP half of its crossing

Shift and capture are enables derived from ``clk_i``. The block has no clock
gate.

Crossing between the bus and tile-control domains
-------------------------------------------------

The core slices and the tile controllers share ``clk_i`` but have separate
resets. A reset that asserted asynchronously just before a clock edge would
change flops of one domain at an arbitrary time, while running flops of the
other domain sample them or logic fed by them. To avoid that, the bus and
tile-control resets are both asserted and released on a ``clk_i`` edge. Each
synchronizer samples its reset input with two flops, so a domain enters reset
two or three cycles after its input falls and leaves it two cycles after its
input rises. Every flop of these domains therefore changes only right after a
clock edge, and the reset-to-output paths are ordinary timed data paths. The
APB domain keeps an asynchronously asserted reset, because nothing else runs
on ``pclk_i``.

Reset of one domain alone
-------------------------

.. list-table::
   :header-rows: 1

   * - Reset
     - Effect
   * - ``rst_ni`` alone
     - The ingress drops any partial word, holds ``in_ready_o`` low while in
       reset and is unsynchronized afterwards, so it discards input until the
       next SYNC code. The egress drops what it holds and keeps ``out_valid_o``
       low. Every node forgets both layout sets, so every DATA packet is stale
       until a new CONFIG is applied. The register file returns to its reset
       values. Scan enable and shift drop within three cycles of ``rst_ni``
       falling. The tile controllers keep
       running: they see the test request fall and run the normal restore
       sequence (tile reset, isolation release, fabric restore), and an OCC
       request already raised is held until its acknowledge arrives or times out.
       The timeout registers return to the reset values given by the
       parameters of ``cpn_top``, and a controller's waits that had begun
       keep the timeouts they took. Later waits take the reset values.
       An APB transfer in progress when the bus domain enters reset, and one
       made while it is in reset, ends as given in the interface section
       (Register access near a reset). After a reset that met no transfer, a
       transfer that starts at the fourth rising edge of ``pclk_i`` after the
       bus domain has left reset, or later, is served.
   * - ``tile_ctl_rst_ni`` alone
     - The tile-control domain enters reset on the second rising edge of
       ``clk_i`` after the input falls, and the permit and scan allow fall
       with it. Scan enable and shift at the ports fall on the third edge, and
       every request to the tile (drain, isolation, tile reset, OCC) falls on
       the fourth, so a tile always sees scan enable low for a cycle before its
       isolation request falls. This reset is meant to be asserted only
       together with the tiles' own resets. After it, a controller raises no
       request until every acknowledge has fallen, asks for no tile reset of a
       tile that its power controller is already reconnecting, and answers a
       capture request made without the permit with a capture error at once.
       A core slice whose stream test had the permit and loses it while the
       core is still active ends that test with an error: its fail flag is set,
       no further shift or capture reaches the tile, and its sequencer returns
       zero out words until a layout turns the core off. A core that was only
       joining is isolated again and granted as usual.
   * - ``presetn_i`` alone
     - The APB front end returns to idle with ``pready_o`` low. If a request
       was outstanding across the crossing, the bus side sees it fall and ends
       it, and the front end raises no new request until the bus side is idle
       again. A write already performed in the bus domain stays performed. A
       transfer waits as given in the interface section (Register access near
       a reset), and no error is given because of this reset.
   * - ``trst_ni`` alone
     - The TAP enters Test-Logic-Reset with IDCODE selected. An access in
       flight may or may not be performed and its result is lost (see the test
       access port section).

Power-up
--------

Every reset input must be low at power-up. The flops of the APB and TAP
domains take their reset asynchronously and hold it for as long as the reset is
low, so ``tck_i`` may be stopped through the whole power-up and ``tdo_o``
reads 0 under ``trst_ni`` from the start. The bus and tile-control domains
take their reset on edges of ``clk_i``, so ``clk_i`` must run for at least
three cycles while ``rst_ni`` and ``tile_ctl_rst_ni`` are low. Until the reset
has reached them, two edges after power-up for the bus domain and four for the
tile request ports, their flops hold their power-up values, so ``scan_en_o``,
``shift_o`` and the tile requests are undefined in those first cycles. Register access
after power-up follows the bus reset window of the interface section (Register
access near a reset), counted from the rise of ``rst_ni``.

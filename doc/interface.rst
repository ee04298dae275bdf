Interface
=========

Per-core ports of ``cpn_top`` are packed arrays indexed by node number, and
``scan_in_o[c][i]`` and ``scan_out_i[c][i]`` belong to chain ``i`` of core
``c``.

Parameters
----------

.. list-table::
   :header-rows: 1

   * - Parameter
     - Range
     - Default
     - Meaning
   * - ``NumCores``
     - 1 to 24
     - 16
     - number of cores
   * - ``TimeoutScale``
     - 0 to 3
     - 0
     - reset value of ``TIMEOUT_SCALE``
   * - ``DrainTimeout``
     - 2 to 65,535
     - 4,096
     - reset value of ``DRAIN_TIMEOUT``
   * - ``IsoTimeout``
     - 2 to 65,535
     - 1,024
     - reset value of ``ISO_TIMEOUT``
   * - ``ResetTimeout``
     - 2 to 65,535
     - 1,024
     - reset value of ``RESET_TIMEOUT``
   * - ``OccTimeout``
     - 2 to 65,535
     - 256
     - reset value of ``OCC_TIMEOUT``

Elaboration stops with an error when a parameter is out of its range. The
timeouts are counts of ``2^TimeoutScale`` bus cycles (see Registers, Tile
timeouts).

Ports
-----

.. list-table:: Clocks and resets
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Description
   * - ``clk_i``
     - in
     - 1
     - bus clock, 400 MHz
   * - ``rst_ni``
     - in
     - 1
     - bus-domain reset
   * - ``tile_ctl_rst_ni``
     - in
     - 1
     - tile-control reset, asserted with the tiles' own resets
   * - ``pclk_i``, ``presetn_i``
     - in
     - 1
     - APB clock and reset
   * - ``tck_i``, ``trst_ni``
     - in
     - 1
     - TAP clock and reset

.. list-table:: Stream
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Description
   * - ``in_data_i``
     - in
     - 32
     - ingress lanes, low lanes used at 8 and 16-bit width
   * - ``in_valid_i``, ``in_ready_o``
     - in, out
     - 1
     - ingress handshake
   * - ``out_data_o``
     - out
     - 32
     - egress lanes, unused lanes driven low
   * - ``out_valid_o``, ``out_ready_i``
     - out, in
     - 1
     - egress handshake

.. list-table:: Tile ports, one per core
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Description
   * - ``scan_in_o``
     - out
     - 256
     - chain inputs
   * - ``scan_out_i``
     - in
     - 256
     - chain tails
   * - ``scan_en_o``
     - out
     - 1
     - scan enable
   * - ``shift_o``
     - out
     - 1
     - shift enable, high for one cycle per shift
   * - ``occ_req_o``, ``occ_ack_i``
     - out, in
     - 1
     - capture request to the on-chip clock controller
   * - ``drain_req_o``, ``drain_ack_i``
     - out, in
     - 1
     - drain request to the tile's fabric
   * - ``iso_req_o``, ``iso_ack_i``
     - out, in
     - 1
     - isolation request to the power controller
   * - ``tile_rst_req_o``, ``tile_rst_ack_i``
     - out, in
     - 1
     - tile reset request to the power controller

.. list-table:: Register access and interrupt
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Description
   * - ``psel_i``, ``penable_i``, ``pwrite_i``
     - in
     - 1
     - APB control
   * - ``paddr_i``
     - in
     - 13
     - byte address
   * - ``pwdata_i``, ``prdata_o``
     - in, out
     - 32
     - APB data
   * - ``pready_o``, ``pslverr_o``
     - out
     - 1
     - APB response
   * - ``tms_i``, ``tdi_i``, ``tdo_o``
     - in, in, out
     - 1
     - TAP (see the test access port section)
   * - ``irq_o``
     - out
     - 1
     - interrupt, high while an enabled error bit is set

Stream handshake
----------------

A word moves on a rising edge of ``clk_i`` where valid and ready are both high.
The ingress may lower ``in_ready_o`` at any time and holds it low while the bus
domain is in reset. The source may raise and lower ``in_valid_i`` freely. Once
the egress raises ``out_valid_o`` it holds the word stable until it is taken.
The egress may be stalled without limit, and backpressure reaches the ingress
through the nodes.

Scan port timing
----------------

``scan_in_o``, ``scan_en_o`` and ``shift_o`` leave the last register of the
core slice. A tile shifts on the rising edge of ``clk_i`` that ends a cycle in
which ``scan_en_o`` and ``shift_o`` are both high: every chain moves one
position towards its tail and takes ``scan_in_o`` at position 0. The block
samples ``scan_out_i`` on that same edge, so ``scan_out_i`` must show the tail
(position 31) before the shift. Scan enable rises at least the settle time (the
core's ``CORE_SETTLE`` register, default 2 cycles) before the first shift of a
run of shifts, and falls at least the settle time before a capture request.
Each of these waits uses the settle time in force when it began (see Meeting
points).

None of ``scan_en_o``, ``shift_o`` and ``occ_req_o`` is ever high unless the
core's test permit is granted and the synchronized isolation acknowledge is
high. A tile that is not isolated therefore never sees them.

Four-phase handshakes
---------------------

The drain, isolation, tile-reset and OCC pairs are four-phase. The request
rises, the acknowledge rises, the request falls, the acknowledge falls. The
block synchronizes every acknowledge with two flops on ``clk_i``, and the far
side must synchronize the request. The block never raises a request while its
synchronized acknowledge is high and never lowers it before the acknowledge has
arrived. A timeout flags an error but keeps the request high until the
acknowledge arrives, then completes the handshake normally.

For a capture the OCC must give the tile two functional clock pulses after it
sees the request and before it raises the acknowledge. Scan enable is low for
the whole capture.

APB
---

The APB port is an APB3 slave with one wait state or more per access. The
response comes when the access has crossed to the bus domain and back.
PSLVERR answers an unmapped address, a refused access (see the register
section) and any access while the bus domain is in reset. An access answered
with PSLVERR is not performed.

Register access near a reset
----------------------------

The rules below count rising edges of ``pclk_i`` and ``tck_i``. An APB transfer
starts at the rising edge of ``pclk_i`` that ends its setup phase, the first
one that samples ``psel_i`` high. A TAP access is launched at the rising edge
of ``tck_i`` that leaves Update-DR under ``REG_ACCESS``. Where an edge is
named below and the event before it falls within a flop's setup or recovery
time of that edge, the next edge takes its place.

The bus domain enters reset at the second rising edge of ``clk_i`` after
``rst_ni`` falls and leaves it at the second rising edge after ``rst_ni``
rises. Each port keeps a flag that the bus domain's reset sets at once and
that reaches the port's logic through a synchronizer of two stages, from the
third edge of the port's clock after the bus domain entered reset. The flag is
cleared at the clearing edge:

* APB: the first rising edge of ``pclk_i`` after the bus domain has left reset
  with no APB request up in the cycle before it. A request raised at that
  edge does not hold the flag;
* TAP: the first rising edge of ``tck_i`` after the bus domain has left reset
  at which the crossing is idle and the flag has reached the TAP logic.

The cleared flag needs two more edges to reach the port's logic.

.. list-table:: Error window of each port
   :header-rows: 1

   * - Start or launch at
     - APB transfer
     - TAP access
   * - the first or second edge after the bus domain enters reset
     - raises its request and ends with PSLVERR when the bus side refuses it
       after the reset. It is served only if the reset ended before the
       request reached the bus domain.
     - sent across and dropped by the bus side after the reset. It is served
       only if the reset ended before the request reached the bus domain.
   * - the third edge after the bus domain enters reset, up to the second edge
       after the clearing edge
     - ends with PSLVERR in its first access cycle, with no wait state
     - dropped at once (``DROPPED`` set, ``DONE_COUNT`` advances), or ignored
       while ``BUSY`` reads 1
   * - the third edge after the clearing edge, or later
     - served
     - served

After a reset that met no access in flight, the clearing edge of the APB port
is the first edge of ``pclk_i`` after the bus domain leaves reset. In cycles of
each clock from the rise of ``rst_ni`` this gives:

* an APB transfer that starts at the fourth rising edge of ``pclk_i`` after the
  second rising edge of ``clk_i`` that follows the rise of ``rst_ni``, or
  later, is served;
* a TAP access launched at the fourth rising edge of ``tck_i`` after that
  ``clk_i`` edge, and at the sixth or later after the bus domain entered
  reset, is served.

An APB transfer that is waiting when the bus domain enters reset ends with
PSLVERR, unless the bus side had already answered it. It then ends with that
answer, which the reset leaves unchanged, or with PSLVERR if the reset came too
soon after the answer for the APB side to see it.

An APB request that is up in the cycle before the first edge after the bus
domain leaves reset, from a transfer that was waiting when the reset began or
one that started during it, holds the flag until its transfer ends. The
clearing edge is then the edge that ends the transfer's last access cycle. A
TAP access in flight moves the clearing edge until its crossing is idle again
(see the test access port section).

.. list-table:: Access after each reset
   :header-rows: 1

   * - Reset released
     - APB transfer that starts at the first ``pclk_i`` edge after it
     - TAP access
   * - power-up, every reset asserted together
     - waits until the third rising edge of ``pclk_i`` after ``presetn_i``
       rises, where the APB side has sampled the crossing, and is decided by
       the window above as if it started there. The window is counted from
       ``rst_ni``, and the release of ``presetn_i`` does not lengthen it. A
       transfer that the window serves waits further, until the sixth edge.
     - the first launch comes after the scans that load ``REG_ACCESS`` and is
       decided by the window above
   * - ``rst_ni`` alone
     - decided by the window above. When two or more rising edges of
       ``pclk_i`` came between the bus domain entering reset and the rise of
       ``rst_ni``, it ends with PSLVERR in its first access cycle and is not
       performed.
     - decided by the window above. When two or more rising edges of
       ``tck_i`` came between the bus domain entering reset and the rise of
       ``rst_ni``, a launch at the first edge after the rise is dropped, or
       ignored while ``BUSY`` reads 1.
   * - ``presetn_i`` alone
     - waits until the sixth rising edge of ``pclk_i`` after ``presetn_i``
       rises and until the bus side has finished any transfer that the reset
       cut, then is served
     - not affected
   * - ``trst_ni`` alone
     - not affected
     - the first launch that the scans allow is served, unless an access cut
       by the reset is still being finished, in which case ``BUSY`` reads 1
       and the launch is ignored (``IGNORED`` set)
   * - ``tile_ctl_rst_ni`` alone
     - not affected
     - not affected

A transfer that ends with PSLVERR, and a TAP access that ends dropped, are
not performed. Outside the windows above neither port answers with an error
or a drop because of a reset. The register file's own errors (unmapped
address, refused write) are given in the register section.

The windows assume that ``pclk_i`` is no faster than ``clk_i`` and that
``tck_i`` is at most a quarter of the ``clk_i`` frequency. A request raised
after the window then reaches the bus side only after the bus side has seen
its request line low since its own reset, which it needs before it serves a
request.

Meeting points
--------------

.. list-table:: Requests that meet on one resource
   :header-rows: 1

   * - Resource
     - Requests
     - Outcome
   * - register file
     - APB and TAP access in the same cycle of ``clk_i``
     - APB first, then TAP in the next cycle. Each port has one access in the
       register file at a time, so a passed-over TAP request is taken in the
       cycle after the APB request, before any further APB request. Requests
       in different cycles are taken in order of arrival. An access arrives
       in the cycle of ``clk_i`` in which its port raises the request (at the
       ``pclk_i`` edge that ends the setup phase, or the ``tck_i`` edge that
       leaves Update-DR), because both crossings take the same number of
       ``clk_i`` edges from there to the register file.
   * - ``WIDTH`` register and the ingress
     - a write while a packet or partial word is in the ingress
     - the new width applies at the first word boundary between packets
   * - ``ERR`` bit
     - a write of one and a new event in the same cycle
     - the bit stays set
   * - ``STALE_CNT``, ``CRC_CNT``
     - counter clear and an event in the same cycle
     - the event is counted after the clear, so the counter reads 1
   * - ``CORE_STATUS`` fail bit
     - a clear and a new mismatch in the same cycle
     - the flag stays set
   * - layout sets of a node
     - two CONFIG packets before a DATA packet
     - the later accepted packet's set is pending
   * - layout sets of a node
     - an accepted CONFIG packet, then a lost CONFIG packet or a SYNC search
       before a DATA packet
     - the pending set of the lost packet's source is dropped and its active
       set retired, and the DATA packet is stale. ``ERR`` bit 11 is set.
   * - owner of a core slice
     - an LBIST start pulse and a stream claim in the same cycle
     - the stream owns the core, the start is refused and ``LBIST_REFUSED``
       is set
   * - LBIST run registers of a core
     - a write and a change of the core's owner
     - decided by the owner register in the cycle the write is performed. A
       write in the cycle the stream claims an idle core is performed. A write
       performed in the cycle after a ``START`` write, before the owner
       register has changed, is refused.
   * - ``CORE_STATUS`` bits 5:1 and 11
     - a write of one and a new event in the same cycle
     - the bit stays set
   * - settle time of a core
     - a ``CORE_SETTLE`` write while scan enable settles
     - the sequencer takes the settle time when a wait begins, in the cycle
       before ``scan_en_o`` rises and in the cycle before the last shift of a
       pattern. A wait that has begun keeps the value it took, and the new
       value applies from the next wait. The tile controller's quiet time
       before the tile reset is compared with the current value.
   * - diagnosis log of a core
     - a ``DIAG_CTRL`` clear and a failing shift cycle in the same cycle
     - the failing cycle is kept as entry 0 with a count of 1
   * - ingress insertion point
     - a ``LAUNCH`` write while a stream CONFIG packet is partly through the
       ingress
     - the launch waits until the packet has left the ingress and is then
       decided. It is refused when the packet was accepted with an epoch other
       than the active one, because that layout is then pending.
   * - staging registers
     - a write to ``0x100`` to ``0x1FC`` while a launch is outstanding
     - not performed, error. The launch uses the values it found.
   * - ``LAUNCH``
     - a second ``LAUNCH`` write while the first is outstanding
     - the second is not performed, answers with an error and sets ``ERR``
       bit 10. The first completes normally.

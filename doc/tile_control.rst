Tile control
============

Each core has a tile controller (``cpn_tile_ctl``) that prepares its tile for
a test and returns it to service afterwards. Before any scan activity it
drains the tile's fabric traffic and isolates the tile, and only then grants
the test permit to the core slice. After the test it waits for scan to go
quiet, resets the tile, removes the isolation and releases the drain. The
permit, together with the live isolation acknowledge, gates scan enable, shift
and the OCC request, so a tile that is not isolated never sees any of them.

The controller runs on ``clk_i`` in the tile-control reset domain
(``tile_ctl_rst_ni``), apart from the bus domain that holds the core slice.

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Meaning
   * - ``test_req_i``
     - in
     - the slice wants a test (level)
   * - ``capture_req_i``
     - in
     - the slice wants a capture (level, held until answered)
   * - ``scan_active_i``
     - in
     - the slice's scan enable is, or is about to be, high
   * - ``grant_o``
     - out
     - test permit (level)
   * - ``refuse_o``
     - out
     - the test was refused, held until ``test_req_i`` falls
   * - ``scan_allow_o``
     - out
     - permit AND synchronized isolation acknowledge, registered
   * - ``capture_done_o``, ``capture_err_o``
     - out
     - one-cycle answer to a capture request
   * - ``settle_i``
     - in
     - settle time in cycles, from ``CORE_SETTLE``
   * - ``drain_timeout_i``, ``iso_timeout_i``, ``reset_timeout_i``,
       ``occ_timeout_i``
     - in
     - timeouts in cycles (19 bits), from the register file
   * - ``drain_req_o``, ``drain_ack_i``
     - out, in
     - fabric drain handshake
   * - ``iso_req_o``, ``iso_ack_i``
     - out, in
     - isolation handshake with the power controller
   * - ``tile_rst_req_o``, ``tile_rst_ack_i``
     - out, in
     - tile reset handshake
   * - ``occ_req_o``, ``occ_ack_i``
     - out, in
     - capture request to the tile's on-chip clock controller
   * - ``err_o``
     - out
     - one-cycle error events (refused, OCC timeout, restore timeout)
   * - ``evt_o``
     - out
     - one-cycle events (stray acknowledge, capture refused)
   * - ``phase_o``
     - out
     - the controller's phase (idle, in a test, restoring)

Every output toward the slice and the registers comes straight from a flop.
The timeouts come from the global timeout registers (see Registers, Tile
timeouts), which every core shares.

Handshakes
----------

The drain, isolation, tile reset and OCC handshakes are four-phase: the
request rises, the acknowledge rises, the request falls, the acknowledge falls.
Each acknowledge passes a two-stage synchronizer, and the far side is expected
to synchronize the request. The controller keeps three rules on every
handshake, whatever the acknowledges do:

* a request rises only after a cycle in which its synchronized acknowledge was
  low;
* a request falls only after a cycle in which its synchronized acknowledge was
  high, even after a timeout, unless the tile-control reset drops it;
* every request port comes straight from a flop.

The OCC request also needs the synchronized isolation acknowledge high in the
cycle before it rises. That condition gates only the rise. Once raised, the
OCC request stays up until its own acknowledge arrives, even if the isolation
acknowledge falls and rises again meanwhile.

A wait starts in the first cycle in which the synchronized acknowledge differs
from the request, and that includes waiting for an acknowledge left high to
fall before a request may rise. A wait with timeout ``N`` cycles times out in
its ``N + 1``-th cycle, and the error event follows one cycle later. The
timeout is reported once per wait. The request then stays as it is, and the
handshake completes normally if the acknowledge comes later.

Each wait takes its timeout from the timeout input in the cycle before the
wait begins and keeps it to its end, so a register write during a wait changes
only later waits. The Quiesce wait and the test request's own wait (see
Timeouts and errors) keep theirs in the same way. A handshake wait that is
open when the controller leaves its reset takes its timeout at the end of the
start-up check, two cycles after the reset ends.

After a reset of the controller every synchronized acknowledge reads high
until its synchronizer has refilled, two cycles after the reset ends, so a
wait on an acknowledge left high starts in the first cycle after the reset. No
timeout fires before the refill, so a timeout never fires while no handshake
is outstanding.

Every timeout must be at least 2 cycles, the depth of the acknowledge
synchronizer, because a shorter one would expire before any acknowledge could
be seen. The register file refuses a smaller count, and ``cpn_top`` checks the
reset values of its timeout parameters at elaboration. In simulation an
assertion also checks the values on the timeout ports.

Test sequence
-------------

.. list-table::
   :header-rows: 1

   * - Step
     - Controller action
     - Moves on when
   * - Idle
     - every request low
     - ``test_req_i`` is high, no refusal is held, and every handshake is
       idle (request and synchronized acknowledge low). A request that finds
       an acknowledge whose wait has timed out is refused instead.
   * - Drain
     - raises ``drain_req_o``
     - the drain acknowledge arrives
   * - Isolate
     - raises ``iso_req_o``
     - the isolation acknowledge arrives
   * - Granted
     - ``grant_o`` high. ``scan_allow_o`` follows the isolation acknowledge.
     - ``test_req_i`` falls
   * - Quiesce
     - ``grant_o`` and ``scan_allow_o`` low
     - ``scan_active_i`` has been low for ``settle_i`` cycles with
       ``scan_allow_o`` low, and the OCC request and acknowledge are both low
   * - Tile reset
     - raises ``tile_rst_req_o``, then drops it at its acknowledge
     - the tile reset acknowledge has fallen again
   * - Release isolation
     - drops ``iso_req_o``
     - the isolation acknowledge has fallen
   * - Release drain
     - drops ``drain_req_o``
     - the drain, tile reset and OCC acknowledges are all low

If ``test_req_i`` falls before the permit, the controller releases what it
has raised (isolation first, then drain) without a tile reset, because the
tile has seen no scan activity.

``grant_o`` and ``refuse_o`` are registered from the step and the refusal
flag, so they lag ``test_req_i`` by two cycles. Either can be high in the
cycle in which the request falls and in the cycle after, and therefore in the
first cycle of a new request that rises after a single low cycle. A grant or
refusal seen while ``test_req_i`` is high and was high in the cycle before
always belongs to that request, and the core slice takes no other (see Core
slice, Tile-controller outputs).

Phase
-----

``phase_o`` tells software where the controller stands. It is registered
from the step, so it shows the step of the previous cycle.

.. list-table::
   :header-rows: 1

   * - Value
     - Phase
     - Steps
   * - 0
     - idle
     - Idle
   * - 1
     - in a test
     - Drain, Isolate, Granted
   * - 2
     - restoring
     - start-up check, Quiesce, Tile reset, Release isolation, Release drain

Value 3 is never shown. The phase reads 2 from the reset of the controller
until the end of its start-up check, and a restore that waits for a missing
acknowledge keeps it at 2. The phase is never 0 in the cycle after a restore
timeout event, and the event reaches ``CORE_STATUS`` in the cycle after that,
so a read that shows phase 0 after a restore also shows its timeouts (see
Registers, Core registers).

The permit needs the drain request up and the isolation handshake complete. A
drain acknowledge that falls after the drain step does not hold the permit off
or end the test, and it is reported as described under Timeouts and errors.

The slice asks for a test while a layout names the core or while it still
owns a stream test, so ``test_req_i`` falls only once the slice has drained.
A new request that arrives during the release waits until the controller is
idle.

Captures
--------

While the permit is granted, a rising ``capture_req_i`` raises ``occ_req_o``
once the synchronized OCC acknowledge is low. When the acknowledge arrives,
``capture_done_o`` pulses and the request falls. The next capture can start
only after ``capture_req_i`` has fallen and the acknowledge has fallen.

Each capture request gets exactly one answer, ``capture_done_o`` or
``capture_err_o``. An OCC timeout pulses ``capture_err_o`` and the OCC timeout
error, and a later acknowledge then drops the request with no second answer.
A capture request that the slice withdraws (because of a bus reset) gets no
answer.

The OCC request is raised only under the permit and with the synchronized
isolation acknowledge high. Once raised it is held until its acknowledge
arrives, even if the permit is withdrawn or the isolation acknowledge falls
meanwhile, because the clock controller may already be pulsing the tile. The
Quiesce step waits for it.

A capture request that cannot start is answered with ``capture_err_o`` at
once, one cycle after the request. That happens without the permit, while the
synchronized isolation acknowledge is low under the permit, and while an OCC
handshake that has timed out has not yet returned to idle. A capture request is
therefore answered no later than ``2T + 2`` cycles after the cycle in which
it rises, where ``T`` is the OCC timeout, unless the controller is reset
meanwhile.

The isolation acknowledge should stay high for as long as the permit is
granted. If it falls, ``scan_allow_o`` falls in the cycle after the
synchronized acknowledge and stays low until it returns, so scan enable and
shift are held off, and a capture asked for in that time gets an error. The
controller keeps the isolation request up and does not end the test. A
capture already raised completes as usual. The core slice ends its test with
an error if its sequencer wants scan enable in a cycle with ``scan_allow_o``
low (see the Core slice document), so a drop never changes a test result
silently. A drop that lasts longer than the isolation timeout also raises the
stray acknowledge event.

Timeouts and errors
-------------------

.. list-table::
   :header-rows: 1

   * - Wait
     - Timeout
     - Outcome
   * - Drain acknowledge in Drain, ``test_req_i`` high
     - ``drain_timeout_i``
     - refused: ``refuse_o`` rises and the refused event pulses. The drain
       request stays up until its acknowledge, then is released.
   * - Isolation acknowledge in Isolate, ``test_req_i`` high
     - ``iso_timeout_i``
     - refused, as above. Isolation and drain are then released in order.
   * - drain or isolation acknowledge still awaited after ``test_req_i`` fell
       in Drain or Isolate (as after a bus reset), including a timeout in the
       cycle in which ``test_req_i`` falls
     - that handshake's timeout, counted from its request
     - restore timeout event, because the controller is then releasing the
       tile and no test is asked for. The request stays up until its
       acknowledge, then is released.
   * - OCC acknowledge (rise or fall)
     - ``occ_timeout_i``
     - OCC timeout event, and ``capture_err_o`` for a waiting capture
   * - Quiesce
     - ``reset_timeout_i``, counted from the start of Quiesce
     - restore timeout event
   * - any handshake during Quiesce, Tile reset, Release or the start-up
       check
     - that handshake's timeout
     - restore timeout event
   * - drain acknowledge fallen in Isolate or Granted, isolation acknowledge
       fallen in Granted
     - that handshake's timeout
     - stray acknowledge event. The test goes on.
   * - a drain, isolation or tile reset acknowledge that rises in Idle, or a
       tile reset acknowledge that rises in Drain, Isolate or Granted
     - that handshake's timeout
     - stray acknowledge event. While the acknowledge stays high, a test
       request in Idle is refused.
   * - an OCC acknowledge that rises outside a capture, in Idle, Drain,
       Isolate or Granted
     - ``occ_timeout_i``
     - OCC timeout event. While the acknowledge stays high, a test request
       in Idle is refused.
   * - test request before Drain
     - the request's own limit ``L``, given below
     - refused, as above

A restore that has timed out keeps waiting, so the tile stays isolated until
the missing acknowledge arrives. While it waits, or while any handshake wait
that has timed out is still open during the restore (as after a drain timeout
in the cycle in which ``test_req_i`` falls), a test request is refused at
once, so the node holding the core's DATA header does not wait on a tile that
may never return. ``refuse_o`` stays high until ``test_req_i`` falls, and
``grant_o`` and ``refuse_o`` are never high together.

Every drain, isolation and tile reset timeout raises exactly one event:

* the refused event when it is the wait of the Drain or Isolate step and
  ``test_req_i`` is high;
* the restore timeout event when the controller is restoring (start-up check,
  Quiesce, Tile reset or Release), or when it is the wait of the Drain or
  Isolate step and ``test_req_i`` is low;
* the stray acknowledge event otherwise, which is in Idle, Granted, and in
  Drain or Isolate for a handshake other than the step's own.

An isolation acknowledge that timed out high before Isolate refuses the test
on entry to Isolate. Every OCC timeout raises the OCC timeout event, and one
during the restore raises the restore timeout event as well. The Quiesce
timeout raises the restore timeout event.

An acknowledge that stays high in Idle would otherwise hold a test request off
for ever, while stage A of the node holds the applying header. Once that
acknowledge's wait has timed out, a test request in Idle is refused. The
refused event follows two cycles after the timeout, and ``refuse_o`` rises a
cycle later. A request made before the timeout waits for it, so with an
acknowledge stuck high the request is refused no later than ``T + 4`` cycles
after its wait began, where ``T`` is that handshake's timeout. An
acknowledge that falls before its timeout lets the request go on to Drain.

A far side that toggles an acknowledge on its own restarts that handshake's
wait each time, so no handshake wait need ever time out. A test request
therefore has a wait of its own, which runs while the request is high and not
refused and the controller is in the start-up check, Idle, Quiesce, Tile reset
or Release. It is cleared when the request falls, when it is refused and when
the controller goes on to Drain. Its limit in cycles is

``L = S + 3R + I + D + 20``

where ``S`` is ``settle_i``, ``R``, ``I`` and ``D`` are ``reset_timeout_i``,
``iso_timeout_i`` and ``drain_timeout_i`` in cycles, and 20 allows each of the
five restore steps two cycles above the acknowledge synchronizer depth. The
sum is formed in a register stage that loads in every cycle in which the
request does not wait and holds while it waits, so the wait keeps the ``L``
of the cycle before it began. The stage is not loaded until the first cycle
after the controller's reset, so the wait does not run in that first cycle. A
request still waiting ``L`` cycles after its wait began is refused in that
cycle, as for a timed-out acknowledge, unless the controller goes on to Drain
in the same cycle. The refused event follows a cycle later and ``refuse_o``
two cycles later. A restore in which every step meets its own timeout ends
well within ``L``, so the limit never cuts a legal restore short, provided the
timeouts were not lowered between the start of a restore wait and the start
of the request's wait. Once in Drain the request is answered within the drain
and isolation timeouts.

A capture request answered with ``capture_err_o`` while the permit is granted
and the synchronized isolation acknowledge is low, before its OCC request has
risen, also raises the capture refused event. A capture without the permit
and one behind a timed-out OCC handshake raise no event of their own.

The events are one cycle long and come from flops, one cycle after their
cause (the refused event as described above). They set the ``REFUSED``,
``OCC_TIMEOUT``, ``RESTORE_TIMEOUT``, ``STRAY_ACK`` and ``CAPTURE_REFUSED``
bits of the core's ``CORE_STATUS`` register.

Resets
------

.. list-table::
   :header-rows: 1

   * - Reset
     - Effect on the controller
   * - ``tile_ctl_rst_ni``
     - ``grant_o``, ``scan_allow_o`` and the other outputs toward the slice
       fall on the second rising edge of ``clk_i`` after the reset is
       asserted, so scan enable falls one cycle later. Every request to the
       tile (drain, isolation, tile reset, OCC) falls on the fourth rising
       edge, when the top asserts the controller's ``rst_ni``. Until then, and
       at power-up, the request ports hold their previous values. This reset is asserted
       only together with the tiles' own resets.
   * - ``rst_ni`` (bus domain) alone
     - the slice drops ``test_req_i`` and ``capture_req_i``. The controller
       withdraws the permit and runs the normal restore. An OCC request already
       raised is held until its acknowledge arrives or the restore times out.

Both reset inputs of the controller come from the tile-control reset and are
asserted and released on ``clk_i`` edges, so a reset of one domain never
changes a signal of the other domain near its sampling edge. The request port
flops hold their value while the controller's state is in reset and fall on
the second input (``rst_ni``), which the top asserts two edges after the first
(``rst_sync_ni``). Scan enable at the slice's port, gated by scan allow, falls
a cycle before the isolation request.

After its reset the controller waits two cycles for the acknowledge
synchronizers to refill (they read high until then) and then waits for every
acknowledge to fall. Its requests are already low at that point, so a tile
that was isolated is being reconnected by its power controller, and the
controller asks for no tile reset, because the tiles' own resets are asserted
with this one. A test request is taken only after every acknowledge has
fallen, so a stale acknowledge can never grant a permit.

A test request that is still up when the controller leaves its reset is
served again from the drain step. The core slice, not the controller, knows
whether its test had already run on the tile: a slice that loses the permit
while its stream test is active ends that test with an error (see the core
slice section). A capture request made while the permit is not granted is
answered at once with ``capture_err_o``, so the slice does not wait.

Core slice
==========

The core slice holds everything of one core that sits on the bus clock: the
network node, the shift and capture sequencer, the decompressor, the
compactor, the owner register, the LBIST controller with its MISR, and the
diagnosis log. The node hands the core's shift words to the sequencer one at a
time and takes one response word back for each of them. The sequencer counts
the words of each pattern, drives scan enable and the shift pulse, asks the
tile controller for captures, and steers the decompressor and the compactor.
During logic BIST the LBIST controller takes the node's place as the source of
shift words. The stream formats and the meaning of every bit are given in the
Per-core bit streams document, logic BIST in the Logic BIST document and the
log in the Diagnosis document.

::

                +--------------------------- core slice ----------------------------+
   stream  ---->| node  --word-->  sequencer --step--> decompressor --> scan_in_o   |--> tile
   stream  <----|       <--resp--  compactor <--tags--               <-- scan_out_i |<-- tile
                |                  sequencer --> scan_en_o, shift_o                 |--> tile
                |                  sequencer <-> capture request, done, error       |<-> tile controller
                | lbist ctl --word-->  (in place of the node while LBIST owns)      |
                |                  compactor --> MISR, diagnosis log                |--> registers
                | owner <-- node sets, start, drained                               |
                +-------------------------------------------------------------------+

Ports
-----

.. list-table:: Core slice ports
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Description
   * - ``clk_i``
     - in
     - 1
     - bus clock
   * - ``rst_ni``
     - in
     - 1
     - bus-domain reset, asynchronous assert, synchronous release
   * - ``rst_sync_ni``
     - in
     - 1
     - bus-domain reset asserted and released on ``clk_i`` edges, for the
       flops that feed the tile controller
   * - ``up_beat_i``, ``up_valid_i``, ``up_ready_o``
     - in, in, out
     - beat
     - stream from the previous node
   * - ``dn_beat_o``, ``dn_valid_o``, ``dn_ready_i``
     - out, out, in
     - beat
     - stream to the next node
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
     - shift pulse, one cycle per shift
   * - ``test_req_o``
     - out
     - 1
     - the core needs its test permit
   * - ``scan_active_o``
     - out
     - 1
     - scan enable before the permit gating
   * - ``capture_req_o``
     - out
     - 1
     - capture request, a level
   * - ``grant_i``, ``refuse_i``
     - in
     - 1
     - test permit granted or refused by the tile controller
   * - ``scan_allow_i``
     - in
     - 1
     - permit and synchronized isolation acknowledge
   * - ``capture_done_i``, ``capture_err_i``
     - in
     - 1
     - one-cycle pulses ending a capture request
   * - ``settle_i``
     - in
     - 4
     - settle cycles (``CORE_SETTLE``)
   * - ``active_o``, ``pending_o``
     - out
     - layout
     - the node's active and pending sets
   * - ``fail_o``
     - out
     - 1
     - sticky fail flag
   * - ``fail_clear_i``
     - in
     - 1
     - one-cycle clear of the fail flag
   * - ``evt_o``
     - out
     - events
     - the node's stream events
   * - ``lbist_start_i``
     - in
     - 1
     - one-cycle pulse, software wrote START
   * - ``lbist_seed_i``
     - in
     - 48
     - ring seed of a run
   * - ``lbist_patterns_i``
     - in
     - 16
     - captures per run
   * - ``lbist_expected_i``
     - in
     - 64
     - expected signature
   * - ``lbist_mask_i``
     - in
     - 256
     - compactor mask of a run, 1 lets the chain through
   * - ``owner_o``
     - out
     - ``owner_e``
     - owner register (Idle, Stream or Lbist)
   * - ``lbist_refused_o``
     - out
     - 1
     - pulse, START refused because the stream owns the core
   * - ``lbist_busy_o``, ``lbist_done_o``, ``lbist_pass_o``
     - out
     - 1
     - run in progress, end-of-run pulse, result
   * - ``lbist_signature_o``
     - out
     - 64
     - the MISR
   * - ``diag_o``, ``diag_entries_o``, ``diag_fail_count_o``
     - out
     - log
     - first-fail log, filled entries and fail count
   * - ``diag_clear_i``
     - in
     - 1
     - one-cycle clear of the log and count

All of these are in the bus domain. The LBIST inputs are read during a run
and must not change between an accepted start and done.

Pipeline
--------

The sequencer takes at most one word per cycle. A word is taken on the edge
that ends the cycle in which the node's ``word_valid_o`` and the sequencer's
ready are both high (cycle 0 below). Every word that is not an end marker
passes through the same four stages in order, so responses leave in word order
whatever their kind.

.. list-table:: Stages of one word
   :header-rows: 1

   * - Cycle
     - Stage
   * - 0
     - Handshake. The ring steps and the chain inputs are registered on the
       edge that ends this cycle, together with the shift pulse, the mask
       controls and the word's tag.
   * - 1
     - ``shift_o`` is high for a shift word. The tile shifts on the edge
       that ends this cycle, and the same edge registers ``scan_out_i``.
   * - 2
     - The registered tails are masked and compacted.
   * - 3
     - The compacted bits are compared and the response word is written into
       the response queue. The same cycle feeds the MISR and the diagnosis
       log, which are updated on the edge that ends it.
   * - 4
     - The response is valid toward the node, unless earlier responses are
       still queued.

The response queue has 8 entries. The sequencer counts the words it has taken
whose responses the node has not yet taken and stops taking words at 8, so the
queue never overflows, and with the node taking every response at once the
count stays at 4 and the rate is one word per cycle. An end marker has no
response and takes no queue entry.

Sequencer
---------

Word count
~~~~~~~~~~

A pattern is its mask words, then 6 init words, then 32 shift words. The mask
word count is 32 in stream mode and 11 in compare mode, and zero when mask
reload is off. The count starts again at the first word of a pattern on a word
with ``restart`` set and on the first word after an end marker or a reset.
Mode and mask reload are taken from each word.

.. list-table:: Word kinds
   :header-rows: 1

   * - Kind
     - Action
     - Response
   * - mask word ``k``
     - bits ``W-1:0`` are written to the staging mask of chains ``W*k`` to
       ``W*k+W-1`` (``W`` is 8 or 24, bits past chain 255 are dropped)
     - zero
   * - init word
     - the ring steps with the word's channel bits. The first init word of a
       pattern steps from a cleared ring.
     - zero
   * - shift word
     - the ring steps, the chain inputs follow it, one shift pulse leaves, the
       tails are compacted. The first shift word of a pattern also copies the
       staging mask to the active mask.
     - compacted bits, and in compare mode the mismatch bits
   * - end marker
     - ends the core's test
     - none

During an LBIST run every word is a shift word (see LBIST words below).

Mask and init words never wait for the scan state. They are taken in every
state, during a capture as well, and their zero responses go out through the
pipeline at once. Only a shift word waits for scan enable to settle, and while
it waits the node and the ring stall.

States
~~~~~~

.. list-table:: Sequencer states
   :header-rows: 1

   * - State
     - Scan enable
     - Shift words
     - Leaves on
   * - Idle
     - low
     - none arrive
     - a word is taken: Rise
   * - Rise
     - high
     - taken in the last counted cycle
     - settle counted: Shift. Last shift word: Fall. End marker: Idle.
       Scan held off: Error.
   * - Shift
     - high
     - taken
     - last shift word of a pattern: Fall. End marker: Idle. Scan held off:
       Error.
   * - Fall
     - low after the last shift
     - wait
     - settle counted: Capture
   * - Capture
     - low
     - wait
     - ``capture_err_i``: Error. ``capture_done_i``: Rise, or Idle when an end
       marker is waiting.
   * - Error
     - low
     - taken, zero responses, no shift
     - end marker: Idle

The capture request is a flop of its own on ``rst_sync_ni``, set and cleared on
the same conditions as the Capture state.

LBIST words
~~~~~~~~~~~

While the owner is Lbist the sequencer takes its words from the LBIST
controller, and the node's word and response handshakes are held idle. Every
LBIST word is a shift word with zero channel bits, and the controller marks
whether its tails go into the MISR and whether it belongs to the final unload.
The sequencer then differs from a stream test in these points only.

* A shift word waiting in Idle moves the sequencer to Rise, because no mask or
  init word comes first to raise scan enable.
* The ring is never cleared, and the first shift word of a pattern does not
  copy the staging mask to the active mask.
* The last shift word of the final unload goes to Idle instead of Fall, so no
  capture follows it, and the next word starts a new pattern count.
* Responses are taken from the response queue as soon as they are valid and
  are not sent to the node.

Scan port timing
----------------

``scan_en_o`` and ``shift_o`` leave from the last register before the port,
and that register takes ``scan_allow_i`` as a gate. A cycle with
``scan_allow_i`` low is followed by a cycle with both outputs low. Scan enable
or a shift held off by the gate is an error of the test (see Scan held off),
so outside the error state both outputs always show what the sequencer
wanted in the cycle before.
``scan_in_o`` leaves from the decompressor's chain-input register, which follows
the ring state, so it changes after every init or shift word and only its value
in a shift cycle matters.

A tile shifts on the edge that ends a cycle in which ``scan_en_o`` and
``shift_o`` are both high. The slice registers ``scan_out_i`` on that edge, so
the registered tail is the bit that left the chain.

With ``S`` the value of ``settle_i``, scan enable behaves as follows. Each wait
takes ``S`` as it begins, in the cycle before ``scan_en_o`` rises and in the
cycle ``T - 1`` before the last shift, and a change of ``settle_i`` during the
wait applies from the next one.

* At the start of a test, scan enable rises in the cycle after the test's first
  word is taken. The first shift word is taken no earlier than the cycle
  ``max(S, 1) - 1`` after the first Rise cycle, so ``scan_en_o`` has been high
  for at least ``max(S, 1)`` cycles when ``shift_o`` first rises.
* If the last shift of a pattern is in cycle ``T``, ``scan_en_o`` is low from
  cycle ``T + 1`` and ``capture_req_o`` is high from cycle ``T + S + 1``.
* If ``capture_done_i`` is high in cycle ``D``, ``capture_req_o`` is low and
  ``scan_en_o`` high from cycle ``D + 1``, and the next shift is in cycle
  ``D + 1 + max(S, 1)`` at the earliest.

A settle of 0 thus gives one settle cycle before a shift and none before a
capture request.

Capture window
~~~~~~~~~~~~~~

Let the capture request rise in cycle ``R = T + S + 1`` and the done pulse
arrive in cycle ``D``, and let ``C = D - R`` be the tile controller's and the
OCC's share. The window from the last shift to the next shift is then

``W = C + S + max(S, 1) + 2`` cycles,

when the next pattern's first shift word is already waiting, as it is whenever
its mask and init words arrive during the capture. With the default settle of
2 the slice adds 6 cycles, so the specification's window of at most 16 cycles
leaves ``C`` at most 10 cycles.

End of a test
-------------

The node sends an end marker behind the core's last shift word. The sequencer
does not take the marker in Fall or Capture, so a capture started by the last
shift word is always completed first. When the capture ends with the marker
waiting, the sequencer goes to Idle without raising scan enable. In Rise, Shift
or Error the marker is taken at once. Scan enable then falls after the shift
already on its way to the port, if any, and the next word starts a new pattern
count.

Capture error
-------------

``capture_err_i`` in the Capture state ends the core's test with an error. In
a stream test the sticky fail flag is set one cycle later, so the core's compare
result never reads as a pass. From then on the sequencer takes every word at one
per cycle and answers each with a zero word, so no word that the node has queued
is left waiting. Scan enable, shift pulses and capture requests stay low, the
ring stays where it is, and the active mask is not copied again. Mask words
still write the staging mask. The state is left only through an end marker,
and the next word after it starts a new test.

Decompressor
------------

The ring generator is the 48-bit ring of the Per-core bit streams document, with
the feedback mask, injection positions and phase-shifter taps of the generated
ring table package. An init or shift word steps it once. At the grant of an
LBIST run the ring is loaded with ``lbist_seed_i`` in one cycle. The step of the first
init word of a pattern starts from zero. The phase shifter forms each chain
input as the XOR of three ring bits and its output is registered every cycle
from the ring's next state, so the chain-input register shows the phase shifter
of the new ring state in the cycle after each step and needs no load enable.

Compactor and compare
---------------------

The staging and active masks are both all ones after reset. At the grant of
an LBIST run the active mask is loaded from ``lbist_mask_i``, and the staging
mask is left as it is. A mask word writes
its bits into the staging mask in the cycle after it is taken, and the first
shift word of a pattern copies the staging mask to the active mask in the cycle
after it is taken, before its own tails are compacted. Compacted bit ``k`` is
the XOR of the registered tails of chains ``32k`` to ``32k+31`` ANDed with
their active mask bits.

In compare mode the mismatch bits are ``(compacted xor expected) and not compare
mask``. A shift word with any mismatch bit set sets ``fail_o``. The flag stays
set until ``fail_clear_i``, and a set in the same cycle as the clear wins.

Every other set of the flag in a stream test is a one-cycle event: a
``capture_err_i`` pulse, the sequencer's entry into its error state and the
loss of the permit (see below). The flag is never set again from the error
state while it lasts, so a clear written while the sequencer waits there for
its end marker sticks. A refusal is the exception: it sets the flag in every
cycle in which it holds, as described next.

A core refused its test permit must not read as a pass. ``fail_o`` is also set
two cycles after any cycle in which the node's refusal (the refusal taken
from ``refuse_i``, or the owner is Lbist) is high while the pending set or the
active set names the core (valid, with a mode other than off). The node
holds the applying header until the permit is granted or refused, so the
pending set names the core whenever a refusal arrives.

Tile-controller outputs
-----------------------

The slice is drained when the node is idle, the sequencer is in Idle with no
response owed, and no capture request is up.

The slice takes ``grant_i`` and ``refuse_i`` as answers to its request only
while ``test_req_o`` is high and was high in the cycle before, and masks them
otherwise. The tile controller's answer lags the request by two cycles (see
Tile control, Test sequence), so when the request falls and soon rises again,
as when the core joins again right after its last test drained, the grant or
refusal of that last test can still be high at the start of the new request.
The mask keeps the node's stage A holding the applying header until the
controller has restored the tile and answered the new request, and it keeps
such a stale answer from the refusal flag above, from the loss of the permit
below and from the LBIST controller. A real answer reaches the slice two cycles
after the request rises at the earliest, so the mask never delays one.

The node receives the permit through the owner register. Its grant is the
taken grant while the owner is Stream, and its refusal is the taken refusal or
an owner of Lbist, so a layout cannot activate the core during an LBIST run.

.. list-table:: Outputs to the tile controller
   :header-rows: 1

   * - Output
     - Value
   * - ``test_req_o``
     - the stream claims the core or the owner is Lbist (see the Logic BIST
       document)
   * - ``scan_active_o``
     - scan enable before the ``scan_allow_i`` gate, in step with
       ``scan_en_o``
   * - ``capture_req_o``
     - high from the end of the fall settle until the cycle after
       ``capture_done_i`` or ``capture_err_i``

Each of these is a flop reset by ``rst_sync_ni``, and none is a gate output
of flops on ``rst_ni``. While the capture request is up its next value depends
only on the tile controller's done and error pulses, so a bus reset does not
drop it before ``rst_sync_ni`` asserts. ``test_req_o`` follows its inputs one
cycle later.

Bus-domain reset
----------------

An assertion of ``rst_ni`` alone drops ``scan_en_o`` and ``shift_o`` at once.
The node forgets both layout sets, the sequencer returns to Idle with a new
pattern count, the ring and chain inputs clear, both masks return to all ones,
the response queue empties and ``fail_o`` clears. The owner returns to Idle,
an LBIST run ends without a done pulse, the MISR and ``lbist_pass_o`` clear, and
the diagnosis log and count empty. ``rst_sync_ni`` asserts on a
later edge and clears ``test_req_o``, ``scan_active_o`` and ``capture_req_o``.
The tile controller, which is not reset, sees the test request fall, completes
any OCC handshake in progress and restores the tile. A done or error pulse that
arrives with no capture request up is ignored. After release the slice takes a
word in the first cycle the node offers one, and the first word starts a new
pattern count.

Assertions
----------

.. list-table:: Concurrent checks of the slice
   :header-rows: 1

   * - Check
     - Property
   * - ``SliceShiftNeedsScanEnable``
     - ``shift_o`` only with ``scan_en_o``
   * - ``SliceNoShiftInCapture``
     - ``shift_o`` never with ``capture_req_o``
   * - ``SliceSettleBeforeShift``
     - scan enable high before every shift for at least the ``settle_i``
       taken by the rise wait
   * - ``SliceSettleBeforeCapture``
     - scan enable low when the capture request rises for at least the
       ``settle_i`` taken by the fall wait
   * - ``SliceCaptureHeld``
     - the capture request stays up until done or error
   * - ``SliceScanAllowed``
     - no scan enable or shift pulse in the cycle after ``scan_allow_i`` is low
   * - ``SeqScanLostIsError``, ``SeqScanPortAsWanted``, ``SliceScanLostFails``
     - scan held off by the gate moves the sequencer to Error and sets
       ``fail_o`` two cycles later outside LBIST, and otherwise the port
       follows the sequencer
   * - ``SeqShiftSettledAtPort``
     - ``scan_en_o`` high for at least ``max(S, 1)`` cycles when ``shift_o``
       is high
   * - ``SliceResponsePerWord``, ``SliceResponseBound``
     - a response only for a taken word, never more owed than queue entries
   * - ``CompactorTagToResponse``, ``CompactorResponseFromTag``
     - each taken word writes exactly one response, three cycles later
   * - ``SliceWordHold``, ``SliceResponseHold``
     - a word or response offered and not taken stays unchanged
   * - ``SeqIdleNoShiftWord``
     - outside LBIST, no shift word reaches the sequencer in Idle
   * - ``SliceGrantOfRequest``, ``SliceRefusalOfRequest``
     - a grant or refusal is taken only while the request is high, and only
       if it was low in an earlier cycle of the same request
   * - ``SliceJoinGranted``
     - the core becomes active in the node's active set only after a cycle
       with a taken grant, under the owner Stream

The checks of ownership, the LBIST run and the MISR are listed in the Logic
BIST document, and those of the log in the Diagnosis document.

Loss of the permit
------------------

A stream test that has had the permit and loses it while the core is still
active in the node's active set ran on a tile that the tile controller may
have reset, as after that controller's own reset. The slice then ends the
test as after a capture timeout. The sticky fail flag is set once, two
cycles after the first cycle with ``grant_i`` low. The sequencer enters its
error state, raises no scan enable, shift or capture again, and returns a zero
out word for every shift word until the end marker of a layout that turns the
core off. A core that is joining and has not had the permit is
not affected. An LBIST run that loses the permit while it shifts ends at once
(see Scan held off), and one that loses it between shifts ends at its next
capture, which the controller answers with an error.

Scan held off
-------------

The sequencer wants scan enable in every cycle whose next state is Rise or
Shift and in every cycle in which it takes a shift word. If ``scan_allow_i`` is
low in such a cycle, scan enable or a shift cannot reach the tile, and the
tile's chains may no longer follow the stream. This happens when the tile's
isolation acknowledge falls under the permit outside a capture window, and
just before the loss of the permit is seen. The test then ends with an error
on the next edge, whatever the state would otherwise have been.

* The sequencer enters its error state, as after a capture error, and answers
  every later word with a zero word until an end marker.
* In a stream test the sticky fail flag is set two cycles later, on the
  sequencer's entry into its error state, so the core's compare result never
  reads as a pass. The flag is set once per entry, so a clear written while
  the sequencer waits in its error state for the end marker sticks.
* In an LBIST run the LBIST controller sees the sequencer's error state one
  cycle later, takes one more word, which the sequencer answers with a zero
  word, and then sends its end marker, so the run ends with pass low. When
  the held-off scan came with the run's final word, the controller has
  already entered its drain step, and it goes back to send the end marker
  from there.

Both take the sequencer's registered error state rather than the held-off
scan itself, because that signal comes from the sequencer's next-state logic
and would otherwise lengthen the paths into the LBIST controller and the fail
flag.

A shift word taken in the cycle of the drop still gets a response from the
compactor, formed from tails that were not shifted, and the fail flag covers
it. A drop of scan allow while scan enable is low anyway (in Idle, Fall,
Capture or Error) costs nothing, so a drop inside a capture window is harmless
only if scan allow is high again in the cycle of ``capture_done_i``. Because
every cycle with scan enable wanted needs scan allow, a shift that is taken
always reaches the port with a scan enable that has settled.

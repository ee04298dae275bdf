Logic BIST
==========

Logic BIST tests a core without the stream. The core slice runs its ring
generator as a pseudo-random pattern generator from a seed register, shifts
its output into the chains through the phase shifter, captures through the
tile controller as for a stream test, and folds the compacted response of every
shift into a 64-bit MISR. Software starts a run, waits for done, and reads the
signature and a pass flag that compares it with an expected value. The
sequencer, decompressor, compactor and tile controller are the ones that serve
stream tests, so scan enable, settle, capture and isolation behave exactly as
they do there.

Ownership
---------

Each core slice has one owner register with the values Idle, Stream and Lbist.
A single arbiter in the bus domain sets it once per cycle.

The stream claims the core while the node's pending or active set names it
with mode stream or compare, and, once the owner is Stream, until the slice is
drained of the test (see the Core slice document). LBIST claims the core with
a start pulse.

.. list-table:: Owner transitions
   :header-rows: 1

   * - Owner
     - Condition
     - Next owner
     - Start pulse
   * - Idle
     - stream claim
     - Stream
     - refused
   * - Idle
     - start pulse, no stream claim
     - Lbist
     - accepted
   * - Stream
     - no stream claim
     - Idle
     - refused
   * - Lbist
     - run ended and the slice drained
     - Idle
     - ignored

A stream claim wins over a start pulse in the same cycle. A refused start
pulses ``lbist_refused_o`` one cycle later and changes nothing else. A start
pulse while the owner is Lbist has no effect, because the register file
refuses writes to a core's LBIST registers unless the core is idle.

While the owner is Lbist the node sees a refusal (its ``refuse_i`` is the
refusal taken from the tile controller OR owner Lbist) and never a grant (its
``grant_i`` is the taken grant AND owner Stream). A layout that activates the
core during a run is therefore applied with the core off for its whole epoch,
and the core's sticky fail flag is set as for any refusal. The run is not
disturbed.

The slice requests a test from its tile controller while the stream claims the
core or the owner is Lbist. The tile controller drains, isolates and grants for
LBIST as for a stream test, and restores and resets the tile when the request
falls. When a layout naming the core becomes pending during a run, the request
stays up from the run into the stream test and the tile is not reset between
them.

Run
---

A run uses the following inputs, which must stay unchanged from the start
pulse to done.

.. list-table:: Run inputs
   :header-rows: 1

   * - Input
     - Width
     - Meaning
   * - ``lbist_seed_i``
     - 48
     - ring state loaded at the grant
   * - ``lbist_patterns_i``
     - 16
     - number of captures ``P``
   * - ``lbist_mask_i``
     - 256
     - active compactor mask for the run, 1 lets the chain through
   * - ``lbist_expected_i``
     - 64
     - expected signature

An accepted start clears the MISR and raises ``lbist_busy_o`` in the next
cycle. The run then proceeds as follows.

#. The slice waits for the tile controller's grant, taken only once the
   request has been high for two cycles (see Core slice, Tile-controller
   outputs). In the cycle after the grant is seen, the ring is loaded with
   ``lbist_seed_i`` and the compactor's active mask with ``lbist_mask_i``.
#. Unload 0 shifts 32 times. Each shift steps the ring once with all channel
   bits zero (the ring step of the Per-core bit streams document), loads the
   phase shifter outputs of the new ring state into the chains and takes one
   shift pulse. Its compacted bits are discarded, because the chains still
   hold what was in the tile before.
#. A capture follows, through the same settle cycles, capture request and OCC
   handshake as a stream capture.
#. Unloads 1 to ``P`` repeat the 32 shifts, and each is followed by a capture
   except unload ``P``. The compacted bits of every shift of these unloads
   update the MISR.
#. When the last response has passed the compactor, ``lbist_done_o`` pulses
   for one cycle and ``lbist_busy_o`` falls in the same cycle.

The ring is never cleared or injected during a run, so shift ``j`` of unload
``u`` sees the ring state after ``32 * u + j + 1`` steps from the seed. Shifts
run at one per cycle with scan enable held high, so a run takes ``32 * (P + 1)``
shift cycles and ``P`` capture windows. Scan enable rises and settles before the
first shift and after every capture as described in the Core slice document.
With ``P`` of 0 the run is one load of 32 shifts with no capture, and the
signature stays zero.

MISR
----

The MISR holds 64 bits ``m``. For a shift with compacted bits ``c`` (the 8
compactor outputs, masked by ``lbist_mask_i``)

``m' = ({m[62:0], 0} xor (m[63] ? F : 0)) xor D(c)``

where ``F`` is ``0x1B`` (the polynomial ``x^64 + x^4 + x^3 + x + 1``) and
``D(c)`` has bit ``8k`` equal to ``c[k]`` for ``k`` from 0 to 7 and all other
bits zero. The MISR is cleared by an accepted start and by the bus-domain
reset, and it is updated only by the shifts of unloads 1 to ``P``, exactly
``32 * P`` times in a run without error. In a run that ends with a held-off
scan (see Scan held off in the Core slice document), a shift word of these
unloads that is taken in the cycle of the drop also updates it, although its
shift did not reach the tile. Its value is ``lbist_signature_o`` at all times.

Result
------

.. list-table:: Run results
   :header-rows: 1

   * - Output
     - Meaning
   * - ``lbist_busy_o``
     - high from the cycle after an accepted start to the done pulse
   * - ``lbist_done_o``
     - one-cycle pulse at the end of every accepted run, refused and failed
       runs included
   * - ``lbist_pass_o``
     - signature equals ``lbist_expected_i`` and the run had no refusal and
       no capture timeout. Set with the done pulse and held until the next
       accepted start, which clears it.
   * - ``lbist_signature_o``
     - the MISR
   * - ``lbist_refused_o``
     - one-cycle pulse for a start refused because the stream owns the core

The owner returns to Idle in the cycle after done at the earliest, once the
slice is drained. The tile controller then restores the tile as after a stream
test.

Errors
------

If the tile controller refuses the test (drain or isolation timeout), the run
ends at once. Done pulses with pass low and the signature zero, and no shift
takes place.

A capture timeout (``capture_err_i``) ends the run with pass low. The
sequencer takes the shift word that was waiting for the capture without a
shift and is then returned to idle, the MISR is not updated again, and done
pulses when the slice is drained. The tile controller keeps its OCC request
until the acknowledge comes and restores the tile as usual.

A bus-domain reset during a run ends it with no done pulse. The owner returns
to Idle, the MISR, busy and pass clear, and the tile controller restores the
tile when the test request falls.

Assertions
----------

.. list-table:: Concurrent checks of LBIST and ownership
   :header-rows: 1

   * - Check
     - Property
   * - ``OwnerNoStreamToLbist``, ``OwnerNoLbistToStream``
     - the owner never passes between Stream and Lbist without Idle
   * - ``OwnerStreamByClaim``, ``OwnerLbistByStart``
     - Stream is entered only on a stream claim, Lbist only on a start with no
       stream claim
   * - ``OwnerStreamHeld``, ``OwnerLbistHeld``
     - the owner holds while its claim, run or drain lasts
   * - ``OwnerStreamWins``
     - a start with a stream claim from Idle gives Stream and a refusal
   * - ``SliceLbistNoNodeWord``, ``SliceLbistNotActive``, ``SliceStreamNotLbist``
     - no stream word and no active stream layout while LBIST owns the core,
       and no run while the stream owns it
   * - ``SliceLbistShiftGranted``, ``LbistRunAfterGrant``
     - no LBIST shift without the grant
   * - ``SliceSignatureInLbist``, ``SliceSignatureAfterFirstUnload``,
       ``SeqSignatureOnShift``
     - the MISR changes only on shifts of LBIST unloads 1 to ``P``
   * - ``SeqLbistShiftOnly``, ``SeqLbistNoInit``
     - an LBIST word is a shift word, and the ring is not cleared and the
       staging mask not copied during a run

Per-core bit streams
====================

A core's in stream is the bits of its field, taken frame after frame in
ascending frame bit order, in every DATA frame that its node processes with
the core active. Its out stream has exactly the same length and replaces the in
stream bit for bit at the same positions, with no lag: the response to shift
word ``j`` leaves in the frame bits where shift word ``j`` arrived.

Shift words
-----------

The in stream is cut into shift words of 8 bits in stream mode and 24 bits in
compare mode. Bit 0 of a shift word is its first bit in the stream. A field is
a whole number of shift words, so a shift word never spans two frames, but it
may span two or, at 8-bit width of the source's view, several bus words.

.. list-table:: Shift words
   :header-rows: 1

   * - Word
     - In bits
     - Out bits
   * - stream, shift
     - 7:0 channels
     - 7:0 compacted response
   * - compare, shift
     - 7:0 channels, 15:8 expected, 23:16 compare mask
     - 7:0 compacted response, 15:8 mismatch, 23:16 zero
   * - mask, either mode
     - 8 or 24 per-chain mask bits
     - zero
   * - init, either mode
     - 7:0 channels, the rest ignored
     - zero

Pattern structure
-----------------

A pattern is the mask words (32 in stream mode, 11 in compare mode, none when
mask reload is off), then 6 init words, then 32 shift words, then a capture.
The core counts its words from the first word it receives after becoming
active, after a change of its mode or mask reload setting, and after its test
ended. A core that stays active with the same mode and mask reload keeps its
position across a layout change.

Mask word ``k`` of a pattern carries the mask bits of chains ``W * k`` to
``W * k + W - 1``, where ``W`` is the shift word width, bit 0 first. Bits past
chain 255 (the last 8 bits of the eleventh compare-mode mask word) are ignored.
A mask bit of 1 lets the chain's response through and 0 blocks it. Mask words
fill a staging mask. The staging mask becomes the active mask at the first shift
word of the pattern, so the mask sent with pattern ``n + 1`` applies to the
unload of pattern ``n``'s response. Both masks are all ones after reset.

Decompressor
------------

The ring generator holds 48 bits ``r``. One step with channel bits ``c`` is

* ``r'[0] = r[47]`` and ``r'[i] = r[i-1] xor (r[47] and F[i])`` for ``i`` from
  1 to 47, where ``F`` is the feedback mask of the characteristic polynomial
  ``x^48 + x^28 + x^27 + x + 1`` (``F`` has bits 0, 1, 27 and 28 set);
* then ``r'[P[k]]`` is inverted where ``c[k]`` is 1, for the injection positions
  ``P = (3, 9, 15, 22, 30, 35, 41, 46)``.

Every init word and every shift word makes one step with its channel bits. The
first init word of every pattern starts from a cleared ring, so each pattern's
stimulus depends on that pattern's words only.

On a shift word, after the step, chain ``i`` receives the XOR of three bits of
the new ring state, named by row ``i`` of the phase shifter table. The table,
the feedback mask and the injection positions are the constants of the
generated ring table package, written by the pattern tool's ring table script.

Chains and tile
---------------

Each of the 256 chains holds 32 flops. Position 0 is the scan-in end and
position 31 the tail. One shift moves every chain by one position towards the
tail. The bit loaded by shift word ``j`` (0 to 31) of a pattern ends at
position ``31 - j``.

The tail that leaves the chain during shift word ``j`` is what the chain held at
position 31 before that shift. During the 32 shift words of pattern ``n + 1``
the chains therefore unload the state captured at the end of pattern ``n``, tail
first. The response to the last pattern is unloaded by one more pattern.

A capture is launch-on-capture. The on-chip clock controller gives the tile two
functional pulses, so the chain state after a capture is ``F(F(s))`` for the
tile's capture function ``F``.

Compactor and compare
---------------------

Output bit ``k`` (0 to 7) of the compactor for a shift word is the XOR, over
chains ``32 * k`` to ``32 * k + 31``, of each chain's tail ANDed with its active
mask bit. In compare mode

* mismatch = (compacted xor expected) and not compare mask, bit for bit;
* any mismatch bit set sets the core's sticky fail flag, which stays set until
  software clears it.

The out word of a shift word is formed from the tails of that same shift, as the
table of shift words gives.

End of a test
-------------

When a layout turns the core off, its node sends an end marker behind the
core's last shift word. The core completes a capture already requested, unloads
nothing more, and returns to idle with scan enable low. Its next test starts a
new pattern count. A capture started by the last shift word of a pattern is
completed even when the end marker follows at once.

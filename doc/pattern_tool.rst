Pattern tool
============

The pattern tool produces the per-core pattern files that the top-level
testbench plays through the network, and it grades them. It models the core
scan path as specified in Per-core bit streams, from the channel bits to the
compactor outputs: it encodes test cubes into channel bits, expands them into
chain bits, simulates the tile's capture network on a synthesized netlist,
blocks the chains whose response carries an X, compacts the responses and
writes every word of the core's in stream with its expected out word. It is
written in Python and lives in ``dv/pattern``. Its one entry point is
``cpn_pattern.py``.

.. list-table:: Commands
   :header-rows: 1

   * - Command
     - Action
   * - ``encode-rate``
     - encodes random cubes and prints the encode rate and every cube that fails
   * - ``write-set``
     - writes a pattern file for one core, optionally graded at once (``--grade``)
   * - ``grade``
     - checks a pattern file word for word against the models and prints its
       stuck-at fault coverage
   * - ``lbist``
     - computes the logic BIST signature of one or more runs and writes them
       to a case file for the testbench
   * - ``selftest``
     - cross-checks the models against independent ones

The tool needs Python 3.11 with the packages pinned in
``dv/pattern/requirements.txt`` (galois, kyupy and NumPy) and Yosys with its
built-in ``read_slang`` front end. Netlists and their parsed form are cached in
``build/pattern`` and rebuilt when the capture function or the Yosys version
changes.

Decompressor model
------------------

A pattern has 304 channel bits: 8 channels in each of 6 init words and 32
shift words. The ring starts cleared at the first init word, so every chain bit
of a pattern is a GF(2) linear function of that pattern's channel bits alone.
The tool builds this map once as an 8192 by 304 matrix by stepping the ring of
Per-core bit streams (section Decompressor) symbolically, with the feedback
mask, injection positions and phase shifter taps imported
from ``ring_table.py``. Row ``32 * chain + position`` holds the chain bit that
ends at that position, so the bit loaded by shift word ``j`` sits at position
``31 - j``.

Cube encoding
-------------

A test cube is a set of care bits at chain positions. The tool solves
``A x = b`` over GF(2) with galois, where ``A`` is the matrix rows of the care
bits and ``b`` their values, by row reduction of the augmented matrix. A row
with its pivot in the right-hand column means the cube cannot be encoded. The
free variables are filled at random, so the stimulus of an encoded cube is
random fill around its care bits. Every solution is multiplied back and
compared with the cube before use.

``encode-rate`` draws 1000 cubes of 150 care bits at distinct random positions
with random values (seed 1), prints each failing cube as its index, the rank
reached and its care bits as ``chain.position=value``, and closes with the
rate. It exits with an error when the rate is below the 95 % of the
requirements.

.. list-table:: Encode rate
   :header-rows: 1

   * - Cubes
     - Care bits
     - Encoded
     - Target
     - Measured by
   * - 1000, seed 1
     - 150
     - 994 (99.4 %)
     - 95 %
     - ``make encode-rate``

The six failures each reach rank 149 of 150, so one care bit in each is a
linear combination of the others with the opposite value. Row reduction costs
about 70 ms of processor time per cube because galois runs its pivot loop in
Python, so the command spreads the cubes over up to 8 worker processes.

Capture function
----------------

Every tile model contains ``tile_capture`` (``dv/tile/tile_capture.sv``), a
fixed combinational function ``F`` of the 8192 chain flops. Flop ``i = 32 *
chain + position`` takes its own value ``s``, its chain neighbours ``up``
(position - 1) and ``down`` (position + 1), both wrapping within the chain, and
``side``, the flop at the same position of chain + 1 (chain 255 takes chain 0).
The gate group is chosen by ``(3 * chain + position) mod 4``.

.. list-table:: Gate groups
   :header-rows: 1

   * - Group
     - Next value
   * - 0
     - ``s ^ (up & side)``
   * - 1
     - ``down ^ (s | side)``
   * - 2
     - ``~(side ^ (s & down))``
   * - 3
     - ``up ^ (side ? s : down)``

Each next value is the XOR of one input with a gate of the others, so no flop
settles to a constant over repeated captures, and every gate input has stuck-at
faults that some input values expose.

An X source takes ``xfill_i`` at its index instead, which the testbench drives
with random values and the tool treats as X. The sources are listed in the
module as one 32-bit position mask per chain. The base list has 151 sources in
16 chains (1.8 % of the flops). Parameter ``XHeavy`` adds 48 chains with denser
masks, 1021 sources in 64 chains (12.5 %), for the X-heavy compare tests. A
capture is two pulses, and ``F`` reads chain + 1, so an X source also makes X
in its own chain's neighbours and in chain - 1. A response then has X in 32
chains with the base list and 112 chains with the X-heavy list.

Netlist and responses
---------------------

Yosys reads the module with ``read_slang`` and the chosen ``XHeavy``, runs
``synth`` and writes a flat netlist of its generic gates, which kyupy reads
with a small cell library that maps each gate to a kyupy primitive. A netlist
with any other cell, or any warning while it is read, stops the tool. The base
netlist has 16,082 gates.

The response of a pattern is ``F(F(s))`` for its loaded chain bits ``s``. kyupy
simulates it in four-valued logic as two passes of the combinational netlist.
The ``xfill_i`` inputs are X in both passes, and the first pass's outputs,
X marks included, are the state inputs of the second.

Masks and compaction
--------------------

With mask reload on, the mask of each response blocks every chain whose
response has an X at any position and lets every other chain through. It is
sent in the mask words of the next pattern, as Per-core bit streams (section
Pattern structure) requires. The first pattern's mask words are all ones. With mask
reload off no mask words are sent and every chain stays enabled.

The compacted bit ``k`` of shift word ``j`` is the XOR of the tails (position
``31 - j``) of chains ``32 * k`` to ``32 * k + 31`` that the mask lets through.
It is known when all of those tails are known. An unknown compacted bit is not
cared in stream mode and is compare-masked in compare mode. With mask reload on
every compacted bit is known. With mask reload off about half of them are known
with the base list and about 4 % with the X-heavy list.

Pattern file
------------

A pattern file is text. It starts with ``#`` comment lines, then three header
lines, then one ``w`` line for every word of the core's in stream, in stream
order.

.. list-table:: File lines
   :header-rows: 1

   * - Line
     - Meaning
   * - ``# ...``
     - comment. The tool writes its command line, ``# capture xheavy 0|1`` for
       the capture function the responses assume, the word counts, and one
       ``# wrong expected pattern P shift S bits B`` line for each deliberate
       error
   * - ``mode stream|compare``
     - the core's mode, which sets the word width ``W`` (8 or 24 bits)
   * - ``mask_reload 0|1``
     - whether each pattern starts with mask words
   * - ``patterns N``
     - the number of test patterns. The file holds ``N + 1`` patterns, the
       last one only unloading the response of pattern ``N - 1``
   * - ``w <in> <out> <care>``
     - one word, three hexadecimal numbers of ``W`` bits each: the in word,
       the expected out word and the care bits (1 where the out bit is
       known). Bit 0 is the first bit of the word in the stream

Each pattern is its mask words (32 in stream mode, 11 in compare mode, none
with mask reload off), 6 init words and 32 shift words. The words of pattern
``n`` are filled as follows.

.. list-table:: Word contents
   :header-rows: 1

   * - Word
     - In
     - Expected out and care
   * - mask
     - the mask of response ``n - 1``, chain ``W * k + i`` in bit ``i`` of mask
       word ``k``, bits past chain 255 zero, all ones in pattern 0
     - zero, all cared
   * - init
     - channel bits in 7:0, zero above
     - zero, all cared
   * - shift, stream
     - channel bits
     - compacted response ``n - 1``, cared where known. Pattern 0 unloads the
       unknown reset state, so nothing is cared
   * - shift, compare
     - channel bits in 7:0, expected compacted bits in 15:8, compare mask in
       23:16 (1 where the compacted bit is unknown, all ones in pattern 0)
     - compacted bits in 7:0, cared where known, mismatch in 15:8 and zero in
       23:16, both cared

Patterns 0 to ``N - 1`` carry encoded random cubes (``--stimulus cubes``, the
default, 150 care bits, a cube that fails is printed and replaced) or random
channel bits (``--stimulus random``). The unload-only pattern carries zero
channel bits.

The option ``--wrong P:S[:BITS]`` writes a wrong expected value into shift word
``S`` of pattern ``P`` (1 to ``N``) for diagnosis tests. ``BITS`` selects the
compactor outputs to flip and defaults to the lowest cared one. Only cared bits
may be flipped. In stream mode the expected out bits are inverted. In compare
mode the expected bits of the in word are inverted and the expected mismatch
bits are set, so the core's fail flag and diagnosis log are expected to record
that word.

Fault grading
-------------

The fault list has a stuck-at-0 and a stuck-at-1 fault on every line of the
kyupy netlist that reaches a flop, stems and fanout branches alike, with no
collapsing. A fault is present in both capture pulses. It is detected when a
compacted bit that the file observes (cared in stream mode, not compare-masked
in compare mode) differs from the good machine, with the faulty bit known.

Faults are simulated many at a time. A fault can change only the flops its
line reaches in the first pass and the flops those reach in the second, so
faults whose regions do not overlap share one simulation slot group, and
kyupy's four-valued simulator injects them through its per-line callback, with
all slot groups and all patterns in parallel. The region of each fault is then
compacted on its own. The self-test simulates a sample of faults one per group,
compacts the complete faulty response and compares the verdicts.

.. list-table:: Stuck-at coverage
   :header-rows: 1

   * - Pattern set
     - Faults
     - Detected
     - Measured by
   * - compare mode, mask reload on, 20 cube patterns, seed 1, base X sources
     - 100,822
     - 95,228 (94.45 %)
     - ``make pattern-coverage``

The requirements set no coverage target. Of the 5,594 undetected faults, 5,422
reach only chains that carry an X in every response and are always blocked.

Logic BIST signatures
---------------------

``lbist`` follows a run as the Logic BIST document describes it. Each
``--case SEED:PATTERNS`` gives the 48-bit seed in hexadecimal and the capture
count ``P``. The ring steps once per shift with no injection, and shift ``j`` of
unload ``u`` loads the phase shifter outputs of the state after ``32 * u + j +
1`` steps. The chains start from the state given with ``--initial`` (8192 bits
in hexadecimal, flop ``32 * chain + position`` in that bit) or as all X. Unload
0 replaces every flop, so the tool checks that each load is fully known and
that the initial state cannot reach the MISR. The ``P`` loads are then captured
together in two time frames on the same netlist as the pattern sets, and
unloads 1 to ``P`` shift the responses out through the compactor into the
MISR, 32 updates each.

A signature cannot absorb an X, so by default (``--mask auto``) the run mask
blocks every chain that carries an X in any response. With the base X sources
that is 32 chains. ``--mask`` can give the 256-bit mask in hexadecimal instead,
and the tool stops when an X would reach the MISR through it unless
``--xfill 0|1`` gives the X sources a fixed value. The testbench fills them at
random, so its cases use the automatic mask.

The case file holds ``#`` comment lines, ``# capture xheavy 0|1`` and one line
per run.

.. list-table:: Case line
   :header-rows: 1

   * - Field
     - Content
   * - ``lbist``
     - line key
   * - seed
     - 12 hexadecimal digits
   * - pattern count
     - decimal
   * - mask
     - 64 hexadecimal digits, chain ``i`` in bit ``i``, 1 observed
   * - signature
     - 16 hexadecimal digits

Self-test
---------

``cpn_pattern.py selftest`` runs these checks and ends with a count of passed
and failed checks.

.. list-table:: Self-test checks
   :header-rows: 1

   * - Check
     - Reference
   * - decompressor
     - ``ring_step`` and ``phase_shift`` of ``ring_table.py``, bit for bit on
       24 patterns, including all-zero and all-one channel words
   * - encoder
     - encoded cubes expanded by the decompressor model, and a cube with a
       known dependency that must fail
   * - pattern file
     - a per-bit compactor loop, and a write and read back of all four mode
       and mask reload combinations with deliberate errors
   * - capture, base and X-heavy
     - the gate rule above, evaluated in NumPy with the X sources parsed from
       the module, on random states with random X fill, and soundness of the
       X marks against the same run
   * - lbist misr
     - the signature as the remainder of ``sum D(c_t) x^(N-1-t)`` by the MISR
       polynomial, found by bit-serial long division, on 20 random update
       sequences of up to 700 words
   * - lbist run
     - the ring inputs against ``ring_step`` and ``phase_shift`` for 64 shifts,
       the same signature from an unknown and a random initial state, the
       signature against the polynomial reference, and a stop when X reaches
       the MISR with every chain observed
   * - fault batching
     - 48 faults simulated alone, their full faulty responses compacted

Limitations
-----------

The X marks come from four-valued simulation, which can call a bit X that some
reconvergence makes known. Such a bit is only left uncared, so expected values
stay correct. A larger pattern set grows the fault simulation linearly, about
4096 slots (patterns times fault groups) per simulation pass.

Sequencer testbench
===================

The shift and capture sequencer has a unit testbench of its own in
``dv/seq``. It drives the part of the core slice that lies behind the node:
``cpn_seq`` with ``cpn_decomp`` and ``cpn_compactor``, connected as the Core
slice specification describes. Stand-ins take the place of the node at the
word and response ports and of the tile and its tile controller at the scan
port. A reference model written from the Core slice, Per-core bit streams and
Network node specifications predicts every response word and every scan port
event. The bench never looks inside the design, so every expected value comes
from the model or from the stand-ins.

Inside the core slice the node stops offering shift words while 8 are
unanswered, which is also the sequencer's own limit. The node stand-in offers
a word whenever it has one, so the bench reaches the sequencer's limit of 8
owed responses and checks it.

Structure
---------

.. list-table:: Bench files
   :header-rows: 1

   * - File
     - Contents
   * - ``tb_seq.sv``
     - clock, the design, stand-ins, reference model, checks, tests, cycle
       watchdog and the final ``TEST`` line
   * - ``seq_tb_pkg.sv``
     - random number generator, ring generator step, phase shifter and the
       tile's capture function
   * - ``seq.f``
     - file list, read from the repository root

.. list-table:: Connections of the design
   :header-rows: 1

   * - Port
     - Connection
   * - ``word_i``, ``word_valid_i``, ``word_ready_o``
     - node stand-in, word valid gated by ``rst_ni``
   * - ``resp_o``, ``resp_valid_o``, ``resp_ready_i`` (compactor)
     - node stand-in
   * - ``resp_taken_i``
     - the response handshake, ``resp_valid_o`` and ``resp_ready_i``
   * - ``ring_step_o``, ``ring_clear_o``
     - ``step_i`` and ``clear_i`` of the decompressor, whose channels are
       bits 7:0 of ``word_i``
   * - mask and tag outputs, ``expected_o``, ``compare_mask_o``
     - the compactor inputs of the same names
   * - ``chains_o``, ``scan_out_i``, ``scan_en_o``, ``shift_o``
     - tile stand-in
   * - ``capture_req_o``, ``capture_done_i``, ``capture_err_i``
     - tile controller stand-in
   * - ``fail_clear_i``, ``fail_o`` (compactor)
     - random clear pulses, and a comparison with the model's sticky flag
   * - ``scan_allow_i``
     - tile controller stand-in
   * - LBIST inputs, ``abort_i``, ``mask_load_i``, ``fail_set_i``,
       ``load_i``
     - low

Both ``cpn_seq`` and ``cpn_compactor`` are built with ``RespDepth`` = 8, the
queue depth of the Pipeline section of the Core slice specification.

Stand-ins
~~~~~~~~~

.. list-table:: Neighbours of the design
   :header-rows: 1

   * - Port
     - Stand-in
   * - words
     - the in stream of one core, cut into segments. Each segment has a
       random mode and mask reload, one to three patterns of mask, init and
       shift words, and sometimes a last pattern cut short. Its first word
       has ``restart`` set, and it ends with an end marker or with a change
       of mode or mask reload. Valid rises at random and stays high with the
       word unchanged until the transfer. Upper data bits are zero.
   * - responses
     - ready at random, with stalls of up to ``stall_max`` cycles
   * - tile
     - 256 chains of 32 flops with a random start state. A rising edge with
       ``scan_en_o`` and ``shift_o`` high shifts every chain, and the tails
       drive ``scan_out_i``. A done answer applies the capture function
       twice, a rotate by one position XOR a random key per chain XOR bit 0
       of the next chain. An answer left over from a reset that comes with a
       shift is dropped.
   * - tile controller
     - answers every capture request after 1 to ``capture_max`` cycles with a
       one-cycle done or, in ``error_percent`` of the requests, error pulse.
       Scan allow is high, except in ``scan_allow``, where it drops for
       single cycles between two shift words of a pattern (never in a cycle
       that offers an end marker or a restart), and inside capture windows
       before the cycle of the answer.
   * - bus reset
     - ``rst_ni`` falls between two edges or right after one and rises right
       after an edge. ``rst_sync_ni`` falls on one of the edges in reset and
       rises with ``rst_ni`` or one edge later. The node stand-in drops its
       word valid and response ready with the reset and starts a new segment
       after it. The tile and the tile controller are not reset, so an answer
       can arrive after the request has gone.

All random values come from a splitmix64 generator seeded from ``+seed`` or,
without it, from the simulator's seed. ``settle_i`` is drawn from 0 to 5 at
the start and drawn again only after an end marker, once every response has
been taken and no capture is owed.

Reference model
---------------

The model takes each word in the cycle the sequencer accepts it.

* The pattern count starts again on a word with ``restart`` set and on the
  first word after an end marker or a reset. Mode and mask reload are taken
  from each word.
* A mask word writes its 8 or 24 bits into the staging mask, dropping the bits
  past chain 255. An init word steps the ring with its channel bits, from a
  cleared ring for the first init word of a pattern.
* A shift word steps the ring, copies the staging mask to the active mask when
  it is the first shift word of a pattern, and predicts the chain inputs as
  the phase shifter of the new ring state. The tails are the model's own
  chains at position 31 before the shift, and compacted bit ``k`` is the XOR
  of the masked tails of chains ``32k`` to ``32k+31``. In compare mode the
  mismatch bits are ``(compacted xor expected) and not compare mask``.
* Mask and init words answer zero. After the 32nd shift word of a pattern a
  capture is owed. A done answer applies the tile's capture function to the
  model's chains, and an error answer starts the error state, in which every
  word answers zero and nothing shifts until an end marker.
* Scan allow low between two shift words of a pattern starts the error state
  on the edge that ends that cycle. A shift word taken in that cycle is
  answered from the tails as they are, and neither the model's chains nor the
  tile's shift. A drop inside a capture window changes nothing.
* A bus reset empties the model's queues, clears the ring, the error state and
  the fail flag, and sets both masks to all ones. The model then takes its
  chains from the tile, which a shift in flight may or may not have moved.

The specification does not say whether a mask word taken in the error state
writes the staging mask. The model marks those mask bits unknown until a mask
word writes them again, does not compare the compacted and mismatch bits they
feed, and does not compare the fail flag after a mismatch it cannot predict
until the next clear.

Checks
------

.. list-table:: Scoreboards and checks
   :header-rows: 1

   * - Item
     - Check
   * - responses
     - every response in order against the model, bits 7:0 in stream mode
       and 23:0 in compare mode. A response with none owed fails.
   * - response timing
     - offered in the fourth cycle after its word was taken when no earlier
       response waits, never earlier, and held unchanged until taken
   * - credit
     - never more than 8 responses owed. A mask or init word, and any word in
       the error state, is taken in every cycle it is offered with fewer than
       8 owed. In ``full_rate`` every shift word after the first of a pattern
       is taken in the cycle it is offered, and at most 4 are owed.
   * - chains
     - ``shift_o`` high in exactly the cycle after each shift word is taken.
       At that shift ``scan_in_o`` equals the model's phase shifter bits and
       ``scan_out_i`` the model's tails.
   * - scan enable
     - ``shift_o`` only with ``scan_en_o``, after at least ``max(S, 1)``
       cycles of scan enable and never with the capture request.
       ``scan_en_o`` is high in the cycle after the first word of a test, and
       ``scan_active_o`` equals ``scan_en_o`` except in the cycle after scan
       allow was lost.
   * - capture
     - with the last shift in cycle ``T``, scan enable low from ``T + 1`` and
       the capture request up in exactly cycle ``T + S + 1``. After done in
       cycle ``D``, scan enable up and the request down in ``D + 1`` unless an
       end marker waits. No request while no capture is owed, and neither a
       shift word nor an end marker taken while one is owed.
   * - error and idle
     - no scan enable, shift or capture request in the error state, or from
       the cycle after an end marker or a reset until the next word
   * - fail flag
     - ``fail_o`` against the model in every cycle. A mismatch sets it on the
       edge that ends the third cycle after its word was taken, and
       ``fail_clear_i`` clears it unless a set comes on the same edge.
   * - reset
     - ``scan_en_o``, ``shift_o`` and ``resp_valid_o`` low on every edge in
       reset, ``capture_req_o`` low once ``rst_sync_ni`` is low, and while
       only ``rst_ni`` is low the request changes only by a done or error
       answer
   * - progress
     - a cycle watchdog (``+cycles=N``, default 400,000) fails a test that
       does not drain

A test stops at its first error. It fails when it compared fewer than 500
responses, or missed its own minimum counts.

Tests
-----

A test is selected with ``+test=NAME`` and prints ``TEST NAME PASS`` or
``TEST NAME FAIL`` with the first error. Every test prints its counts of
words, responses, shifts, captures, capture errors, resets and cycles with 8
responses owed.

.. list-table:: Tests
   :header-rows: 1

   * - Test
     - Stimulus
     - Required
   * - ``random``
     - 14 segments, both modes, word valid 70 %, response ready 70 % with
       stalls of up to 12 cycles, 5 % capture errors, settle 0 to 5
     - 5 captures
   * - ``credit``
     - word valid in every cycle, response ready 40 % with stalls of up to
       40 cycles in 15 % of the cycles, no capture errors
     - 5 captures, 20 cycles with a word offered and 8 owed
   * - ``full_rate``
     - word valid and response ready in every cycle, whole patterns, capture
       answers after 1 to 4 cycles
     - 5 captures, at most 4 owed
   * - ``capture_error``
     - 16 segments, 40 % capture errors, mask reload in about 90 % of the
       segments
     - 2 captures, 3 capture errors
   * - ``scan_allow``
     - as ``random`` with 24 segments, scan allow dropped in 1 % of the cycles
       between shift words and in 50 % of the cycles of a capture window
     - 3 captures, 3 drops between shift words, 5 in capture windows
   * - ``reset``
     - as ``random`` with 10 % capture errors and 24 segments, and bus resets
       of 2 to 5 edges every 50 to 700 cycles, some timed to a capture request
       or to 6 owed responses
     - 5 captures, 3 resets
   * - ``reset_short``
     - as ``reset`` with resets of one edge
     - 5 captures, 3 resets

The regression runs every test in the simulator (``random`` with seeds 1 to
3) and in Verilator, and the coverage list runs them all in Verilator.

Mutants
-------

The core rows of the mutant table were run against this bench with
``make mutants`` and a copy of the table that names each bench test in turn.

.. list-table:: Core mutants against the bench, ``make mutants``, the simulator
   :header-rows: 1

   * - Row
     - ``credit``, ``random``, ``capture_error``, ``reset``, ``scan_allow``
     - ``full_rate``
   * - ``M011``
     - killed, wrong fail flag
     - killed, wrong fail flag
   * - ``M012``
     - killed, wrong chain inputs
     - killed, wrong chain inputs
   * - ``M013``
     - killed, wrong chain inputs
     - killed, wrong chain inputs
   * - ``M014``
     - killed, 9 responses owed
     - survived, never more than 4 owed
   * - ``M015``
     - killed, no shift after a shift word
     - killed, no shift after a shift word

The table names ``credit`` for ``M014`` only.

Running
-------

Every command runs from the repository root. The simulator compiles
``dv/seq/seq.f`` with the top ``tb_seq`` as the regression's ``sim`` rows do
(see ``tools/README.rst``). With Verilator:

.. code-block:: sh

   verilator --binary --timing --assert -f dv/seq/seq.f --top-module tb_seq \
     -Mdir build/seqtb -o sim
   build/seqtb/sim +verilator+seed+1 +test=credit

``+trace`` prints the handshakes and scan port of every cycle.

Limits
------

* LBIST words and ``abort_i`` (Loss of the permit) are not driven, and
  ``scan_lost_o``, ``idle_o`` and the compactor's result outputs toward the
  MISR and the log are not checked. Scan allow is dropped only where the
  model can tell whether scan enable is wanted, so not in Idle, Rise, Fall or
  the error state, and not in the cycle of a capture answer.
* The specification has no port table for the sequencer, the decompressor or
  the compactor. The connections above follow the Core slice description, and
  the bench did not compare them with the core slice's own.
* ``settle_i`` changes only between tests. The bench does not check when scan
  enable falls after an end marker taken in Rise or Shift beyond the cycle
  after the marker.
* Response bits 23:8 in stream mode are not specified and not compared.
* In the simulator ``reset_short`` fails on the sequencer's assertion
  ``SeqScanPortAsWanted`` at the one edge in reset, while every check of the
  bench passes. Verilator does not fail it.

Budgets
=======

This section gives the arithmetic behind the figures the block is built to.
Measured results are in the README, each with the make target that measured
it.

Clock
-----

The block runs at 400 MHz (2.5 ns) at the ASAP7 slow corner. A 32-bit adder
stage takes about 1.1 ns there, so every pipeline stage holds at most one
adder, one 32-bit barrel shift or one 32-input XOR tree. The register read mux
is pipelined.

The worst setup slack of each unit at 16 cores, from ``make synth`` (the
synthesis tool's timing before placement, reset pins not timed), is below.
The launch unit is counted with the top level.

.. list-table:: Worst setup slack by unit, 16 cores, 2.5 ns
   :header-rows: 1

   * - Unit
     - Endpoints
     - Worst slack
   * - bus port
     - 721
     - +509.8 ps
   * - network nodes
     - 30,613
     - +155.6 ps
   * - core slices
     - 30,336
     - +124.6 ps
   * - tile control
     - 4,336
     - +561.6 ps
   * - registers
     - 7,495
     - +532.7 ps
   * - top level and launch unit
     - 168
     - +950.4 ps

Payload share
-------------

The intended 16-tile compare layout gives each core a 168-bit field (7 shift
words of 24 bits), so 16 fields fill 2688 bits, which is 84 payload words. A
frame is 84 payload words and one CRC word, so payload takes 84 of 85 words
(98.8 %). A DATA packet of up to 255 frames adds one header word, under
0.005 %. The requirement is at least 97 % of ingress cycles over a 200-pattern
set, with capture stalls of up to 16 cycles per pattern excluded.

A compare-mode pattern with mask reload is 11 mask words, 6 init words and 32
shift words, which is 49 shift words or 7 frames of the layout above. The
capture of a pattern falls between its last shift word and the next pattern's
first shift word, 17 words later in the core's stream, which is more than two
frames. The capture is therefore hidden and the stream does not stall. With
mask reload off a pattern is 38 shift words and the capture falls inside a
field, so the next pattern's first shift word can wait and the node stalls the
stream for the rest of the capture window.

Capture window
--------------

The window runs from the last shift of a pattern to the first shift of the
next. With settle ``S`` and ``C`` cycles from the capture request to the
capture done, it is ``C + S + max(S, 1) + 2`` cycles (see the core slice
section). ``C`` covers the tile controller's request register and output
register, the OCC's request synchronizer, its two functional pulses, its
acknowledge, the two-flop acknowledge synchronizer and the done register,
which is about 10 cycles for an OCC clock near 300 MHz. The default settle of 2
cycles gives a window of about 16 cycles, the limit of the requirement, and a
slower OCC clock or a longer settle lengthens it.

Reconfiguration gap
-------------------

A CONFIG packet sent ahead of the last DATA packet of the old layout makes the
new set pending while the old one is still active, and the tile controllers
start the drain and isolation of joining cores at once. The next DATA header
applies the set with no bubble, so the gap from the last frame of the old
layout to the first frame of the new one is the CRC word of that frame and the
next packet's header: two words, within the requirement of 32 bus cycles. A
joining core whose permit is not yet granted holds the header at its node and
lengthens the gap by the remaining drain and isolation time.

Node queue
----------

The latency ``L`` from stage A to the response bits at stage B is 6 cycles,
including the sequencer's 4. A field's backlog in the 16-entry word queue is
its shift words less the bus words it spans, plus ``L``. The widest stream
field (64 bits, 8 shift words in 2 or 3 words) gives at most 12 entries, and
the widest compare field (240 bits, 10 shift words in 8 or 9 words) at most 8.
A stream field wider than 64 bits would exceed the queue, which is why the
frame layout rules limit it.

Storage per core
----------------

Each core slice holds 256 active and 256 staging mask flops, 48 ring flops,
256 chain-input flops, the node's 16-entry word queue and the shift-word and
response FIFOs. No array reaches 4096 bits, so no RAM macro is needed.

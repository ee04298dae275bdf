Formal proofs
=============

Eight blocks of the network and three units of the field test scheduler are
proved with SymbiYosys, most at small sizes. In the network these are the flop
FIFO and the skid buffer placed at every stage boundary, the owner arbiter of a
core slice, the four-phase handshake, the tile controller with its sequencer,
the ingress gearbox, the egress lanes and the network node. In the scheduler
they are the read DMA, the rewriter and the pick (see Field test scheduler
below). Each proof reads the unchanged RTL and a
harness module in ``formal/`` that instantiates the block, drives every input
freely, constrains only what the environment must obey and states the
properties. The block's own concurrent assertions are left out of the proofs
(``SYNTHESIS`` is defined) and run in simulation instead.
The harnesses of the egress and of both node stages also assert, as helpers
for the induction, facts about registers inside the block, which they read by
hierarchical name.

Yosys takes immediate assertions only, so every property is written twice in
its harness: as an immediate assertion in a combinational block for the proof
(under ``FORMAL``), and as a concurrent assertion for the simulator. A small
testbench per harness (``formal/*_formal_tb.sv``) drives random traffic,
runs the block's own assertions along with the harness's, and prints
``TEST <name> PASS`` only if the checked events actually occurred. Each of
these testbenches is a row of the regression list (``formal_*_sim``).

Where a proof is bounded, a cover task of the same harness shows that every
check can be reached within the depth, so the bound is not vacuous.

Running
-------

``make formal`` runs every ``.sby`` file and every task in it, two at a time,
with its work folders under ``build/formal``. It prints one line per proof
with the engine, the result with its depth and the run time, then the number
of proofs passed, and exits with an error if any proof fails, times out after
15 minutes or ends undecided. The limit leaves room for the tile controller's
answer task, which takes up to about 4.5 minutes while the tests run beside it. A cover task passes only when every cover
statement is reached within its depth.

Reset is free after the first cycle in every proof, so each property also
holds across a reset at any point. The first cycle is always in reset.

Proofs
------

.. list-table:: Proofs and results
   :header-rows: 1

   * - Proof
     - Size
     - Engine
     - Result
     - Time
   * - ``cpn_fifo_depth3``
     - ``Depth`` = 3, 2-bit words
     - abc pdr
     - full
     - 4.9 s
   * - ``cpn_fifo_depth4``
     - ``Depth`` = 4, 2-bit words
     - abc pdr
     - full
     - 3.8 s
   * - ``cpn_skid``
     - 2-bit words
     - abc pdr
     - full
     - 0.9 s
   * - ``cpn_owner``
     - one slice
     - abc pdr
     - full
     - 0.5 s
   * - ``cpn_handshake_rules``
     - ``SyncStages`` = 2
     - abc pdr
     - full
     - 0.5 s
   * - ``cpn_handshake_timer``
     - ``SyncStages`` = 2, 16-bit timeout
     - smtbmc yices
     - full, 4-induction
     - 0.6 s
   * - ``cpn_tile_ctl_rules``
     - one controller and sequencer, timeouts 2 to 5
     - abc pdr
     - full
     - 1.6 s
   * - ``cpn_tile_ctl_progress``
     - one controller and sequencer, timeouts 2 to 5
     - abc pdr
     - full
     - 8.2 s
   * - ``cpn_tile_ctl_answer``
     - one controller and sequencer, timeouts 2, acknowledges that move
       only toward their request or stay
     - abc pdr
     - full
     - 194 s
   * - ``cpn_tile_ctl_answer_toggle``
     - one controller and sequencer, timeouts 2, every acknowledge free
     - abc bmc3
     - bounded, 72 cycles, no failure
     - 98 s
   * - ``cpn_gearbox_prove``
     - 8, 16 and 32 lanes, 16 bytes numbered
     - abc pdr
     - full
     - 2.8 s
   * - ``cpn_gearbox_reach``
     - as above
     - smtbmc yices
     - covers reached by step 12
     - 1.2 s
   * - ``cpn_egress_prove``
     - 8, 16 and 32 lanes
     - smtbmc bitwuzla
     - full, k-induction run at depth 10
     - 13.1 s
   * - ``cpn_egress_reach``
     - as above
     - smtbmc yices
     - covers reached by step 16
     - 1.9 s
   * - ``cpn_node_extract_prove``
     - stage A, real sizes
     - smtbmc bitwuzla
     - full, k-induction run at depth 8
     - 48.8 s
   * - ``cpn_node_extract_reach``
     - as above
     - smtbmc yices
     - covers reached by step 20
     - 2.2 s
   * - ``cpn_node_insert_prove``
     - stage B, real sizes
     - smtbmc bitwuzla
     - full, k-induction run at depth 6
     - 9.4 s
   * - ``cpn_node_insert_reach``
     - as above
     - smtbmc yices
     - covers reached by step 16
     - 1.4 s
   * - ``cpn_node_words``
     - whole node, 2 frames of 1 to 3 words, one record
     - smtbmc bitwuzla
     - bounded, depth 15
     - 38.8 s
   * - ``cpn_node_beats``
     - as above
     - smtbmc bitwuzla
     - bounded, depth 17
     - 55.1 s
   * - ``cpn_node_progress``
     - as above, core in error
     - abc bmc3
     - bounded, depth 32
     - 43.2 s
   * - ``cpn_node_reach``
     - as above
     - smtbmc yices
     - covers reached by step 18
     - 18.3 s
   * - ``cpn_node_wait``
     - as above, core in error
     - smtbmc yices
     - covers reached by step 32
     - 7.5 s

The times come from single runs of ``make formal``, two proofs at a time, on a
shared machine under load. The two tile controller answer tasks were timed in
later runs of their own.

FIFO and skid buffer
--------------------

The harness counts transfers on each side. A chosen index and a chosen value
are held constant by assumption, and the word written at that index must carry
that value. The word read at the same index must then carry it too. Because
the index and value are free, this covers every word, so order is kept and no
word is lost or duplicated. Data are never examined by the control logic, which
is why 2-bit words are enough. The counters are one bit wider than the level,
so they can wrap without two stored words sharing an index.

The source keeps valid high and the data stable while ready is low. Nothing
else is assumed about the source or the sink.

.. list-table:: FIFO and skid buffer properties
   :header-rows: 1

   * - Property
     - Statement
   * - order
     - the word read at the chosen index equals the chosen value
   * - level bound
     - the level is at most ``Depth`` (2 for the skid buffer)
   * - level
     - the FIFO's ``level_o`` equals writes minus reads
   * - flags
     - ready is high exactly when the buffer is not full, and valid exactly
       when it is not empty
   * - output hold
     - an output word not taken stays valid and unchanged in the next cycle
   * - registered ready
     - the skid buffer's ready equals a function of the harness's transfer
       counters, which are registers, so it cannot depend on any input of the
       same cycle

The FIFO is proved at a depth of 3 as well as 4, because the pointers wrap
early when the depth is not a power of two.

Owner arbiter
-------------

All four inputs are free.

.. list-table:: Owner arbiter properties
   :header-rows: 1

   * - Property
     - Statement
   * - one owner
     - the owner is Idle, Stream or Lbist, and never Stream and Lbist at once
   * - handover
     - ownership passes between Stream and Lbist only through Idle
   * - LBIST entry
     - the owner becomes Lbist only after an accepted start, and a start is
       accepted only while the owner is Idle with no stream claim
   * - held
     - Stream is kept while the stream claims the core, and Lbist while the run
       is busy or the slice is not drained
   * - refused under Stream
     - a start while the owner is Stream pulses ``lbist_refused_o`` in the next
       cycle and the owner does not become Lbist
   * - tie
     - a stream claim and a start in the same Idle cycle give Stream, no
       accept and a refusal pulse
   * - ignored under Lbist
     - a start while the owner is Lbist gives no refusal
   * - refusal cause
     - every refusal follows a start that was neither accepted nor made while
       the owner was Lbist

Handshake
---------

The acknowledge and ``allow_i`` are free in every cycle, so the rules hold
whatever the far side and the gate do. Both resets are free and independent
after the first cycle. The timeout setting is assumed to stay unchanged while a
phase waits, as it does when it comes from a register. The harness keeps its
own copy of the acknowledge, delayed by ``SyncStages`` cycles and never reset,
and a wait is outstanding while the request state differs from that copy.

.. list-table:: Handshake properties
   :header-rows: 1

   * - Property
     - Statement
   * - no rise on ack
     - the request state rises only after a cycle with the synchronized ack low
       and ``allow_i`` high
   * - no fall before ack
     - the request state falls only after a cycle with the synchronized ack
       high
   * - port copy
     - ``req_o`` is high only while the request state is high, except in the
       first cycle after a reset
   * - port rules
     - ``req_o`` rises only after a cycle with the synchronized ack low and
       ``allow_i`` high, except in the first cycle after a port reset, and
       falls only after a cycle with the ack high, except within two cycles
       after either reset
   * - no idle timeout
     - ``timeout_o`` is high only while a wait is outstanding and the
       synchronizer has refilled after reset, for every timeout setting
   * - timeout bound
     - for a setting of at least ``SyncStages``, ``timeout_o`` is high in a
       waiting phase exactly in the cycle after ``timeout_i`` waiting cycles,
       so it fires once per phase and never early or late, and it is low
       outside a waiting phase. A waiting phase is one in which the request
       state differs from the synchronized ack.

The timer proof adds helper assertions on the internal counters, the expired
flag and the synchronizer output, which make the properties inductive at
depth 4.

Tile controller
---------------

The tile controller is proved together with the sequencer, wired as in the
core slice. Two free reset inputs pass the same reset synchronizers as at the
top level, so the sequencer runs on the bus reset, and the controller's port
reset follows its own reset by two edges. Every acknowledge, the test request,
the abort input and the sequencer's words are free, and the isolation
acknowledge, which gates the OCC request, is therefore unconstrained. The
settle time and the four timeouts are held constant, and the timeouts are
limited to 2 to 5 cycles. As in the handshake proof, the harness compares each
request with its own copy of the acknowledge, delayed by two cycles and never
reset.

.. list-table:: Tile controller properties
   :header-rows: 1

   * - Property
     - Statement
   * - scan under isolation
     - the sequencer's scan enable and shift are high only while
       ``iso_req_o`` is high, and ``iso_req_o`` is still high in the cycle after
       scan enable was high
   * - OCC under isolation
     - ``occ_req_o`` is high only while ``iso_req_o`` is high, and rises only
       after a cycle with the isolation ack high
   * - handshake rules
     - each of the four request ports rises only after a cycle with its ack
       low, and falls only after a cycle with its ack high unless the port
       reset is asserted
   * - capture state
     - outside a bus reset, the sequencer's capture request is high exactly
       while the sequencer is in its capture state
   * - answer of the current request
     - a grant seen while the test request was also high in the cycle before
       comes after the controller went to Drain within that request, and such
       a refusal after the refusal flag was set within it, so the core slice
       takes no answer of an earlier request
   * - waits end
     - a handshake wait that has lasted more than its timeout has seen its
       timeout pulse, and a timeout pulse comes only during a wait
   * - capture answered
     - outside a reset of the controller, a capture request stays high for at
       most ``2T + 3`` cycles, where ``T`` is the OCC timeout
   * - test request answered
     - outside a reset of the controller, a test request waits at most
       ``S + 3R + 2I + 2D + 32`` cycles for ``grant_o`` or ``refuse_o``, counted
       as the core slice takes them (with the request also high in the cycle
       before), where
       ``S`` is the settle time and ``R``, ``I`` and ``D`` are the tile reset,
       isolation and drain timeouts

The first five properties form the ``rules`` task and the next two the
``progress`` task. The last is checked in two environments. In the
``answer`` task each acknowledge may change only toward the request the far
side saw in the cycle before, or never again, so it may stay high from before
a reset for ever or never answer. In the ``answer_toggle`` task every
acknowledge is free and may toggle on its own, so that no handshake wait ever
times out and the request must be refused by its own wait. That task is
bounded at 72 cycles from reset with every timeout at 2 cycles, which covers
the largest bound (61 cycles, with a settle time of 15) and the reset.

Ingress gearbox
---------------

The gearbox turns lane transfers of 8, 16 or 32 bits into 32-bit words. All
its inputs are free: the width setting, the lanes, the transfer strobe, the
framer's synchronized flag and its packet boundary flag, so the proof covers
all three widths and every change between them in one run.

Bytes are numbered in stream order from the word boundary set by the last
SYNC match, modulo 16. A chosen number and a chosen value are held constant,
and the byte with that number is assumed to carry that value. The harness
keeps the width in use by the rule of the Lanes and width section (a new
setting takes effect only with no partial word held and the boundary flag
high) and the last three bytes received, for the SYNC search.

.. list-table:: Gearbox properties
   :header-rows: 1

   * - Property
     - Statement
   * - byte order
     - the word that completes the chosen byte's group of four carries it in
       byte ``n mod 4``, so bytes are neither lost, duplicated nor reordered
   * - word boundary
     - while synchronized, a word is completed exactly when the byte count
       reaches a multiple of four, and never without a transfer
   * - width
     - the width in use equals the modelled one, so it changes only between
       packets and never with a partial word held
   * - SYNC search
     - while not synchronized, a word is completed exactly when the last 32
       bits received in stream order equal the SYNC code, and that word is the
       SYNC code

The proof covers the gearbox alone. The port register, the framer and the CRC
check of the ingress are not part of it.

Egress lanes
------------

The egress is proved whole, with beats that it forwards unchanged: no launched
beat, no header with verdict stale and no CRC word, each with a legal width
that stays the same within a packet. The harness picks one beat as it enters
(a free pick input) and holds its data and width constant. The egress does
not look at the data of such beats, so every beat not picked carries zeros,
which keeps the solver's work small.

The harness counts the lane transfers owed for the words inside (four, two or
one per word) and, when a word is picked, the transfers owed ahead of it.

.. list-table:: Egress properties
   :header-rows: 1

   * - Property
     - Statement
   * - lane order
     - the picked word leaves right after the transfers owed ahead of it, as
       four, two or one transfers of bits 7:0 to 31:24, 15:0 and 31:16, or
       31:0, with the upper lanes low, so no byte is lost or duplicated and
       each word leaves at the width of its own beat
   * - occupancy
     - at most 20 transfers are owed, and none leaves while none is owed
   * - output hold
     - an output transfer not taken stays valid and unchanged

Because a packet arrives at one width, the width on the lanes changes only
between packets.

The proof is by k-induction. Helper assertions tie the harness to the
egress: no packet is being dropped, every beat in the input skid buffer is
one that is forwarded, the transfers owed equal those of the lane register and
the entries of both skid buffers, and a picked word is found in exactly the
entry that the transfers ahead of it point to, with its data, or in the lane
register with the parts not yet sent. With these the induction closes at depth
1. The proof runs at depth 10 so that its base case also finds faults a few
words deep. The helpers are checked in simulation as well. PDR alone did not
close within 5 minutes.

Network node
------------

The node's two stages are proved alone by k-induction, and the whole node is
checked by bounded proofs against a scripted source.

Stage A
~~~~~~~

``cpn_node_extract`` is driven with free beats, a free process flag and a free
legal span (first word and bit not after the last), as the epoch unit gives
them. The harness counts payload words from the last other beat, so it knows
the field bits of every beat from the span (frame bit ``32 * w + b`` is in the
field when it lies between the span's first and last bit), and it keeps the
field bits taken and not yet sent in shift words. A free pick input marks one
field bit as its beat is taken, at a bit number that is held constant, and
the number of field bits ahead of it is recorded. The mode in force follows
the segment switches taken, and the harness also keeps the old mode and the
field bits of the old layout still to leave, which leave first at the old
width.

A mode change is offered on a header only between whole shift words of the
layout in force, as a frame always ends, and only when no earlier change is
still on its way through the unit (this condition reads the unit's A1, A2 and
boundary registers). It turns the end marker on exactly when the new mode is
off. Field bits are
offered only while the mode in force is not off. The shift-word and entry
ready inputs and the word credit are free. The unit never looks at payload
bits, so every beat not picked carries zeros.

.. list-table:: Stage A properties
   :header-rows: 1

   * - Property
     - Statement
   * - field bit to shift word
     - the picked bit leaves in the shift word and at the bit given by the
       field bits ahead of it and the shift-word widths of the words before
       it
   * - shift words
     - a shift word leaves only when at least a word's worth of field bits
       has been taken and not sent, in the old mode while bits of the old
       layout remain and in the new mode after them, with zero above bit
       ``W - 1``
   * - end marker
     - an end marker is offered only with no field bit pending and the mode
       off

Helper assertions tie the harness to the pipeline registers, the assembler
(its fill, zeros above the fill, the room and word flags) and the layout
switch registers (the old bits left equal the harness's count), and place the
picked bit in step A1, step A2 or the assembler. The induction closes at depth
4. The proof runs at depth 8, so its base case also finds faults a few words
deep.

Stage B
~~~~~~~

``cpn_node_insert`` is driven with free queue entries of any legal shape (a
count of zero, or ``lo`` to ``hi`` with the count ``hi - lo + 1``), free
responses of either width and a free output ready. A free pick input marks
one bit of a response as it is accepted, at a bit number below the width and
held constant, and the response bits ahead of it are recorded. Only the
picked response bit is free, and all others are zero.

.. list-table:: Stage B properties
   :header-rows: 1

   * - Property
     - Statement
   * - response bit to frame bit
     - the picked bit leaves in the beat whose field uses it, at ``lo`` plus
       the field bits of that beat ahead of it
   * - other bits
     - every beat leaves with its tag and every bit outside its field as the
       queue entry gave them
   * - fill
     - ``bits_o`` equals the response bits accepted less those used, and is
       at most 128

Helper assertions tie the harness to the disassembler's fill, pointers and
room flag, place the picked bit in the store or the B2 register, and state
that the B2 register holds the last entry taken. The induction closes at
depth 4, and the proof runs at depth 6.

Whole node
~~~~~~~~~~

The node is checked whole, with ``NodeId`` = 1, against a scripted source: a
CONFIG packet with one record for the node, then a DATA packet of 2 frames of
1 to 3 payload words, each frame followed by its CRC word. The epoch, frame
length, mode, mask reload, bit offset and field width are free and held
constant, and the record is legal: stream fields of 8 to 64 bits or compare
fields of 24 to 72 bits (the most that fits), in whole shift words, at any bit
offset that keeps the field inside the frame. The source offers its beats at
random, the grant arrives at a free time, and the sequencer takes shift words
and returns responses at random, so both sides apply backpressure. Responses
are offered only for shift words already taken, in order.

The node never looks at payload or response bits, so only the bits checked
are left free and all other payload and response bits are zero.

.. list-table:: Node properties
   :header-rows: 1

   * - Property
     - Statement
   * - field bit to shift word
     - bit ``i`` of shift word ``j`` of a chosen frame (``j`` counted from the
       field's first shift word, ``i`` below the shift-word width) carries
       frame bit ``offset + W * j + i`` of that frame, which has already
       entered
   * - shift words
     - no end marker, no more than 2 times the field's shift words, the
       record's mode and mask reload, restart on the first word only, and
       zero above bit ``W - 1``
   * - response bit to frame bit
     - a chosen bit of a chosen beat leaves with bit ``i`` of response ``j``
       of its frame when it is field bit ``W * j + i``, and unchanged
       otherwise. The beat's tag leaves unchanged.
   * - beat count
     - no beat leaves that has not entered

As ``j``, ``i``, the frame, the beat and the bit are free, every field bit
leaves in exactly one shift word at its own place, and every response bit
lands in its own field position, in both frames.

These proofs are bounded. They add the epoch unit, the word queue, the
response width queue and the skid buffers to the stage proofs, which is the
wiring between the stages. Checking at the node's real sizes (a 16-entry word
queue, 128-bit assembler and disassembler) with the layout free grows slow
near step 15, so the shift-word check runs to depth 15 and the beat check to
depth 17. The first shift word can leave at step 11 and the first field beat
at step 13, so these proofs reach the first shift words and field beats of the
first frame, and of the second frame only for the shortest frames, with every
pattern of backpressure that fits. Beyond that the stage proofs and the
simulation testbench cover the node.

Stage B progress
----------------

The same harness, with the core in error as the Core slice section describes:
the sequencer takes every shift word at once and offers the response to each,
all zeros, no later than 4 cycles (``SeqLatency``) after it took the word, in
order and held until taken. The source offers a beat whenever it has one left,
and the output may be stalled at random.

The property is the bound of the Network node section: stage B never waits
for response bits (``waiting_o`` of the insert unit) for 16 cycles in a row.
It is bounded at depth 32. A cover task shows a wait of 6 cycles at step 17,
so a wait can start early enough to be checked to its limit.

Not proved
----------

- Tile controller timeouts above 5 cycles and a settle time that changes
  during a test.
- That a test request is answered with timeouts above 2 cycles, or with
  acknowledges that toggle on their own beyond 72 cycles from reset. Since the
  test request has a wait of its own in the tile controller, the ``answer``
  task with timeouts up to 3 cycles did not finish within 600 s, and the property with every acknowledge free and timeouts
  up to 3 cycles was left undecided after about nine minutes.
- That every timeout raises an error event. The simulation assertion
  ``TcTimeoutReported`` checks it for drain, isolation and tile reset
  timeouts.
- Larger sizes, other word types and other ``SyncStages`` values.
- Progress of the FIFO and skid buffer beyond the flags: that a stored word
  leaves once the sink is ready follows from the valid flag but is not stated
  as a liveness property.
- The blocks in context. No proof covers the core slice or the stage
  boundaries around these blocks, and the tile controller is proved only with
  the sequencer.
- The whole node beyond the depths above, and the whole node with a layout
  change, a refused permit, a stale packet, more than one record or a frame
  longer than 3 words. The node's real sizes cannot be reduced, because they
  are package constants.
- Stage A with a second mode change offered while the first is still on its
  way through the unit. The node's epoch unit can send two such headers close
  together, and stage A then holds the second in step A2; the proof does not
  offer it.
- Stage B progress with a sequencer that is not in error. The bound there
  holds only when the sequencer answers within 4 cycles, as the node's own
  check ``NodeWaitBounded`` states.

Each proof was shown to fail on a copy of its block with one planted fault:
a read pointer that stops on a simultaneous write (FIFO), a spare word not
moved to the output (skid buffer), a ready that follows the sink (skid buffer),
LBIST first on a tie (owner arbiter), a request that falls before the ack
(handshake rules), a timeout one cycle late (handshake timer), a request port
gated by ``allow_i`` (handshake rules), a timeout that may fire while the
synchronizer refills (handshake timer), an isolation request dropped at the
start of Quiesce (tile controller rules), a capture that waits while the
isolation ack is low or while a timed-out OCC handshake has not returned (tile
controller progress), 16-bit lanes taken in the wrong order, a width change
with a partial word held and a synchronized word with its halves swapped
(gearbox), a 16-bit word sent high byte first and an 8-bit word sent in three
transfers (egress), a field that starts one bit late in the extract barrel
(stage A and node shift words), a compare word shifted out one bit short
(stage A), response bits inserted at ``hi`` instead of ``lo`` (stage B and
node beats), a read pointer advanced by ``hi`` (stage B), an insert mask one
bit short (stage B) and a stage B that waits for one response bit more than it
needs (progress). A mode switch that does not wait for the old layout's shift
words (stage A) leaves the proof at depth 8 undecided, which fails the run,
and a bounded run finds it at step 9. An assembler merge by exclusive or
instead of or was also planted and not found, because the bits merged into are
always zero, so the two are equivalent.

The answer task fails on the tile controller as it was before a request in
Idle or in the release could be refused for a timed-out acknowledge, with a
request left waiting behind a drain acknowledge held high in the release. The
``answer_toggle`` task fails on the controller as it was before a test request
had a wait of its own, with a request left in Idle while the acknowledges
toggle in turn. The tile controller proof also found that the sequencer raised
its capture request while an abort in the last settle cycle sent it to its
error state. The sequencer now raises it only as it enters the capture state.

Field test scheduler
--------------------

Three units of the field test scheduler are proved at small sizes: the read
DMA, the rewriter and the pick. Each harness in ``formal/`` instantiates the
unchanged unit, drives its inputs freely within the rules stated below and
states the properties as immediate assertions. The units' own immediate
checks, which their RTL compiles under ``FORMAL``, are removed from these
proofs by ``chformal`` in the ``.sby`` script, and their concurrent forms run
in simulation.

The same properties are written as concurrent assertions in
``dv/sched_sva/``, one checker module per unit, bound into every instance of
the unit. The bind files are in the file lists of the DMA benches
(``dv/sched_dma/sched_dma.f``), the rewriter bench
(``dv/sched_rewrite/sched_rewrite.f``) and the scheduler bench
(``dv/sched/sched.f``, for the pick), so every row of those benches runs them
in the simulator and in Verilator. The checkers compare against the traffic
the bench actually made, so they need no assumption.

.. list-table:: Scheduler proofs
   :header-rows: 1

   * - Proof
     - Unit
     - Properties
     - Depth
     - Assumed
     - Time
   * - ``cpn_sched_dma_axi32``, ``cpn_sched_dma_axi64``
     - read DMA, ``AxiDataW`` 32 and 64
     - ``rready_o``, at most four bursts, ``arlen``, no 4 KB crossing,
       address channel rules
     - full, k-induction run at depth 12
     - slave of the DMA section, aborts free, requests of any length
     - 2.8 s and 2.8 s
   * - ``cpn_sched_dma_order32``, ``cpn_sched_dma_order64``
     - read DMA, ``AxiDataW`` 32 and 64
     - the bursts cover each request in address order, every word once and
       in order with the response of its beat, ``last``
     - bounded, 13 and 12
     - as above, no abort, requests of at most 24 and 40 words
     - 27.0 s and 37.5 s
   * - ``cpn_sched_dma_reach_axi``, ``cpn_sched_dma_reach_order``
     - read DMA, ``AxiDataW`` 32
     - covers: four bursts outstanding at the slave, a burst that ends at a
       page boundary, a tracked word with its response, a last word with
       another request pending
     - covers by 20 and 13
     - as the ``axi32`` and ``order32`` proofs
     - 1.5 s and 6.0 s
   * - ``cpn_sched_rewrite_stall``
     - rewriter
     - output equals input except the rewritten fields, filler, a failing
       stored CRC leaves bad
     - bounded, 12
     - images of the Rewriter section, handshakes and abort free
     - 13.3 s
   * - ``cpn_sched_rewrite_flow``
     - rewriter
     - as above
     - bounded, 15
     - as above, input always valid, output always ready, no abort
     - 47.8 s
   * - ``cpn_sched_rewrite_reach``
     - rewriter
     - covers: a tracked payload word and header, a good and a failing CRC
       word, a zero filler word
     - covers by 15
     - as the ``flow`` proof
     - 10.3 s
   * - ``cpn_sched_rewrite_epoch``
     - rewriter, two runs
     - every CONFIG epoch sent equals that of an epoch model of its own,
       which continues after the last epoch of the run before
     - bounded, 21
     - as the ``flow`` proof, with a second run and free ``EPOCH`` values
     - 252.7 s
   * - ``cpn_sched_rewrite_epoch_reach``
     - rewriter, two runs
     - covers: a second run with both skip values set
     - covers by 21 (reached at 20)
     - as the ``epoch`` proof
     - not timed
   * - ``cpn_sched_pick_tiles2`` to ``cpn_sched_pick_tiles4``
     - pick, ``NumTiles`` 2, 3 and 4
     - one eligible tile a grant, pick rules, progress within
       ``N (N - 1) + 1`` ready cycles
     - full
     - result tiles below ``NumTiles``
     - 2.0 s, 2.1 s and 6.3 s

The times come from one run of these proofs, two at a time, on the shared
machine under a load average of about 30 on 8 cores.

Read DMA
~~~~~~~~

The harness is the AXI slave. It takes any address, returns the bursts in
the order taken, with any latency and any gaps (``rvalid_i`` is free while a
burst is outstanding) and raises ``rlast_i`` on the last beat of each burst.
``arready_i``, ``word_ready_i``, the requests and, in the ``axi`` tasks,
``abort_i`` are free. A request does not wrap past the top of the address
space.

The rule for ``rready_o`` is exact: it equals ``rst_ni`` in every cycle, so it
is high in every cycle out of reset, including aborts and a full FIFO, and
low only in reset. The DMA's own ``RreadyHigh`` states the same.

Order is proved in two halves. The address channel must ask for exactly the
beats of each request: the first burst starts at the beat-aligned request
address, each burst starts where the one before ended, and no burst asks for
more beats than remain. The slave returns bursts in order, so beat ``n`` of a
request holds the words ``n`` beats past its aligned start. The slave returns
a key as the word at a free, constant place of the beat stream and zero
elsewhere, inverts the key on every other request, and gives the beat that
holds the place a free response. The word handed out at place ``j`` of its
request, counted from the beat-aligned start, must carry the key exactly when
``j`` is that place. As the place is free, every word leaves once, in address
order, with the response of its own beat. Up to three requests can have words
still to leave, because the DMA takes a new request once the last word of the
one before has entered its output buffer.

.. list-table:: Read DMA properties
   :header-rows: 1

   * - Property
     - Statement
   * - ready
     - ``rready_o`` equals ``rst_ni``
   * - outstanding
     - bursts taken by the slave and not finished are at most four
   * - burst shape
     - ``arlen_o`` at most 15, the burst inside one 4 KB page, ``araddr_o``
       aligned to the beat, ``arsize_o`` the beat size, INCR
   * - address held
     - a burst not taken is offered again unchanged
   * - bursts cover the request
     - each burst starts where the last ended, from the request's aligned
       start, and never asks for more beats than remain
   * - words
     - a word is offered only inside a request, carries the key exactly at
       the tracked place, with the response of its beat, and ``last`` exactly
       on the final word
   * - word held
     - a word not taken stays offered and unchanged, unless an abort comes

The ``axi`` tasks are proved by k-induction. Helper assertions tie the
harness to the unit's burst registers: the unit's count of outstanding bursts
is at most four and equals the bursts the slave holds plus a burst waiting in
the address register, the waiting and the pending burst each have a length of
1 to 16 beats and end within their 16-beat block, a pending burst with more
to follow ends at the block's end, and the request and beat counts in the
setup steps are not zero. The proof runs at depth 12 so that its base case
reaches four bursts outstanding, which takes 9 steps.

The ``order`` tasks reach the first words of a request within their depth,
and the ``reach_order`` covers show a tracked word with its response and a
last word with another request waiting. Four bursts outstanding needs a
request of more than 49 beats, so it is reached only in the ``axi`` tasks.

Rewriter
~~~~~~~~

The operation is a ``STREAM`` of at most 10 words, with ``RETARGET``, the run's
tile and its ``EPOCH`` value free. Every word comes with an OKAY response. The
image words are built from a few free fields, which keeps the check codes and
CRCs small enough for the solver:

- a header is a SYNC word, or a CONFIG header with the source bit clear, a
  free epoch, 0 or 1 record and zero reserved bits, or a DATA header with the
  stored epoch of the run's last CONFIG, frames of 1 or 2 words and 0 to 2
  frames, each with a correct check code,
- a global, record or payload word holds a fixed pattern with bits 27 and 0
  free (bit 27 is in a record's node field),
- a CRC word is free in all bits.

The errors left possible are a record for another tile without
``RETARGET``, a stored CONFIG CRC or frame CRC that fails, an image that ends
inside a packet and, in the ``stall`` task, an abort. Because the headers are
valid, no word is dropped, and output word ``j`` of an operation stands for
image word ``j`` until the first failing word. The harness frames both streams
from their own headers, with the network's CRC step (``cpn_crc32``), since
the checks are about which CRC is sent and not about the polynomial. A free,
constant index picks the tracked image word.

.. list-table:: Rewriter properties
   :header-rows: 1

   * - Property
     - Statement
   * - kind
     - the tracked word leaves as the same kind of word
   * - unchanged words
     - a SYNC word, global word, payload word and stored frame CRC leave
       unchanged
   * - header
     - a header leaves unchanged except the epoch (bits 28 to 25, bit 28
       clear) and the check code, which is the check of the bits sent
   * - record
     - a record leaves unchanged except the node field, which is the run's
       tile under ``RETARGET``
   * - filler
     - from the first failing word on, and for every word the image does not
       have, a word is zero and never a header or SYNC word, except a failing
       frame CRC, which leaves unchanged
   * - CRC
     - a CRC word leaves good exactly when it stands for a stored CRC that
       matched and no earlier word failed, so a failing stored CONFIG CRC or
       frame CRC always leaves bad. A filler CRC is the inverse of the good
       CRC of the words as sent

At depth 12 the ``stall`` task reaches the CONFIG CRC but not the first frame
CRC, which needs six image words. The ``flow`` task, which takes a word and
sends one every cycle, reaches the first frame CRC at depth 15.

Pick
~~~~

Every input is free, with result tiles below ``NumTiles``. The harness keeps
its own two-stage copy of the idle synchronizer and judges each pick by the
unit's flags of the cycle before it. A tile is eligible when it is idle, not
held off, and has a run-now request or is due with ``CTRL.ENABLE`` set.

.. list-table:: Pick properties
   :header-rows: 1

   * - Property
     - Statement
   * - one tile
     - the grant has at most one bit set, and only for an eligible tile,
       a run-now tile when there is one
   * - pick rules
     - a pick appears only after a cycle with ``pick_ready_i`` high and
       ``STATUS.STOPPED`` clear, for a tile eligible in that cycle, of the
       run-now class when that class had one, below ``NumTiles``, and is held
       until taken
   * - progress
     - a tile that stays due, idle, enabled (``TILE_CTRL.ENABLE`` and
       ``CTRL.ENABLE``), not held off, with ``STATUS.STOPPED`` clear and no
       run-now write, is taken within ``N (N - 1) + 1`` cycles with
       ``pick_ready_i`` high, where ``N`` is ``NumTiles``

The bound is 3, 7 and 13 ready cycles at 2, 3 and 4 tiles, and it is tight:
each proof fails with a bound one lower. It grows with ``N`` squared because a
run-now pick of another tile moves the rotation start, so the tiles above that
tile can be picked again before the waiting one. Cycles with
``pick_ready_i`` low do not count, so the bound holds however long the command
unit runs a test.

Not proved
~~~~~~~~~~

- The DMA's words across an abort, and its words beyond the depths above; the
  simulation checks ``DmaWordInOrder`` and ``DmaWordLast`` check both in the
  DMA benches. That every word of a request is handed out in the end.
- The DMA's and the rewriter's own immediate checks, among them the DMA's
  FIFO room (no overflow, room and level within the FIFO depth), which are
  removed from these proofs. With the FIFO room in the ``axi`` tasks, bounded
  runs slowed down past step 15 and induction with room helpers did not
  finish within two minutes.
- The rewriter's reset sequence, error responses, header faults (a dropped
  header), the epoch values written and the sent counts, and images longer
  than the depths reach. The simulation check covers error responses and
  header faults.
- The pick at more than 4 tiles, where the bound is not proved; the
  simulation check uses the same formula. The prescaler, due and overdue
  timing and ``OVERDUE_CNT``.

Each proof was shown to fail on a copy of its unit with one planted fault (a
deliberate test bug, applied to a copy only): a fifth burst let through
(``axi32``, found by the base case at step 9), the halves of a 64-bit beat
swapped (``order64``), a record's bit 0 cleared (``flow``), a failing frame CRC
sent as a good one (``flow``; the ``stall`` task does not reach a frame CRC)
and a held-off tile left eligible (``tiles3``). The bound of the pick was
also lowered by one at each size, and each of those proofs fails.

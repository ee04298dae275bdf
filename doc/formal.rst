Formal proofs
=============

Four blocks are proved with SymbiYosys at small sizes: the flop FIFO and the
skid buffer placed at every stage boundary, the owner arbiter of a core slice,
and the four-phase handshake of the tile controller. Each proof reads the
unchanged RTL and a harness module in ``formal/`` that instantiates the block,
drives every input freely, constrains only what the environment must obey and
states the properties. The block's own concurrent assertions are left out of
the proofs (``SYNTHESIS`` is defined) and run in simulation instead.

Yosys takes immediate assertions only, so every property is written twice in
its harness: as an immediate assertion in a combinational block for the proof
(under ``FORMAL``), and as a concurrent assertion for the simulator. A small
testbench per harness (``formal/*_formal_tb.sv``) drives random traffic with
resets in mid-traffic and a transfer in the first cycle after each reset, and
prints ``TEST <name> PASS`` only if the checked events actually occurred.

Running
-------

``make formal`` runs every ``.sby`` file and every task in it, with its work
folders under ``build/formal``. It prints one line per proof with the engine,
the result and the run time, and exits with an error if any proof fails, times
out after 10 minutes or ends undecided.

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

The times come from one run of the proof script that ``make formal`` calls,
on a shared machine under load. The two tile controller answer tasks were
timed in later runs of their own.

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
   * - waits end
     - a handshake wait that has lasted more than its timeout has seen its
       timeout pulse, and a timeout pulse comes only during a wait
   * - capture answered
     - outside a reset of the controller, a capture request stays high for at
       most ``2T + 3`` cycles, where ``T`` is the OCC timeout
   * - test request answered
     - outside a reset of the controller, a test request waits at most
       ``S + 3R + 2I + 2D + 32`` cycles for ``grant_o`` or ``refuse_o``, where
       ``S`` is the settle time and ``R``, ``I`` and ``D`` are the tile reset,
       isolation and drain timeouts

The first four properties form the ``rules`` task and the next two the
``progress`` task. The last is checked in two environments. In the
``answer`` task each acknowledge may change only toward the request the far
side saw in the cycle before, or never again, so it may stay high from before
a reset for ever or never answer. In the ``answer_toggle`` task every
acknowledge is free and may toggle on its own, so that no handshake wait ever
times out and the request must be refused by its own wait. That task is
bounded at 72 cycles from reset with every timeout at 2 cycles, which covers
the largest bound (61 cycles, with a settle time of 15) and the reset.

Not proved
----------

- Tile controller timeouts above 5 cycles and a settle time that changes
  during a test.
- That a test request is answered with timeouts above 2 cycles, or with
  acknowledges that toggle on their own beyond 72 cycles from reset. Since the
  test request has a wait of its own in the tile controller, the ``answer``
  task with timeouts up to 3 cycles no longer finishes within the script's
  limit of 600 s, and the property with every acknowledge free and timeouts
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

Each proof was shown to fail on a copy of its block with one planted fault:
a read pointer that stops on a simultaneous write (FIFO), a spare word not
moved to the output (skid buffer), a ready that follows the sink (skid buffer),
LBIST first on a tie (owner arbiter), a request that falls before the ack
(handshake rules), a timeout one cycle late (handshake timer), a request port
gated by ``allow_i`` (handshake rules), a timeout that may fire while the
synchronizer refills (handshake timer), an isolation request dropped at the start of
Quiesce (tile controller rules), and a capture that waits while the isolation
ack is low or while a timed-out OCC handshake has not returned (tile
controller progress). The answer task fails on the tile controller as it was
before a request in Idle or in the release could be refused for a timed-out
acknowledge, with a request left waiting behind a drain acknowledge held high
in the release. The ``answer_toggle`` task fails on the controller as it was
before a test request had a wait of its own, with a request left in Idle
while the acknowledges toggle in turn. The tile controller proof also found
that the sequencer raised its capture request while an abort in the last settle cycle sent it to
its error state. The sequencer now raises it only as it enters the capture
state.

Network node testbench
======================

The network node has a unit testbench of its own in ``dv/node``. It drives
one ``cpn_node`` with legal beat streams, stands in for the sequencer and the
tile controller, and checks every port against a reference model written from
the Stream and packets, Per-core bit streams, Epoch protocol and Network node
specifications. The bench never looks inside the node, so every expected value
comes from the model or from the stand-ins.

Structure
---------

The top module ``tb_node`` instantiates three copies of the bench, for node 0,
node 1 and node 23, on one clock. Node 0 writes the verdict into DATA headers,
and the other two receive it written and compare it with their own. Each copy
has its own seed, stimulus, model and scoreboards, and a test passes only when
all three pass.

.. list-table:: Bench files
   :header-rows: 1

   * - File
     - Contents
   * - ``tb_node.sv``
     - clock, the three benches, watchdog and the final ``TEST`` line
   * - ``node_bench.sv``
     - one node with its drivers, stand-ins, monitors and scoreboards
   * - ``node_tests.svh``
     - test sequences and the cover points each test must reach
   * - ``node_tb_pkg.sv``
     - random number generator, epoch sets, reference model and stream
       generator
   * - ``node.f``
     - file list, read from the repository root

Stimulus
~~~~~~~~

The stream generator builds packets as the ingress forwards them: SYNC beats,
CONFIG packets (header, global word, records and a CRC beat carrying
``crc_ok`` and ``cfg_ok``) and DATA packets (header, frames of payload words
with ``sof`` and ``eof``, and one CRC beat per frame). Header check codes and
CRC words are computed as the specification gives them. Layouts place the
node's own field where a test asks for it and fill the rest of the frame with
random fields of other nodes in node order. Every layout is checked against
the ingress rules before it is sent. Rejected CONFIG packets either break one
rule (illegal mode, width not a whole number of shift words, field too wide,
field past the frame end, repeated record) or carry a bad CRC, and always
arrive with ``cfg_ok`` low. Launched packets have epoch bit 3 set and the
``launched`` tag. A SYNC beat carries ``resync`` when a test stands for a
search after a header error, because the packets the ingress discarded never
reach a node.

The generator tracks the epoch sets as node 0 does, so that the verdict it
writes into the tags of nodes above 0 is the correct one unless a test injects
a wrong one.

All random values come from a splitmix64 generator in the package, seeded per
bench from ``+seed`` or, without it, from the simulator's seed. The same
``+seed`` gives the same stimulus in every simulator.

Stand-ins
~~~~~~~~~

.. list-table:: Neighbours of the node
   :header-rows: 1

   * - Port
     - Stand-in
   * - up
     - holds valid and data until the transfer, with random gaps of 1 to
       ``up_gap_max`` cycles
   * - down
     - random ready, with occasional stalls of up to 30 cycles
   * - shift words
     - random ready, and capture-like stalls of up to 20 cycles after a
       random shift word
   * - responses
     - one response per shift word, in order, 1 to 4 cycles after the word
       was taken, held until the node takes it. The response is a 64-bit hash
       of the seed, the word index since reset and the word. In stream mode
       bits 23 to 8 carry random values, which the node must ignore.
   * - permit
     - levels that rise a random time after a pending set names the core, or
       only once the applying header has reached the node, as grant, refuse
       or both. They never change while an applying header that activates
       the core is inside the node, and they fall after the core has left and
       drained, or after a refusal has been used.

Reset asserts asynchronously between clock edges and is released on an edge.
The stand-ins share the node's reset, so while it is low the up port offers a
SYNC beat with valid high, the down and shift-word ports are ready and no
response is offered. The SYNC beat is therefore offered in the first cycle
after reset. The permit levels belong to the tile-control domain and are left
as they are.

Reference model
---------------

The model takes each beat in the cycle the node accepts it and queues what the
node must produce for it.

* Epoch sets, verdicts and events follow the Events at a node table, with the
  frame length checked against the set that the epoch selects. A rejected
  CONFIG packet, an accepted one with the active epoch and a SYNC beat with
  ``resync`` are losses of their source as the Losses section gives them, and
  a loss that drops or retires a set expects one ``layout_lost`` pulse.
* A DATA header with verdict apply that makes the core newly active asks the
  permit stand-in for its decision. A refusal forces the mode of the active set
  to off for the epoch.
* Payload words of a processed frame give up their field bits in frame bit
  order. The model cuts them into shift words of 8 or 24 bits and records,
  for every beat, which word bits carry which bit of which shift word.
* ``restart`` is set on the first shift word after a join, and after a change
  of mode or mask reload. An end marker is queued when a set that turns an
  active core off is applied.
* The expected out beat is the in beat with the field bits replaced by the
  response hash of their shift word, and at node 0 with the verdict written
  into DATA headers.

Checks
------

.. list-table:: Scoreboards and checks
   :header-rows: 1

   * - Item
     - Check
   * - down beats
     - every beat in order, all data bits and every tag field, compared with
       ``!==``. A beat that leaves before the shift words it carries are
       complete fails.
   * - shift words
     - every word, with data, upper zero bits, mode, mask reload, restart and
       last. End markers are checked for ``last`` and zero data, in their
       place behind the last shift word.
   * - active and pending sets
     - each change against the next change the model queued, and the whole
       set at every drain point. A set that is not valid must read zero, and
       the mask reload, offset and width of a set with mode off are not
       compared. A refused set may show its received mode before it reads
       off.
   * - events
     - each pulse matched in order to the model's event of the same bit, and
       every expected pulse seen no later than 3 cycles after its beat left
       the node. ``header``, ``crc`` and ``cfg_reject`` must stay low.
   * - idle
     - low whenever a shift word is offered or a response is still open, low
       while a beat waits for the late half of a straddling shift word, and
       high at every drain point
   * - permit hold
     - an applying header that activates the core must not leave before grant
       or refuse is high
   * - handshakes
     - down and shift-word valid and data held until the transfer
       (concurrent assertions), no unknown handshake signal, no unknown beat
       or word while valid
   * - reset
     - both readies low, both valids low and no event while in reset, both
       readies low in the first cycle after it, and no down beat or shift
       word offered before a beat has been taken
   * - throughput
     - one beat per cycle up and down over frames 8 to 40 of a 48-frame
       packet, and a pass-through latency of at most 5 cycles from the
       transfer at the up port to ``dn_valid_o``
   * - progress
     - no port moves for 20,000 cycles while anything is outstanding. The
       top module also stops a test after ``+max_cycles`` cycles.

A drain point waits until everything sent has been seen at every port and 12
more cycles have passed. A test fails when it compared no beat, no shift word
or no set change, or when it missed one of its required cover points.

Tests
-----

A test is selected with ``+test=NAME`` and prints ``TEST NAME PASS`` or
``TEST NAME FAIL`` with the first error, then exits with an error when it
failed.

.. list-table:: Tests
   :header-rows: 1

   * - Test
     - Stimulus
     - Required cover points
   * - ``basic``
     - stream fields of 8 to 64 bits and compare fields of 24 to 240 bits,
       aligned and unaligned, two packets each
     - join granted, processed packet
   * - ``straddle``
     - fields over two and three words at 8-bit width, a 240-bit field over
       nine words, 24 random offsets, and a straddling shift word whose second
       beat is held back for 30 cycles
     - shift word straddles two words, field word inside, idle low on a
       partial shift word
   * - ``full_rate``
     - widest stream and compare fields at bit 0 and inside a word, in frames
       one word longer than the field's shift word count and in 40-word
       frames, every port at full rate and a response latency of 4
     - full rate window
   * - ``join_slow``
     - permit 30 to 200 cycles after the applying header, a join at a
       zero-frame packet, applies with the core active and grant low, a
       permit given ahead
     - join waited, apply with core active and grant low, zero-frame apply
   * - ``join_refuse``
     - refused join, off after a refusal (no end marker), granted join after
       a refused epoch, grant and refuse together, and a join after a refused
       set has been retired
     - join refused, join granted
   * - ``leave``
     - leaving at a pattern boundary and mid-pattern in both modes, with and
       without mask reload, with a slow sequencer, and leave and join in
       consecutive packets
     - end marker at pattern boundary, end marker mid-pattern
   * - ``relayout``
     - the core stays active with a new offset, width and frame length, then
       changes mask reload and mode, and two changes within a few beats
     - mode or reload change, stay active
   * - ``stale_config``
     - stale packets back to back with a new CONFIG, a pending set replaced,
       CONFIG with the active epoch, rejected CONFIG packets, a launched
       layout applied by a zero-frame packet, SYNC between packets
     - stale packet, configuration with the active epoch, rejected
       configuration, zero-frame apply
   * - ``mismatch``
     - frame length that differs from the pending and from the active set,
       and a new layout with a shorter frame
     - layout mismatch
   * - ``disagree``
     - at nodes above 0 a wrong verdict in 40 % of the DATA headers, at node
       0 random input verdicts that it must overwrite
     - disagreement (nodes above 0)
   * - ``lost_replacement``
     - a pending set, then a replacing CONFIG with a bad CRC and DATA of the
       pending epoch, of the retired epoch and of the retired epoch at another
       frame length, then a new layout, a pending set and a SYNC with
       ``resync``. No shift word or end marker may leave between the loss and
       the next applied layout.
     - stream layout lost, retired set, stale packet, processed packet
   * - ``active_config``
     - CONFIG with the active epoch and another layout, DATA of that epoch,
       and a second CONFIG with the retired epoch, with the same check
     - as ``lost_replacement``
   * - ``lost_wraps``
     - a bad CRC CONFIG with a new epoch and a rejected one with the active
       epoch, DATA of both, then the last CONFIG good, with the same check
     - as ``lost_replacement``
   * - ``header_sync``
     - SYNC with ``resync`` under an active layout, DATA of that epoch, a
       second search with nothing left to retire, SYNC without ``resync``
       under the next layout, then a leave from a retired set and a join from
       a retired set
     - stream layout lost, retired set, stale packet, end marker, join granted
   * - ``launch_loss``
     - stream losses under a launched active set and a launched pending set,
       a rejected launched CONFIG that retires the launched set, one that
       leaves a stream set in force, and a rejected bus CONFIG with a launched
       epoch, which retires the stream set and keeps the launched pending set
     - stream layout lost, launched layout lost, retired set, processed
       packet
   * - ``reset``
     - resets of 1 to 6 cycles in mid-traffic, during a permit hold, with
       responses open and with a pending set, each followed by new traffic
     - reset mid-traffic, reset during hold, reset with responses
       outstanding, access right after reset
   * - ``random``
     - random layouts, epochs, stale, mismatched, rejected, launched and
       zero-frame packets, launched packets that fail the content check,
       frame CRC errors, SYNC beats with and without ``resync``, random port
       behaviour, drained every 25 packets
       (``+packets``, default 200)
     - processed packet, stale packet, stream layout lost, retired set

Every bench prints its comparison counts and the cover points it reached, with
how often. The cover points also include end markers before any shift word,
joins that waited and packets with zero frames. Cover properties count stalls
at the up, shift-word and response ports.

Running
-------

Every command runs from the repository root.

.. list-table:: Options
   :header-rows: 1

   * - Plusarg
     - Default
     - Meaning
   * - ``+test=NAME``
     - ``basic``
     - test to run
   * - ``+seed=N``
     - simulator seed
     - stimulus seed shared by both simulators
   * - ``+packets=N``
     - 200
     - packets of the ``random`` test
   * - ``+max_cycles=N``
     - 3,000,000
     - watchdog

The simulator compiles ``dv/node/node.f`` with the top ``tb_node``, as the
regression list does for its ``sim`` rows (see ``tools/README.rst``). It also
runs the bench from a random two-state start of the node. With Verilator:

.. code-block:: sh

   verilator --binary --timing --assert -f dv/node/node.f --top-module tb_node \
     -Mdir build/nodetb -o sim
   build/nodetb/sim +verilator+seed+1 +verilator+rand+reset+2 +test=random

Limits
------

* The node holds ``word_valid_o`` low while 8 shift words are unanswered. A
  sequencer that answers within 4 cycles never lets 8 be open, so the bench
  cannot reach that limit and does not check it.
* ``up_ready_o`` and ``resp_ready_o`` are specified as register outputs. The
  bench cannot see that from the ports and does not check it.
* The mode, mask reload and restart bits of an end marker, and the fields of a
  set whose mode is off, are not specified and not compared.
* A CONFIG packet cut short by a header error is not generated, because the
  ingress frames a CONFIG packet by its record count.
* Dropping grant while the core is active (``join_slow``) is legal at the
  node's ports but is not something the tile controller does.

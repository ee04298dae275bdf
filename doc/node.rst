Network node
============

One network node sits in the ring for every core. It passes every beat it
receives to the next node in order, takes its core's field bits out of the
payload frames, hands them to the core's sequencer as shift words, and writes
the sequencer's response bits back into the same frame bits. It also decodes
packet headers and keeps the node's layout sets as the Epoch protocol section
describes.

Structure
---------

The node is three stages in line, with a two-entry skid buffer at its input
and at its output.

.. list-table:: Node modules
   :header-rows: 1

   * - Module
     - Contents
   * - ``cpn_node``
     - input and output skid buffers, word queue, response width queue,
       verdict write at node 0, node assertions
   * - ``cpn_node_epoch``
     - header decode, CONFIG record staging, pending and active sets, verdict,
       permit hold, events
   * - ``cpn_node_extract``
     - stage A: frame word position, extract barrel, shift-word assembler
   * - ``cpn_node_insert``
     - stage B: response disassembler and insert barrel
   * - ``cpn_node_pkg``
     - types shared by the node modules

Stage A looks at one beat per cycle. It decodes headers and CONFIG beats,
applies epochs, and for a payload word of a frame that is processed with the
core active it works out which bits of the word belong to the field. It shifts
those bits down to bit 0 and appends them to the shift-word assembler, which
hands one shift word per cycle to the sequencer. Every beat, with or without
field bits, then enters the word queue with its insert position: the first
field bit in the word (``lo``), the last one (``hi``) and the bit count. Beats
without field bits have a count of zero.

Stage B takes the beat at the head of the word queue. When the count is not
zero it waits until the response disassembler holds at least that many bits,
takes them, shifts them up to ``lo`` and writes them over bits ``lo`` to
``hi``. Stage B uses only the queue entry and holds no layout state. The
response to the shift words of one beat can depend on bits of the next beat
(a shift word can straddle two bus words), but never on a later one, and the
queue always has room for that next beat while stage B waits, so the node
cannot deadlock.

Ports
-----

.. list-table:: Ports of ``cpn_node``
   :header-rows: 1

   * - Port
     - Direction
     - Meaning
   * - ``NodeId``
     - parameter
     - node number, 0 to ``NumCores`` - 1
   * - ``clk_i``, ``rst_ni``
     - in
     - bus clock and bus-domain reset
   * - ``up_beat_i``, ``up_valid_i``, ``up_ready_o``
     - in, in, out
     - beats from the previous node or the ingress
   * - ``dn_beat_o``, ``dn_valid_o``, ``dn_ready_i``
     - out, out, in
     - beats to the next node or the egress
   * - ``word_o``, ``word_valid_o``, ``word_ready_i``
     - out, out, in
     - shift words and end markers to the sequencer
   * - ``resp_i``, ``resp_valid_i``, ``resp_ready_o``
     - in, in, out
     - one response word per shift word, in order, bits ``W - 1`` to 0 used
   * - ``grant_i``, ``refuse_i``
     - in
     - test permit levels from the tile controller
   * - ``active_o``, ``pending_o``
     - out
     - the node's active and pending sets
   * - ``idle_o``
     - out
     - no shift word waits in the node and no queued beat waits for response
       bits
   * - ``evt_o``
     - out
     - one-cycle event pulses

All three streams follow the valid and ready rule: a transfer happens on a
rising edge where both are high, and a valid that has been raised stays high
with stable data until the transfer. ``up_ready_o`` and ``resp_ready_o`` are
register outputs. ``word_valid_o`` and ``word_o`` are decoded from registers
only.

Ring
~~~~

Every beat that enters leaves, in order, with its data and tag unchanged
except for two cases:

* payload words of a DATA frame that the node processes with its core active
  leave with the field bits replaced by response bits;
* at node 0 a DATA header leaves with ``tag.verdict`` set to the node's
  verdict (apply, active or stale). Later nodes never change the tag.

The node drops nothing. Stale packets reach the egress marked stale and are
dropped there.

Shift words
~~~~~~~~~~~

.. list-table:: Fields of ``word_o``
   :header-rows: 1

   * - Field
     - Meaning
   * - ``data``
     - bits ``W - 1`` to 0 carry the shift word, ``W`` = 8 in stream mode and
       24 in compare mode, bit 0 first in the stream. Upper bits are zero.
   * - ``mode``, ``mask_reload``
     - from the active set the word belongs to
   * - ``restart``
     - set on the first shift word after the core became active or its mode
       or mask reload changed
   * - ``last``
     - end marker. ``data`` is zero and no response is returned.

An end marker is sent when a set that turns the core off becomes active. It
follows the core's last shift word. A core that was never active, or whose
permit was refused, gets no end marker.

Response bit ``k`` of the response to shift word ``j`` is written to the frame
bit where bit ``k`` of shift word ``j`` arrived. The node accepts at most 8
shift words that have not been answered yet, and it holds ``word_valid_o`` low
while 8 are outstanding.

Permit
~~~~~~

``grant_i`` and ``refuse_i`` are levels. At a DATA header with verdict apply
that makes the core newly active (mode not off in the new active set and off in
the old one), stage A holds the header until ``grant_i`` or ``refuse_i`` is
high. With ``grant_i`` high the set becomes active as received. With only
``refuse_i`` high the set becomes active with its mode forced to off, so
``active_o.mode`` reads off for the whole epoch and the core's field bits pass
unchanged. The node sets nothing else on a refusal. In particular it raises no
event, because the refused error and the sticky fail flag are set by the core
slice. A core that is already active, and any header that does not activate
the core, passes without waiting.

Layout sets
~~~~~~~~~~~

``active_o`` and ``pending_o`` are ``layout_t`` registers with the valid bit,
the retired bit, epoch, frame length, and the node's own mode, mask reload,
bit offset and width. A set that is not valid reads all zero, so its mode
reads off. The staged set of a CONFIG packet starts with mode off at the
header and takes the record whose node number equals ``NodeId``. It becomes
pending on the packet's CRC beat when the ingress accepted the packet and its
epoch differs from the active epoch, and it becomes active at a DATA header
with verdict apply, when the pending set becomes invalid.

A loss (see Epoch protocol, Losses) is taken at a CONFIG CRC beat that does
not commit, with the source given by the beat's ``launched`` flag, and at a
SYNC beat with ``resync`` set, with the stream as source. It clears the
pending set when bit 3 of its epoch names that source, and sets the retired
bit of the active set under the same condition. The retired bit changes
nothing else in the active set, so ``active_o.mode`` and the span keep their
values, the core slice keeps the core claimed and the tile stays isolated.
Only the verdict sees the bit, and a DATA header with the retired epoch is
stale. The retired bit is never set in the pending set and is cleared when a
set is applied.

Events
~~~~~~

.. list-table:: Bits of ``evt_o``
   :header-rows: 1

   * - Bit
     - Pulse
   * - ``stale``
     - DATA header with the node's verdict stale
   * - ``layout_mismatch``
     - DATA header whose epoch selects a set with a different frame length
   * - ``cfg_epoch``
     - accepted CONFIG packet with the active epoch (on its CRC beat)
   * - ``disagree``
     - ``NodeId`` above 0 and the node's verdict differs from the header's
       ``tag.verdict``
   * - ``layout_lost``
     - a loss cleared the pending set or retired the active set
   * - ``header``, ``crc``, ``cfg_reject``
     - always zero

Each pulse is one cycle long and follows the cycle in which the beat left
stage A's decode step. A held header raises its pulses once, when it leaves.

Pipeline and latency
--------------------

.. list-table:: Pipeline
   :header-rows: 1

   * - Step
     - Register written
     - Logic
   * - input skid
     - skid entries
     - none
   * - A0
     - stage A1 register
     - header decode, sets, verdict, permit hold, word position compare
   * - A1
     - stage A2 register
     - field mask and extract barrel (shift right by ``lo``), bit count
   * - A2
     - word queue, assembler
     - append barrel (shift left by the assembler fill), queue push
   * - B1
     - stage B2 register
     - head compare against the disassembler fill, read rotate
   * - B2
     - output skid
     - insert barrel (shift left by ``lo``) and merge

A beat that waits for nothing is offered on ``dn_valid_o`` 6 cycles after
the cycle in which the up port accepted it. The response latency L runs from the cycle a beat is
in step A2 to the first cycle in which step B1 can use the response bits of its
last shift word. The assembler's register drives ``word_o``, so the shift word
is offered in the cycle after A2, the sequencer answers within 4 cycles of the
transfer, and the disassembler registers the answer once. L is therefore 6
cycles when the shift word is not queued behind earlier ones, which is the
specification's limit for the node.

Queue budget
~~~~~~~~~~~~

While stage B waits for the response to a field, the beats behind the field
keep entering the word queue. For a field of ``S`` shift words spread over
``V`` bus words the queue holds at most ``S - V + L`` beats at the end of the
field, and this backlog does not grow from frame to frame because the beats of
later frames find their responses waiting.

.. list-table:: Backlog of the widest fields
   :header-rows: 1

   * - Field
     - ``S``
     - ``V``
     - Backlog with L = 6
   * - stream, 64 bits starting at bit 0 of a word
     - 8
     - 2
     - 12
   * - stream, 64 bits starting at bit 1 to 31 of a word
     - 8
     - 3
     - 11
   * - compare, 240 bits starting at bit 0 to 16 of a word
     - 10
     - 8
     - 8
   * - compare, 240 bits starting at bit 17 to 31 of a word
     - 10
     - 9
     - 7

The word queue has 16 entries, so every legal field passes at one beat per
cycle once the frame is long enough for the sequencer, at one shift word per
cycle, to finish the field before the same field of the next frame arrives.
The assembler holds 128 bits and accepts a beat while it holds at most 96,
and the disassembler holds 128 bits and accepts a response while it holds at
most 104, which leaves both above the largest backlog of a legal field.

Hold behaviour
--------------

Stage A stops taking beats in these cases, and the stall reaches the previous
node through the input skid buffer:

* a DATA header that makes the core newly active waits for the permit;
* the word queue is full;
* the assembler has no room for another 32 bits, which happens while the
  sequencer does not take shift words (during a capture, for example);
* a header that changes the core's mode, mask reload or on state reaches step
  A2 while the previous change has not yet reached the sequencer. This needs
  two such headers within a few cycles and costs at most the time to drain the
  assembler.

Stage B waits while the head of the queue needs more response bits than the
disassembler holds, and while the output skid buffer is full.

Error cases
-----------

.. list-table::
   :header-rows: 1

   * - Case
     - Node behaviour
   * - DATA header with an epoch that selects no set, or the epoch of a
       retired set
     - verdict stale, ``stale`` pulse, packet passes untouched
   * - DATA header whose frame length differs from the selected set
     - verdict stale, ``stale`` and ``layout_mismatch`` pulses
   * - accepted CONFIG with the active epoch
     - loss of the packet's source, ``cfg_epoch`` pulse
   * - CONFIG rejected by the ingress
     - loss of the packet's source, the staged record is dropped at the next
       header
   * - CONFIG or DATA cut short by a header error
     - the staged record is dropped at the next header, and the SYNC beat that
       ends the search is a loss of the stream source
   * - own verdict differs from the tag (node above 0)
     - the node acts on its own verdict and pulses ``disagree``
   * - permit refused
     - mode off for the epoch as described above
   * - core in error
     - nothing in the node: the sequencer keeps taking shift words and
       returns zero responses

Reset
-----

``rst_ni`` is the bus-domain reset. It empties both skid buffers, the stage
registers, the word queue, the assembler and the disassembler, clears the
staged, pending and active sets, and drops every event. After reset no set is
valid, so every DATA packet is stale until a CONFIG packet is accepted and
applied. ``up_ready_o`` and ``resp_ready_o`` are low during reset and in the
first cycle after it, and ``dn_valid_o`` and ``word_valid_o`` are low until a
beat has passed. Shift words queued for the sequencer are lost, and no end
marker is sent, because the sequencer is reset in the same domain.

Assertions
----------

The node modules carry these concurrent assertions, disabled in reset:

* handshakes on the up, down, shift-word and response ports hold valid and
  data stable until the transfer;
* the word queue never overflows, and the assembler and disassembler never
  hold more bits than they can store;
* a response arrives only for an outstanding shift word;
* bit balance: the field bits of the beats in the word queue equal the bits in
  the assembler, plus those of outstanding shift words, plus those in the
  disassembler;
* no partial shift word is left behind an end marker;
* stage B's wait is bounded (16 cycles) unless the sequencer refuses a shift
  word or holds one beyond 4 cycles, or the node has no input beat;
* only node 0 changes a tag, and only the verdict of a DATA header.

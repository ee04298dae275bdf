Bus port
========

The bus port is the block's stream interface to the test bus. The ingress
takes lane transfers, assembles them into 32-bit words, frames packets by their
headers, checks them and passes each word to node 0 as a tagged beat. The
egress takes the beats that leave the last node, drops the packets that must
not leave the block, rewrites the CRC word of every DATA frame it sends and
sends each word at the width it arrived in. Both ports run on ``clk_i`` in the
bus reset domain and pass one word per cycle at 32-bit width. Packet formats,
check codes and layout rules are given in Stream and packets.

Ports
-----

.. list-table:: Ingress ports (``cpn_ingress``)
   :header-rows: 1

   * - Port
     - Direction
     - Width
     - Meaning
   * - ``clk_i``
     - in
     - 1
     - bus clock
   * - ``rst_ni``
     - in
     - 1
     - bus reset, active low, asserted asynchronously and released on a clock
       edge
   * - ``width_i``
     - in
     - 2
     - lane width from the ``WIDTH`` register (0 for 8, 1 for 16, 2 for 32)
   * - ``in_data_i``
     - in
     - 32
     - lanes of the test bus
   * - ``in_valid_i``
     - in
     - 1
     - the source offers a transfer
   * - ``in_ready_o``
     - out
     - 1
     - the ingress takes the transfer on this edge
   * - ``beat_o``
     - out
     - 32 + tag
     - word and tag toward node 0
   * - ``beat_valid_o``
     - out
     - 1
     - a beat is offered
   * - ``beat_ready_i``
     - in
     - 1
     - node 0 takes the beat
   * - ``hold_i``
     - in
     - 1
     - stops the port register and word assembly while a launched packet is
       inserted
   * - ``insert_i``
     - in
     - 32 + tag
     - launched word and tag for the framing register
   * - ``insert_valid_i``
     - in
     - 1
     - a launched beat is offered
   * - ``insert_ready_o``
     - out
     - 1
     - the framing register takes the launched beat
   * - ``between_o``
     - out
     - 1
     - the framer expects a header or is searching for SYNC
   * - ``drained_o``
     - out
     - 1
     - no beat is held between the framing register and ``beat_o``
   * - ``synced_o``
     - out
     - 1
     - the ingress is synchronized
   * - ``evt_o``
     - out
     - event set
     - one-cycle pulses ``header``, ``crc`` and ``cfg_reject``. The other
       fields are always zero.

The parameter ``NumCores`` is the number of nodes and sets the limits of the
content check.

.. list-table:: Egress ports (``cpn_egress``)
   :header-rows: 1

   * - Port
     - Direction
     - Width
     - Meaning
   * - ``clk_i``, ``rst_ni``
     - in
     - 1 each
     - as at the ingress
   * - ``beat_i``
     - in
     - 32 + tag
     - word and tag from the last node
   * - ``beat_valid_i``
     - in
     - 1
     - a beat is offered
   * - ``beat_ready_o``
     - out
     - 1
     - the egress takes the beat
   * - ``out_data_o``
     - out
     - 32
     - lanes of the test bus, upper lanes low at 8 and 16-bit width
   * - ``out_valid_o``
     - out
     - 1
     - a transfer is offered
   * - ``out_ready_i``
     - in
     - 1
     - the receiver takes the transfer on this edge

A transfer happens on a rising edge where valid and ready are both high. The
bus source may raise and lower ``in_valid_i`` freely. On the internal beat
handshakes and at the egress a sender that raised valid holds it, with the same
data, until the transfer.

Ingress
-------

Pipeline
~~~~~~~~

.. list-table:: Ingress stages
   :header-rows: 1

   * - Stage
     - Work
   * - Port register
     - holds one lane transfer
   * - Word assembly and framing
     - shifts the transfer into the word window, searches for SYNC, checks
       headers, counts the words of the packet and builds the tag
   * - CRC
     - advances the CRC-32 of the frame or CONFIG packet by one word and, on a
       CRC word, compares it. Computes each record's end bit for the content
       check.
   * - Verdict
     - compares each record with the previous one and writes ``cfg_ok`` into
       the CONFIG CRC beat
   * - Output skid buffer
     - two entries toward node 0

All stages advance together and stop together when the output skid buffer is
full. The buffer's ready is a register, so ``in_ready_o`` depends on registers
only. When nothing stalls, a word's beat is offered on ``beat_o`` four cycles
after the edge that takes the word's last transfer. The verdicts of a frame or
CONFIG packet are complete before its CRC beat leaves and travel in that beat's
tag.

Each stage holds at most one wide arithmetic or xor operation. The framing
stage holds the lane select, the header check (one xor tree per code bit over
24 bits), an 8-bit compare and the framing state. The CRC stage holds one xor
tree of at most 32 inputs per result bit. The content check adds offset and
width in the CRC stage and makes its comparisons in the verdict stage.

Word assembly and width
~~~~~~~~~~~~~~~~~~~~~~~

Every transfer is shifted into a 32-bit window, in which the oldest byte is
lowest. At 8-bit width a word is complete after four transfers and at 16-bit
width after two. The upper lanes are ignored.

The ingress keeps its own copy of the width. It copies ``width_i`` in every
cycle in which it holds no partial word, no accepted transfer waits in its port
register, and it expects a header or is searching for SYNC. A change of
``WIDTH`` during a packet therefore takes effect with the first transfer after
the packet's last word has been assembled, and a change between packets with
the next transfer that the port accepts. A transfer that the port accepted
before the change and held through a stall keeps the old width, because it may
start a packet sent at that width. The reserved code 3 is not copied.
Because the ingress cannot see at which width a transfer was sent, a source
must change its width only between packets and only after the register holds
the new value. Every beat carries the width at which its word arrived.

Synchronization
~~~~~~~~~~~~~~~

After reset and after a header error the ingress is unsynchronized and
compares the window with the SYNC code after every transfer. The window holds
the last 32 bits received, so a SYNC word is found at any byte position (at any
half-word position at 16-bit width). The SYNC word that ends the search is
forwarded as a SYNC beat with ``resync`` set, and word assembly starts with
the next transfer. Everything received before it is discarded.

While synchronized, a SYNC word in a header position is forwarded as a SYNC
beat with ``resync`` clear. A word with the SYNC value anywhere else is data.

Framing and tags
~~~~~~~~~~~~~~~~

.. list-table:: Beats produced by the ingress
   :header-rows: 1

   * - Word
     - Kind
     - Flags set
   * - SYNC
     - SYNC
     - ``eop``, ``resync`` when the SYNC ended a search
   * - DATA header
     - header
     - ``eop`` when the frame count is zero
   * - DATA payload word
     - payload
     - ``sof`` on the first word of a frame, ``eof`` on the last
   * - DATA CRC word
     - CRC
     - ``crc_ok`` when the check passed, ``eop`` after the last frame
   * - CONFIG header
     - header
     -
   * - CONFIG global word and records
     - config
     -
   * - CONFIG CRC word
     - CRC
     - ``eop``, ``crc_ok`` when the check passed, ``cfg_ok`` when the packet is
       accepted

Every beat carries its width. Beats taken from the bus have ``launched``
clear, and every beat leaves the ingress with the verdict at none. ``resync``
is clear on every beat that is not a SYNC beat, and on every launched beat.

A CONFIG packet is framed by its record count even when that count exceeds
``NumCores``, in which case it is rejected.

Checks
~~~~~~

The CRC-32 of every DATA frame and of every CONFIG packet is computed one word
per cycle and compared with the CRC word. A CONFIG packet is accepted when its
CRC matches and every rule of Stream and packets, Frame layout rules holds.
The epoch rule compares epoch bit 28 with the beat's ``launched`` flag, which
is clear for every packet taken from the bus, so a packet from the bus must
have the bit clear. Reserved fields and the mask reload bit are not checked.

Errors
~~~~~~

.. list-table:: Ingress error outcomes
   :header-rows: 1

   * - Condition
     - Stream
     - Event
   * - Header check code does not match, or the type is neither 1 nor 2
     - the header and every word up to the next SYNC are discarded
     - ``header``
   * - DATA frame CRC does not match
     - forwarded with ``crc_ok`` clear on the CRC beat
     - ``crc``
   * - CONFIG CRC does not match
     - forwarded with ``crc_ok`` and ``cfg_ok`` clear
     - ``cfg_reject``
   * - CONFIG content rule broken
     - forwarded with ``cfg_ok`` clear
     - ``cfg_reject``

Each event is one cycle long and is raised once for each occurrence. The
``header`` event is raised in the cycle after the edge that takes the last
transfer of the bad header. The ``crc`` and ``cfg_reject`` events are raised
when the CRC beat enters the last pipeline register, one cycle before that beat
is offered. A CONFIG CRC failure raises ``cfg_reject`` only.

Launched packets
~~~~~~~~~~~~~~~~

The launch unit (``cpn_launch``) builds the CONFIG packet written through the
staging registers (see Registers, Configuration staging) and merges it into the
stream at the framing register. Every launched beat has ``launched`` set and
width 32, passes the CRC and content checks like a packet from the bus, and is
dropped by the egress. Launched packets leave the stream of the bus unchanged.

A launch goes through these steps:

#. The record count is formed from the staged modes, then the CONFIG and DATA
   headers with their check codes, one cycle each.
#. The unit waits for a packet boundary. When the framer expects a header or is
   searching for SYNC, ``hold_i`` is raised, so the port register keeps its
   transfer and no word is assembled. The stages behind the framer keep moving.
#. When ``drained_o`` shows that no beat of an earlier packet is left between
   the framing register and ``beat_o``, and so every earlier beat has passed
   the tracker, the launch is decided. It is refused when the tracker holds a
   pending set, or when the launched epoch equals the tracker's active epoch.
   A refused launch inserts nothing and releases the hold.
#. An accepted launch sends the header, the global word, the records in
   ascending node order and the CRC word, one per cycle, and then the empty
   DATA header if it was asked for. The hold is released after the last word.
#. The launch completes when its CRC beat leaves on ``beat_o``, and its
   ``cfg_ok`` flag gives the accepted or rejected outcome.

The CRC word is computed as the words leave, with the same CRC step as the
ingress check, so the records and the CRC word need no extra cycle. When
nothing stalls, an accepted launch holds the stream for the drain of the
pipeline and then one cycle per launched word (at most ``NumCores`` + 4).

Tracker
~~~~~~~

The tracker is the ingress's copy of the nodes' epoch rules (see Epoch
protocol). It keeps an active epoch and a pending epoch with its frame length,
each with a valid flag, and follows every beat that leaves on ``beat_o``,
launched or not. A loss of a source is taken from the same beats as at the
nodes and makes the pending epoch invalid when its bit 3 names that source.
The tracker keeps no retired flag, because a retired active epoch refuses a
launch with that epoch just as an active one does.

.. list-table:: Tracker events
   :header-rows: 1

   * - Beat
     - Action
   * - CONFIG CRC beat with ``cfg_ok``, epoch not the active epoch (or no
       active set)
     - the packet's epoch and frame length become pending, replacing any
       earlier pending set
   * - CONFIG CRC beat with ``cfg_ok`` clear, or with ``cfg_ok`` set and the
       active epoch
     - loss of the packet's source (``launched`` set for the registers)
   * - SYNC beat with ``resync`` set
     - loss of the stream source
   * - DATA header whose epoch and frame length equal the pending set's
     - the pending epoch becomes active and the pending set invalid
   * - any other beat, including a DATA header that matches the pending epoch
       with another frame length
     - nothing changes

Because node 0 takes the beats in the same order, the tracker holds the state
that node 0 will have once the beats in between have reached it. A bus reset
clears the tracker, and the launch unit together with it.

.. list-table:: Launch unit ports (``cpn_launch``)
   :header-rows: 1

   * - Port
     - Direction
     - Width
     - Meaning
   * - ``launch_i``
     - in
     - 1
     - one-cycle request from the register file
   * - ``append_i``
     - in
     - 1
     - send the empty DATA header after the CONFIG packet
   * - ``epoch_i``, ``frame_len_i``, ``records_i``
     - in
     - 4, 9, 32 per node
     - staged values, held by the register file while the launch is
       outstanding
   * - ``done_o``
     - out
     - 1
     - one-cycle pulse when the launch is refused or judged
   * - ``accepted_o``, ``refused_o``, ``rejected_o``
     - out
     - 1 each
     - the outcome, valid with ``done_o``
   * - ``between_i``, ``drained_i``
     - in
     - 1 each
     - from the ingress
   * - ``hold_o``, ``insert_o``, ``insert_valid_o``
     - out
     - 1, 32 + tag, 1
     - to the ingress
   * - ``insert_ready_i``
     - in
     - 1
     - the ingress takes the launched beat
   * - ``beat_i``, ``beat_valid_i``, ``beat_ready_i``
     - in
     - 32 + tag, 1, 1
     - the ingress output handshake, watched by the tracker

Egress
------

.. list-table:: Egress stages
   :header-rows: 1

   * - Stage
     - Work
   * - Input skid buffer
     - two entries from the last node
   * - Filter and CRC
     - drops packets, recomputes the CRC word of each forwarded DATA frame
   * - Word skid buffer
     - two entries
   * - Lane register
     - sends the word at its width

When nothing stalls, ``out_valid_o`` rises two cycles after the edge that takes
the beat. While ``out_ready_i`` stays high, words follow each other with no
idle cycle, so one word leaves per cycle at 32-bit width.

Packet filter
~~~~~~~~~~~~~

Packet boundaries are taken from the ``eop`` flag. The first beat of a packet
decides its fate for every word of the packet. A packet is dropped when that
beat has ``launched`` set, or when it is a DATA header whose verdict is stale.
Dropped beats are taken at one per cycle even while ``out_ready_i`` is low.

CRC rewrite
~~~~~~~~~~~

For every forwarded DATA frame the egress computes the CRC-32 of the payload
words it sends, which contain the response bits written by the nodes, and sends
it in place of the frame's CRC word. Where the beat's ``crc_ok`` is clear it
sends the recomputed value inverted, so the receiver sees the frame as bad.
Headers, payload words, CONFIG packets and SYNC words leave unchanged.

Lanes
~~~~~

.. list-table:: Egress transfers per word
   :header-rows: 1

   * - Beat width
     - Transfers
     - Lanes in use
   * - 8
     - 4, bits 7:0 first
     - 7:0
   * - 16
     - 2, bits 15:0 first
     - 15:0
   * - 32
     - 1
     - 31:0

Lanes above those in use are driven low. A change of width takes effect with
the first word of the new width, at the same point of the stream as at the
ingress.

Reset
-----

Both ports are reset by the bus reset only. Resets of the APB and tile-control
domains do not reach them.

While the bus reset is asserted, ``in_ready_o``, ``beat_valid_o``,
``beat_ready_o`` and ``out_valid_o`` are low, so no transfer is taken or sent.
``in_ready_o`` and ``beat_ready_o`` stay low in the first cycle after the
release and can rise from the second. Every word inside the ports is lost,
including a word partly assembled at the ingress and a word partly sent on the
egress lanes at 8 or 16-bit width.

After the release the ingress is unsynchronized and copies ``width_i`` at once.
The source can resume anywhere, even in the middle of a word, and the ingress
discards everything up to the next SYNC word. Nothing reaches the egress before
that SYNC, so the first word sent after a bus reset is a SYNC word. A receiver
that saw a word cut off by the reset must search for SYNC in the same way as
the ingress.

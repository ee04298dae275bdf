Stream and packets
==================

The block moves one stream of 32-bit words from the ingress port, through one
network node per core in ascending node order, to the egress port. Each node
takes its core's bits out of a repeating payload frame and writes the core's
response bits back into the same positions. All other words and bits pass
through unchanged.

Lanes and width
---------------

Both ports have 32 data lanes with valid and ready. A transfer happens on a
rising edge of ``clk_i`` where valid and ready are both high. The active width
is 8, 16 or 32 lanes, set by the ``WIDTH`` register. Only the low lanes carry
data and the upper lanes are ignored at the ingress and driven low at the
egress. A 32-bit word is sent least significant byte first, so at 8-bit width
a word takes four transfers (bits 7:0, then 15:8, 23:16 and 31:24) and at
16-bit width two (bits 15:0, then 31:16).

A write to ``WIDTH`` takes effect at the ingress when it is between packets,
holds no partial word and has no accepted transfer waiting to be framed. Every internal beat carries the width it arrived in, and
the egress sends each word at the width of its beat, so the egress changes
width at the same point of the stream as the ingress.

Synchronization
---------------

The SYNC code word is ``0xF4C35A96``. Its four bytes are all different, so no
rotation of it by one, two or three bytes equals it, and its type field (bits
31:29, value 7) is no packet type.

After reset and after any header error the ingress is unsynchronized. It then
compares the last 32 bits received, in stream order, with the SYNC code after
every lane transfer, and discards everything it receives. On a match it takes
the matching bits as one word, starts word assembly at the next transfer, and
is synchronized. The matching word is forwarded as a SYNC beat tagged
``resync``, which tells every node that packets may have been lost before it.
This finds SYNC even when the source resumed in the middle of
a word, for example after a reset of the bus domain alone.

While synchronized, a SYNC word may appear wherever a packet header may. It is
forwarded to the egress as a SYNC beat and changes nothing else.

Packets
-------

Every packet is a whole number of 32-bit words and starts with a one-word
header. Bits 31:29 of a header give the type and bits 7:0 carry a check code.

.. list-table:: Packet types
   :header-rows: 1

   * - Type code
     - Packet
     - Words after the header
   * - 1
     - CONFIG
     - one global word, ``record count`` records, one CRC word
   * - 2
     - DATA
     - ``frame count`` frames, each ``frame length`` payload words and one CRC
       word

Any other type code, or a check code that does not match, is a header error.

DATA header
~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Bits
     - Field
     - Meaning
   * - 31:29
     - type
     - 2
   * - 28:25
     - epoch
     - bit 28 names the source of the layout, 0 for the stream and 1 for the
       registers
   * - 24:16
     - frame length
     - payload words per frame, less one (1 to 512 words)
   * - 15:8
     - frame count
     - frames in the packet (0 to 255). Zero is legal and carries no data.
   * - 7:0
     - check
     - header check code

CONFIG header
~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Bits
     - Field
     - Meaning
   * - 31:29
     - type
     - 1
   * - 28:25
     - epoch
     - as in DATA. A CONFIG packet from the stream must have bit 28 clear.
   * - 24:20
     - record count
     - number of records (0 to 31). Zero turns every core off.
   * - 19:8
     - reserved
     - sent as zero, ignored
   * - 7:0
     - check
     - header check code

The global word carries the frame length in bits 8:0, as payload words less
one. Bits 31:9 are reserved.

Each record is one word and gives one active core its field.

.. list-table:: CONFIG record
   :header-rows: 1

   * - Bits
     - Field
     - Meaning
   * - 31:27
     - node
     - node number, 0 to ``NumCores`` - 1
   * - 26:25
     - mode
     - 1 stream, 2 compare. 0 and 3 are illegal in a record.
   * - 24
     - mask reload
     - 1 when each pattern carries mask words
   * - 23:22
     - reserved
     - sent as zero, ignored
   * - 21:8
     - bit offset
     - first bit of the field, counted from bit 0 of the frame's first payload
       word (frame bit ``32 * w + b`` is bit ``b`` of payload word ``w``)
   * - 7:0
     - width
     - field width in bits

A core without a record is off.

Check codes
~~~~~~~~~~~

The header check code is a CRC-8 with polynomial ``x^8 + x^2 + x + 1``
(``0x07``), initial value zero and no final inversion, computed over header
bits 31:8, bit 31 first.

The CRC word of a frame or of a CONFIG packet is a CRC-32 with polynomial
``0x04C11DB7``, initial value ``0xFFFFFFFF`` and final inversion, computed over
the covered words in stream order, each word bit 31 first, with no bit
reflection. A DATA frame's CRC covers its payload words. A CONFIG packet's CRC
covers its header, global word and records.

Frame layout rules
------------------

A frame is 1 to 512 payload words. A core's field is given by its bit offset
and width. The ingress accepts a CONFIG packet only when its CRC matches and
every rule below holds.

* Epoch bit 28 is clear.
* The record count is at most ``NumCores``.
* Node numbers are below ``NumCores`` and strictly ascending.
* Every mode is stream or compare.
* A stream field is 8 to 64 bits wide and a compare field 24 to 240 bits, in
  whole shift words (multiples of 8 and 24 bits).
* Fields appear in the same order as their nodes and do not overlap. Each
  record's offset is at least the previous record's offset plus its width.
* Every field ends inside the frame (offset plus width at most 32 times the
  frame length).

A rejected CONFIG packet commits nothing anywhere and raises the configuration
error flag. The nodes treat it as a loss of its source (see Epoch protocol,
Losses).

Internal beats
--------------

Inside the block each word travels with a tag. Every stage boundary is a
two-entry skid buffer or a FIFO whose ready is a registered not-full, so no
ready path crosses more than one stage.

.. list-table:: Beat tag
   :header-rows: 1

   * - Field
     - Meaning
   * - kind
     - SYNC, header, config (global word or record), payload or CRC
   * - sof, eof
     - first and last payload word of a frame
   * - eop
     - last word of a packet (a SYNC beat, the CRC word of a CONFIG packet or
       of a DATA packet's last frame, or the header of a DATA packet with no
       frames)
   * - crc_ok
     - on CRC beats, the ingress CRC check passed
   * - cfg_ok
     - on a CONFIG packet's CRC beat, the packet was accepted
   * - resync
     - on a SYNC beat, the SYNC ended a search after reset or a header error
   * - width
     - the width the word arrived in
   * - launched
     - the packet was inserted from the registers
   * - verdict
     - on DATA headers, the epoch verdict written by node 0 (apply, active or
       stale)

Egress
------

The egress forwards every beat it receives, at the width of the beat, except
the following, which it drops whole:

* every word of a DATA packet whose header verdict is stale;
* every word of a launched packet.

It recomputes the CRC word of every forwarded DATA frame over the payload
words it sends. Where the ingress CRC check of that frame failed, it sends the
recomputed value inverted, so a receiver sees the frame as bad. CONFIG packets
and SYNC words leave unchanged. Words discarded by the ingress (header errors
and everything up to the next SYNC) never reach the egress.

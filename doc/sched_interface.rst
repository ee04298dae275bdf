Field test scheduler interface
==============================

``cpn_sched_top`` runs the network's tests on idle tiles without a tester. It
keeps a test period for every tile, picks a tile that is due and idle, reads
the tile's test program from flash over an AXI4 read port, streams the
program's stored packets into the network's ingress while it rewrites their
epochs and node numbers, and checks the tile's result through an APB master
on the network's registers. It is a block of its own. It shares only the
packet format of the stream specification (Stream and packets) with the
network and can drive any source of that format.

Every port is synchronous to ``clk_i``, and ``rst_ni`` is the one
active-low reset. It takes effect at once and is released inside the block
by a two-flop synchronizer, so the logic leaves reset on the second rising
edge of ``clk_i`` after ``rst_ni`` rises. While the logic is in reset the
block accepts no transfer on any port: ``pready_o``, ``in_ready_o`` and
``rready_o`` are low, and ``out_valid_o``, ``arvalid_o`` and ``m_psel_o`` are
low. An APB transfer that starts in the first cycle after ``rst_ni`` rises
waits until the logic has left reset and is then served. The scheduler's
reset must be asserted together with the network's bus reset, because a
reset of the scheduler alone in mid-packet leaves the network's ingress
waiting for the rest of the packet.

Parameters
----------

.. list-table::
   :header-rows: 1

   * - Parameter
     - Range
     - Default
     - Meaning
   * - ``NumTiles``
     - 1 to 24
     - 16
     - tiles served. Tile ``t`` is network node ``t``.
   * - ``AxiDataW``
     - 32 or 64
     - 64
     - width of the AXI read data

Ports
-----

.. list-table:: Clock, reset and system
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Description
   * - ``clk_i``
     - in
     - 1
     - clock, the network's bus clock
   * - ``rst_ni``
     - in
     - 1
     - reset, active low, asynchronous assertion
   * - ``irq_o``
     - out
     - 1
     - interrupt, registered OR of ``IRQ_STATUS`` and ``IRQ_EN``
   * - ``busy_o``
     - out
     - 1
     - a run is in progress (``STATUS.BUSY``). When low, the stream output is
       between packets. Words of a run whose return wait ended in error can
       still be in the network, and the next run does not count them (see
       Return checking).
   * - ``tile_idle_i``
     - in
     - ``NumTiles``
     - tile ``t`` is idle and may be tested. Asynchronous, synchronized by two
       flops.

.. list-table:: Register port (APB3 slave)
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Description
   * - ``psel_i``, ``penable_i``, ``pwrite_i``
     - in
     - 1
     - APB control
   * - ``paddr_i``
     - in
     - 12
     - byte address
   * - ``pwdata_i``, ``prdata_o``
     - in, out
     - 32
     - write and read data
   * - ``pready_o``, ``pslverr_o``
     - out
     - 1
     - ready and error

.. list-table:: Flash read port (AXI4 read address and read data channels)
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Description
   * - ``araddr_o``
     - out
     - 32
     - burst byte address, aligned to ``AxiDataW`` / 8
   * - ``arlen_o``
     - out
     - 8
     - beats less one, at most 15
   * - ``arsize_o``
     - out
     - 3
     - 2 for 32-bit data, 3 for 64-bit data
   * - ``arburst_o``
     - out
     - 2
     - always 1 (INCR)
   * - ``arvalid_o``, ``arready_i``
     - out, in
     - 1
     - address handshake
   * - ``rdata_i``
     - in
     - ``AxiDataW``
     - read data. A 64-bit beat holds the word at the lower address in bits
       31:0.
   * - ``rresp_i``
     - in
     - 2
     - response (0 OKAY, 1 EXOKAY, 2 SLVERR, 3 DECERR)
   * - ``rlast_i``, ``rvalid_i``, ``rready_o``
     - in, in, out
     - 1
     - read data handshake

The read port uses one transaction ID, so it has no ID signals and the slave
returns bursts in order. ``arprot``, ``arcache``, ``arlock`` and ``arqos`` are
left to the interconnect.

.. list-table:: Stream ports
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Description
   * - ``out_data_o``, ``out_valid_o``, ``out_ready_i``
     - out, out, in
     - 32, 1, 1
     - stream to the network's ingress, one 32-bit word per transfer
   * - ``in_data_i``, ``in_valid_i``, ``in_ready_o``
     - in, in, out
     - 32, 1, 1
     - stream from the network's egress. ``in_ready_o`` is high whenever the
       block is out of reset.

Once ``out_valid_o`` is high it stays high with ``out_data_o`` stable until
``out_ready_i`` takes the word. The network must run its stream at 32-bit
width while the scheduler drives it.

.. list-table:: Network register port (APB3 master)
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Description
   * - ``m_psel_o``, ``m_penable_o``, ``m_pwrite_o``
     - out
     - 1
     - APB control
   * - ``m_paddr_o``
     - out
     - 16
     - byte address
   * - ``m_pwdata_o``, ``m_prdata_i``
     - out, in
     - 32
     - write and read data
   * - ``m_pready_i``, ``m_pslverr_i``
     - in
     - 1
     - ready and error

The master makes one access at a time: a setup cycle, then access cycles
until ``m_pready_i``. ``m_psel_o`` falls for at least one cycle between two
accesses. When an access has waited ``APB_TIMEOUT`` cycles in its access
phase, the master drops ``m_psel_o`` and ``m_penable_o`` and reports a
timeout (see Errors). The network's APB port may then be hung, so the
scheduler stops (``STATUS.STOPPED``).

Test programs
-------------

A tile's program sits in flash at the byte address in its ``PROG`` register
and is a list of commands read in address order. A command is one to three
32-bit words. Bits 31:28 of the first word give the opcode. Reserved bits are
ignored.

.. list-table:: Commands
   :header-rows: 1

   * - Opcode
     - Command
     - First word
     - Further words
   * - 0
     - ``END``
     - none
     - none
   * - 1
     - ``STREAM``
     - bit 27 ``RETARGET``, bits 19:0 ``LENGTH`` in words
     - flash byte address of the image (bits 1:0 zero)
   * - 2
     - ``WRITE``
     - bit 27 ``RELATIVE``, bits 15:0 ``ADDR``
     - value
   * - 3
     - ``CHECK``
     - bit 27 ``RELATIVE``, bit 26 ``NOT_RUN``, bits 15:0 ``ADDR``
     - mask, then expected value
   * - 4
     - ``POLL``
     - as ``CHECK``
     - mask, then expected value
   * - 5
     - ``WAIT``
     - bits 23:0 ``TICKS``
     - none

Any other opcode, and a ``STREAM`` address with bits 1:0 not zero, is a format
error. Commands are numbered from 0 in the order they are executed. A program
holds at most 4,095 commands: fetching command 4,095 is a format error.

``END``
  ends the run with PASS.

``STREAM``
  sends ``LENGTH`` words read from flash through the rewriter (see Stream
  rewriting), then waits until the return checker has seen exactly the
  packets sent since the command began (see Return checking). ``LENGTH`` zero
  sends nothing and waits for nothing. An image must end at a packet
  boundary.

``WRITE``
  makes one APB write of the value to ``ADDR``.

``CHECK``
  makes one APB read of ``ADDR``. When ``(read & mask) != (expected & mask)``
  the run ends with the verdict NOT RUN if ``NOT_RUN`` is set and FAIL
  otherwise, and the value read is logged.

``POLL``
  reads ``ADDR`` until ``(read & mask) == (expected & mask)``. Each read starts
  after the answer to the previous one. A read that mismatches ends the run
  when its answer comes ``POLL_TIMEOUT`` or more cycles after the setup cycle
  of the command's first read. The answer is the access cycle with
  ``m_pready_i`` high. The run then ends with the command's verdict as for
  ``CHECK``, and the last value read is logged. At least one read is made.

``WAIT``
  waits ``TICKS`` prescaler ticks (see Scheduling). ``TICKS`` zero does not
  wait.

With ``RELATIVE`` set, the APB address is ``ADDR`` plus the run's tile number
times ``TILE_STRIDE``, modulo 2\ :sup:`16`. The product is formed at the start
of the run.

Run sequence
------------

A run tests exactly one tile. It goes through these steps:

#. Run start. The register values that a run uses (``PROG`` of the tile,
   ``TILE_STRIDE``, ``EPOCH_ADDR``, ``RETURN_TIMEOUT``, ``POLL_TIMEOUT`` and
   ``APB_TIMEOUT``) are taken, and the run number advances. An APB read of
   ``EPOCH_ADDR`` (never relative) gives the network's epochs.
#. Reset sequence. The block sends a SYNC word, a CONFIG packet with no
   records and the next stream epoch, and a DATA packet with no frames in
   that epoch, then waits for these three packets to return as for a
   ``STREAM`` command.
#. Program. Commands are fetched and executed in order until ``END``, a
   mismatch verdict or an error.
#. Result. The tile's result is written, the counters, the log and the
   interrupt status follow (see Results).

A run that ends in error goes through the error sequence before its result
(see Errors). Every register write during a run takes effect at the next
run, except ``PRESCALE`` and ``GRACE``, which act at the next tick, and the
register bits that clear flags.

The run number is 16 bits wide. It is 1 for the first run after reset and
advances by one at each run start, from 65,535 back to 1, so it is never
zero. The reset sequence is, word for word, with ``E`` the epoch, ``R`` the
run number and check codes as in the stream specification:

.. list-table:: Reset sequence
   :header-rows: 1

   * - Word
     - Value
   * - SYNC
     - ``0xF4C35A96``
   * - CONFIG header
     - type 1, epoch ``E``, record count 0
   * - global word
     - ``R`` in bits 31:16, zero elsewhere (a frame length field of 0)
   * - CONFIG CRC
     - CRC-32 over the header and the global word
   * - DATA header
     - type 2, epoch ``E``, frame length field 0, frame count 0

Stream rewriting
----------------

The stored images hold SYNC words and CONFIG and DATA packets of the stream
specification. The rewriter sends every payload word unchanged and changes
only headers, records and the CONFIG CRC. It takes and sends at most one
word per cycle.

Epochs
~~~~~~

The stream epochs of a run are the four-bit epochs with bit 3 (the source
bit) clear. At run start the next epoch is one after the last epoch that the
block allocated, modulo 8, because words of the run before, and its CONFIG
packets, can still be ahead of the run's own in the network. For the first
run after reset it is ``(A + 1) mod 8``, where ``A`` is bits 2:0 of the
``EPOCH`` value read, so words still in the network from before a reset of
the scheduler can meet the epochs of the runs after it. The run's skip set
holds ``A`` when bit
4 (active valid) is set and bit 3 is clear, and bits 10:8 when bit 12
(pending valid) is set and bit 11 is clear. Each epoch is allocated as the
next epoch, advanced past any value in the skip set, and the next epoch is
then the allocated one plus 1, modulo 8. The reset sequence, every stored
CONFIG whose header is sent and the error sequence each allocate one epoch.
When the ``EPOCH`` read fails, the error sequence takes its epoch as if the
value read were zero.

The rewriter keeps a map of two entries from stored to allocated epoch. It
is empty at run start. Every stored CONFIG enters its stored epoch and its
allocated epoch, replacing the older entry. A DATA header's epoch is looked
up in the map, newest entry first, and replaced by the allocated epoch. The
reset and error sequences do not enter the map.

Checks and rewriting
~~~~~~~~~~~~~~~~~~~~

A header word is checked in this order:

#. The SYNC word is sent unchanged.
#. A stored check code that does not match bits 31:8 is a flash data error.
#. A type other than CONFIG or DATA is a format error.
#. A CONFIG header with bit 28 set or a record count above 1 is a format
   error.
#. A DATA header whose epoch is not in the map is a format error.

A header that fails one of these is not sent. Otherwise the epoch is
replaced, the check code is recomputed, and the header is sent. Reserved
header bits are sent as stored.

The CONFIG global word is sent unchanged. A stored global word whose bits
31:16 are not zero is a format error, and the word is not sent, because these
bits carry the run number of the reset sequence. With the command's ``RETARGET``
flag a record's node field (bits 31:27) is replaced by the run's tile
number. Without it, a record whose node field is not the run's tile is a
format error, and the record is not sent. The rewriter computes the CRC of
the stored header, global word and records and compares it with the stored
CRC word. It sends the CRC recomputed over the words it sent, inverted when
the stored CRC did not match, so the network rejects the packet. The run then
ends with a flash data error after that word.

DATA payload words are sent unchanged. The stored frame CRC word is checked
against the CRC of the stored payload words and sent unchanged in either
case. A mismatch ends the run with a flash data error after that word, so
the network flags the frame itself. A stored CRC that fails is never sent as
a good one.

Filler
~~~~~~

When a run ends in error while a packet is open (its header was sent and its
last word was not), the rewriter completes the packet before anything else.
Every remaining word is a zero word, and every remaining CRC word is the
bitwise inverse of the CRC computed over the words of its frame (or of the
CONFIG packet) as they were sent. This also holds for the word at which the
error was found, when that word was not sent. The remaining frames of a DATA
packet are sent in full. An image that ends inside a packet is a format
error and its packet is completed the same way.

Return checking
---------------

The network returns the words it takes in the same order. It adds none, but
it drops a stale DATA packet and every word after a header error up to the
next SYNC word, so words of an earlier run whose wait ended in error can
still come back during a later run. A run's returned stream therefore starts
at its marker: a SYNC word followed at once by a CONFIG header with a record
count of 0 and a global word whose bits 31:16 hold the run's number. Only
the reset sequences of the run itself send such a packet, so every word that
returns before the marker belongs to an earlier run. Such words restart the
timer below and are otherwise ignored. They are neither checked nor counted.
Words of an earlier run are taken for the marker only when that run started
65,535 runs before or before a reset of the scheduler, or when three of its
words in a row outside its reset sequences (payload or frame CRC words, which
the network recomputes) equal the marker.

As in the network's own SYNC search, every SYNC word before the marker that
does not complete a marker starts a new one, also when it follows another
SYNC word or stands in the place of a global word. A CONFIG header whose
check code fails is not a marker header. The marker is complete at its global
word, so a marker whose CONFIG CRC fails is still the marker, and the bad CRC
is a return fault of the run. The marker's own words count as returned after
the marker in the outcome table below.

The return checker is always ready. From the marker on, it frames the
network's egress stream from its headers, checks every header check code,
every CONFIG CRC and every DATA frame CRC, and counts the returned SYNC
words, CONFIG packets and DATA packets. The marker's own SYNC word and CONFIG
packet are the first it counts. The rewriter counts the packets it sends the
same way, as each packet's first word leaves. After a bad check code or an
unknown type the checker discards words until the next SYNC word.

A ``STREAM`` command and the reset sequence end their wait as follows:

.. list-table:: Return outcome
   :header-rows: 1

   * - Condition
     - Outcome
   * - a bad check code, a bad CRC or a framing error was seen since the
       command began and after the marker
     - error ``RETURN_CRC``, when the wait begins, or at once when the fault
       is seen during the wait
   * - more packets of one kind returned than sent since the run began
     - error ``RETURN_EXTRA``, when the wait begins, or at once during the
       wait
   * - every count equal
     - the wait ends and the run goes on
   * - the timer runs out (see below), and a word returned since the command
       began and after the marker
     - error ``RETURN_MISSING``
   * - the same, with no such word
     - error ``RETURN_TIMEOUT``

A wait ends on equal counts only once the last returned packet has been
checked to its end. The timer watches ``in_valid_i`` from the cycle after the
last word of the command leaves (``out_valid_o`` and ``out_ready_i`` high). It
runs out when ``in_valid_i`` is low in the first ``RETURN_TIMEOUT + 2`` of
these cycles, or in the ``RETURN_TIMEOUT + 1`` cycles that follow one in which
it is high. With a ``RETURN_TIMEOUT`` of 1 or more, a wait whose last returned
packet makes the counts equal ends on them even when no word follows. With 0
the timer runs out first, so the wait fails. The egress stream is not compared
bit for bit, because response bits can carry unknown values.

Scheduling
----------

A prescaler counts ``PRESCALE + 1`` cycles for each tick. ``WAIT`` counts
ticks at all times. Tile countdowns and grace counts advance on ticks only
while ``CTRL.ENABLE`` is set.

Each tile whose ``TILE_CTRL.ENABLE`` is set has a countdown. Setting
``ENABLE`` loads it with ``PERIOD`` and clears the due flag. On a tick, a tile
whose countdown is zero becomes due, and otherwise its countdown is
decremented. A due tile counts the ticks for which it stays due. On the tick
at which that count exceeds ``GRACE`` the tile becomes overdue: its
``OVERDUE`` bit is set, ``OVERDUE_CNT`` counts once and ``IRQ_STATUS.OVERDUE``
is set. A tile becomes overdue at most once per due interval and stays
eligible. Clearing ``ENABLE`` clears the due flag and the grace count.

A write of 1 to a bit of ``RUN_NOW`` makes that tile's run-now request
pending, whatever its ``ENABLE`` and ``CTRL.ENABLE``.

A tile is eligible when it is synchronized idle, not held off, and either
has a run-now request pending, or is due while ``CTRL.ENABLE`` is set. One
run is picked at a time, when no run is in progress and the scheduler is not
stopped. Tiles with a run-now request pending are picked before due tiles.
Among the tiles of one class the first eligible tile after the last tile
picked, in ascending order with wrap-around, is picked. After reset the last
tile picked counts as ``NumTiles - 1``.

Picking a tile clears its run-now request and its due flag, stops its grace
count, and reloads its countdown with ``PERIOD`` when its ``ENABLE`` is set,
so the next interval runs from the start of this run whatever its verdict or
length. A tile therefore does not become overdue during its own run unless
the run lasts longer than ``PERIOD + GRACE + 2`` ticks.

A run that ends with ERROR holds its tile off until software clears the
tile's ``HOLD`` bit, so a broken image does not loop. Clearing ``CTRL.ENABLE``
lets the current run finish. An APB timeout sets ``STATUS.STOPPED``, and no
run is picked until software clears it.

Results
-------

.. list-table:: Results
   :header-rows: 1

   * - Code
     - Result
     - Meaning
   * - 0
     - NONE
     - the tile has not been run since reset
   * - 1
     - PASS
     - the program reached ``END``
   * - 2
     - FAIL
     - a ``CHECK`` or ``POLL`` with the FAIL verdict mismatched
   * - 3
     - NOT RUN
     - a ``CHECK`` or ``POLL`` with the NOT RUN verdict mismatched
   * - 4
     - ERROR
     - the run ended in error

At the end of a run the tile's ``RESULT`` takes the result and error code,
``RUN_CNT`` and the counter of the result count once, and every result but
PASS writes a log entry and sets its bit of ``IRQ_STATUS`` (FAIL, NOT_RUN or
ERROR).

The log holds the first four entries after reset or a log clear, and
``LOG_COUNT`` counts every entry. An entry gives the tile, the result, the
error code, the command index and a value:

.. list-table:: Log value
   :header-rows: 1

   * - Result or error
     - Value
   * - FAIL, NOT RUN
     - the value read by the mismatching ``CHECK`` or the last read of the
       ``POLL``
   * - ``FLASH_DATA``, ``AXI_SLVERR``, ``AXI_DECERR``
     - the flash byte address of the word at which the error was found
   * - ``FORMAT``
     - the flash byte address of the failing word, or of the word after the
       image for an image that ends inside a packet
   * - ``APB``, ``APB_TIMEOUT``
     - the APB address of the access
   * - return errors, ``ABORT``
     - zero

The command index is that of the command that ended the run, and ``0xFFF``
when the run ended in its run start or reset sequence.

Errors
------

.. list-table:: Error codes
   :header-rows: 1

   * - Code
     - Name
     - Cause
   * - 1
     - ``FLASH_DATA``
     - a stored header check code, CONFIG CRC or DATA frame CRC did not match
   * - 2
     - ``AXI_SLVERR``
     - a word of a command or an image came with SLVERR
   * - 3
     - ``AXI_DECERR``
     - a word of a command or an image came with DECERR
   * - 4
     - ``FORMAT``
     - a bad opcode or image address, a packet rule of the rewriter, an image
       that ends inside a packet, or too many commands
   * - 5
     - ``RETURN_MISSING``
     - fewer packets returned than sent
   * - 6
     - ``RETURN_EXTRA``
     - more packets returned than sent
   * - 7
     - ``RETURN_CRC``
     - a bad check code, CRC or framing in the returned stream
   * - 8
     - ``RETURN_TIMEOUT``
     - nothing returned
   * - 9
     - ``APB``
     - an APB access of the run ended with ``m_pslverr_i``
   * - 10
     - ``APB_TIMEOUT``
     - an APB access of the run timed out. The scheduler stops.
   * - 11
     - ``ABORT``
     - software wrote ``CTRL.ABORT`` during the run

An AXI error is taken only for a word that the run uses. A run that ends in
error goes through the error sequence:

#. The packet that is open is completed with filler (see Stream rewriting).
#. The DMA discards the data of every burst still outstanding.
#. The reset sequence is sent, SYNC first, with a newly allocated epoch, so
   the tile is released even when the network's ingress is searching for a
   SYNC after a header error.
#. The block waits until the return checker has seen as many packets of each
   kind as were sent since the run began, or until its timer runs out as in
   Return checking. Return faults are ignored in this wait. The reset
   sequence of this step carries the same run number, so when the run's first
   marker was lost, its marker starts the count.

The result is then written with the first error of the run.

An abort takes effect at once in a ``WAIT`` or ``POLL``, and at once during a
command fetch, with the index of the command being fetched. While a ``STREAM``
sends its image, it takes effect at the next image word that the rewriter would
take from the read DMA. The rewriter takes its last image word no later than
the cycle after the abort write's answer (the access cycle with ``pready_o``
high), and the words it has already taken, at most 7, still leave before the
filler that completes the open packet. Otherwise an abort takes effect at the
end of the current APB access, reset sequence or return wait. An abort while no
run is in progress or during the error sequence is ignored.

Registers
---------

The register port is an APB3 slave with addresses of 12 bits. Every register
is 32 bits wide, and accesses are whole words. Every access takes one wait
state: ``pready_o`` is high in the second cycle of the access phase. An
access that meets the end of a reset (it starts in the first two cycles
after ``rst_ni`` rises) is answered once the logic has left reset and can
take more cycles. An
unmapped address (any address not listed below, an unaligned address, and a
tile window at or above ``NumTiles``) ends with ``pslverr_o`` and is not
performed. Read data is zero on writes and errors. Writes to read-only
registers are ignored without error. Reserved bits read as zero.

.. list-table:: Register map
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Reset
   * - ``0x000``
     - ``ID``
     - RO
     - ``0xC0E601nn`` (``nn`` is ``NumTiles``)
   * - ``0x004``
     - ``CTRL``
     - RW, bits 3:1 W
     - ``0x00000000``
   * - ``0x008``
     - ``STATUS``
     - RO, bit 1 W1C
     - ``0x00000000``
   * - ``0x00C``
     - ``IRQ_STATUS``
     - W1C
     - ``0x00000000``
   * - ``0x010``
     - ``IRQ_EN``
     - RW
     - ``0x00000000``
   * - ``0x014``
     - ``PRESCALE``
     - RW
     - ``0x0000018F``
   * - ``0x018``
     - ``GRACE``
     - RW
     - ``0x00000010``
   * - ``0x01C``
     - ``TILE_STRIDE``
     - RW
     - ``0x00000100``
   * - ``0x020``
     - ``EPOCH_ADDR``
     - RW
     - ``0x0000001C``
   * - ``0x024``
     - ``RETURN_TIMEOUT``
     - RW
     - ``0x00010000``
   * - ``0x028``
     - ``POLL_TIMEOUT``
     - RW
     - ``0x00100000``
   * - ``0x02C``
     - ``APB_TIMEOUT``
     - RW
     - ``0x00000400``
   * - ``0x030``
     - ``RUN_NOW``
     - W1S
     - ``0x00000000``
   * - ``0x034``
     - ``HOLD``
     - W1C
     - ``0x00000000``
   * - ``0x038``
     - ``OVERDUE``
     - W1C
     - ``0x00000000``
   * - ``0x03C``
     - ``DUE``
     - RO
     - ``0x00000000``
   * - ``0x040``
     - ``RUN_CNT``
     - RO
     - ``0x00000000``
   * - ``0x044``
     - ``PASS_CNT``
     - RO
     - ``0x00000000``
   * - ``0x048``
     - ``FAIL_CNT``
     - RO
     - ``0x00000000``
   * - ``0x04C``
     - ``NOT_RUN_CNT``
     - RO
     - ``0x00000000``
   * - ``0x050``
     - ``ERROR_CNT``
     - RO
     - ``0x00000000``
   * - ``0x054``
     - ``OVERDUE_CNT``
     - RO
     - ``0x00000000``
   * - ``0x058``
     - ``LOG_COUNT``
     - RO
     - ``0x00000000``
   * - ``0x060 + 8 * n``
     - ``LOG_A(n)``, ``n`` 0 to 3
     - RO
     - ``0x00000000``
   * - ``0x064 + 8 * n``
     - ``LOG_B(n)``
     - RO
     - ``0x00000000``
   * - ``0x100 + 0x10 * t``
     - ``PROG(t)``
     - RW
     - ``0x00000000``
   * - ``0x104 + 0x10 * t``
     - ``PERIOD(t)``
     - RW
     - ``0x00000000``
   * - ``0x108 + 0x10 * t``
     - ``TILE_CTRL(t)``
     - RW
     - ``0x00000000``
   * - ``0x10C + 0x10 * t``
     - ``RESULT(t)``
     - RO
     - ``0x00000000``

.. list-table:: ``CTRL``
   :header-rows: 1

   * - Bits
     - Field
     - Meaning
   * - 0
     - ``ENABLE``
     - periodic runs enabled
   * - 1
     - ``ABORT``
     - writing 1 ends the current run with error ``ABORT``. Reads as 0.
   * - 2
     - ``COUNTER_CLEAR``
     - writing 1 clears the six counters. Reads as 0.
   * - 3
     - ``LOG_CLEAR``
     - writing 1 empties the log and clears ``LOG_COUNT``. Reads as 0.

.. list-table:: ``STATUS``
   :header-rows: 1

   * - Bits
     - Field
     - Meaning
   * - 0
     - ``BUSY``
     - a run is in progress
   * - 1
     - ``STOPPED``
     - an APB timeout stopped the scheduler. Write 1 to clear.
   * - 3:2
     - ``PHASE``
     - 0 idle, 1 run start and reset sequence, 2 program, 3 error sequence
   * - 12:8
     - ``TILE``
     - tile of the current run, or of the last run when idle (0 after reset)

.. list-table:: ``IRQ_STATUS`` and ``IRQ_EN``
   :header-rows: 1

   * - Bits
     - Field
     - Set by
   * - 0
     - ``FAIL``
     - a run ended with FAIL
   * - 1
     - ``NOT_RUN``
     - a run ended with NOT RUN
   * - 2
     - ``ERROR``
     - a run ended with ERROR
   * - 3
     - ``OVERDUE``
     - a tile became overdue

``irq_o`` rises one cycle after an enabled bit is set and falls one cycle
after the last enabled bit is cleared or disabled.

.. list-table:: Timing registers
   :header-rows: 1

   * - Register
     - Bits
     - Meaning
   * - ``PRESCALE``
     - 15:0
     - cycles per tick, less one
   * - ``GRACE``
     - 15:0
     - ticks a tile may stay due before it is overdue
   * - ``TILE_STRIDE``
     - 15:0
     - address step between the tiles' register windows of the network
   * - ``EPOCH_ADDR``
     - 15:0
     - APB address of the network's ``EPOCH`` register
   * - ``RETURN_TIMEOUT``
     - 23:0
     - limit of the return wait's timer (see Return checking)
   * - ``POLL_TIMEOUT``
     - 23:0
     - cycles a ``POLL`` may take
   * - ``APB_TIMEOUT``
     - 15:0
     - access cycles an APB access may wait for ``m_pready_i`` (0 acts as 1)

.. list-table:: Tile masks
   :header-rows: 1

   * - Register
     - Bits
     - Meaning
   * - ``RUN_NOW``
     - ``NumTiles`` - 1:0
     - writing 1 requests a run of the tile. Reads the pending requests.
   * - ``HOLD``
     - ``NumTiles`` - 1:0
     - the tile is held off after an error. Write 1 to clear.
   * - ``OVERDUE``
     - ``NumTiles`` - 1:0
     - the tile became overdue. Write 1 to clear.
   * - ``DUE``
     - ``NumTiles`` - 1:0
     - the tile is due

Bits at and above ``NumTiles`` read as zero and are ignored on writes.

.. list-table:: Counters
   :header-rows: 1

   * - Register
     - Bits
     - Counts
   * - ``RUN_CNT``
     - 15:0
     - runs ended
   * - ``PASS_CNT``, ``FAIL_CNT``, ``NOT_RUN_CNT``, ``ERROR_CNT``
     - 15:0
     - runs ended with that result
   * - ``OVERDUE_CNT``
     - 15:0
     - overdue events
   * - ``LOG_COUNT``
     - 15:0
     - log entries, including those not kept
   * -
     - 18:16
     - entries kept, 0 to 4

Every counter saturates at ``0xFFFF``.

.. list-table:: ``LOG_A(n)`` and ``LOG_B(n)``
   :header-rows: 1

   * - Register
     - Bits
     - Field
   * - ``LOG_A(n)``
     - 4:0
     - tile
   * -
     - 10:8
     - result
   * -
     - 15:12
     - error code
   * -
     - 27:16
     - command index
   * - ``LOG_B(n)``
     - 31:0
     - value

An entry that is not filled reads zero.

.. list-table:: Tile registers
   :header-rows: 1

   * - Register
     - Bits
     - Meaning
   * - ``PROG(t)``
     - 31:2
     - flash byte address of the program. Bits 1:0 read as zero.
   * - ``PERIOD(t)``
     - 23:0
     - test period in ticks
   * - ``TILE_CTRL(t)``
     - 0
     - ``ENABLE``, periodic runs of the tile
   * - ``RESULT(t)``
     - 2:0
     - result of the last run
   * -
     - 7:4
     - error code of the last run

Where requests meet
-------------------

.. list-table:: Outcomes
   :header-rows: 1

   * - Requests
     - Outcome
   * - a run-now request and a due tile in the same cycle
     - the run-now tile is picked first
   * - a run-now request for a tile that is held off or not idle
     - the request stays pending until the tile is eligible
   * - a run-now write for a tile whose request is pending or whose run is in
       progress
     - the request is pending (once) and served after the run
   * - ``ABORT`` during the error sequence or while idle
     - ignored
   * - ``ABORT`` and the run's own end in the same cycle
     - the run ends with its own result
   * - a register write during a run
     - the run keeps the values it took at its start
   * - a clearing write (``HOLD``, ``OVERDUE``, ``STOPPED``, ``IRQ_STATUS``)
       and the event that sets the bit in the same cycle
     - the bit stays set
   * - ``COUNTER_CLEAR`` or ``LOG_CLEAR`` and a counted event in the same cycle
     - the event is counted or logged after the clear
   * - ``ENABLE`` cleared during a run
     - the run finishes. No due tile is picked after it, run-now requests
       still are.
   * - the tile's idle input falls during its run
     - the run goes on. The network refuses or ends the tile's test, which
       the program's checks report.

Integration rules
-----------------

* The scheduler's stream ports are 32 bits wide, so the network's width must
  be 32 bits whenever the scheduler drives it. A program may set it with
  ``WRITE``, but the reset sequence of its run goes first.
* The stream ports reach the network through the chip's tester
  multiplexer. Software switches it only while ``STATUS.BUSY`` is low and no
  tester stream is in flight. A run that ended with ERROR can leave its words
  in the network, so after such a run software switches the multiplexer only
  after a reset of the network's bus domain.
* While the scheduler is enabled, software does not reconfigure the
  network's stream layout.
* A program waits for the tile controller's restore to finish (the network's
  ``CORE_STATUS`` phase field reads idle) before it checks the restore
  result.

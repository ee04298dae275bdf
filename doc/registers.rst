Registers
=========

The register file sits in the bus clock domain (``clk_i``, ``rst_ni``). Two
ports reach it: the APB port, through its own clock crossing from ``pclk_i``,
and the TAP port. Every register is 32 bits wide and is addressed by a byte
address of 13 bits (``paddr_i[12:0]``). Accesses are whole words, so address
bits 1:0 must be zero.

Register map
------------

The global registers start at ``0x000``. Each core ``c`` (0 to ``NumCores`` - 1)
has a window of ``0x100`` bytes at ``0x400 + 0x100 * c``. The configuration
staging group sits at ``0x100``. In the table below, ``n`` numbers the
diagnosis entries (0 to 3) and ``k`` the LBIST mask words (0 to 7).

.. list-table:: Register map
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Reset
   * - ``0x000``
     - ``ID``
     - RO
     - ``0xC0E501nn`` (``nn`` is ``NumCores``)
   * - ``0x004``
     - ``CTRL``
     - RW
     - ``0x00000000``
   * - ``0x008``
     - ``WIDTH``
     - RW
     - ``0x00000002``
   * - ``0x00C``
     - ``ERR``
     - W1C, bits 9:7, 12 and 13 RO
     - ``0x00000000``
   * - ``0x010``
     - ``IRQ_EN``
     - RW
     - ``0x00000000``
   * - ``0x014``
     - ``STALE_CNT``
     - RO
     - ``0x00000000``
   * - ``0x018``
     - ``CRC_CNT``
     - RO
     - ``0x00000000``
   * - ``0x01C``
     - ``EPOCH``
     - RO
     - ``0x00000000``
   * - ``0x020``
     - ``TIMEOUT_SCALE``
     - RW
     - ``TimeoutScale`` (``0x00000000``)
   * - ``0x024``
     - ``DRAIN_TIMEOUT``
     - RW, count 2 or more
     - ``DrainTimeout`` (``0x00001000``)
   * - ``0x028``
     - ``ISO_TIMEOUT``
     - RW, count 2 or more
     - ``IsoTimeout`` (``0x00000400``)
   * - ``0x02C``
     - ``RESET_TIMEOUT``
     - RW, count 2 or more
     - ``ResetTimeout`` (``0x00000400``)
   * - ``0x030``
     - ``OCC_TIMEOUT``
     - RW, count 2 or more
     - ``OccTimeout`` (``0x00000100``)
   * - ``0x100``
     - ``STAGE_EPOCH``
     - RW
     - ``0x00000000``
   * - ``0x104``
     - ``STAGE_FRAME``
     - RW
     - ``0x00000000``
   * - ``0x108``
     - ``LAUNCH``
     - W
     - ``0x00000000``
   * - ``0x10C``
     - ``LAUNCH_STATUS``
     - RO
     - ``0x00000000``
   * - ``0x140 + 4 * c``
     - ``STAGE_RECORD(c)``
     - RW
     - node field ``c``, other bits zero
   * - ``0x400 + 0x100 * c``
     - ``CORE_STATUS(c)``
     - mixed
     - ``0x00000000`` once the tile controller is idle
   * - ``0x404 + 0x100 * c``
     - ``CORE_SETTLE(c)``
     - RW
     - ``0x00000002``
   * - ``0x408 + 0x100 * c``
     - ``LBIST_CTRL(c)``
     - W
     - ``0x00000000``
   * - ``0x40C + 0x100 * c``
     - ``LBIST_PATTERNS(c)``
     - RW, idle core only
     - ``0x00000000``
   * - ``0x410 + 0x100 * c``
     - ``LBIST_SEED_LO(c)``
     - RW, idle core only
     - ``0x00000000``
   * - ``0x414 + 0x100 * c``
     - ``LBIST_SEED_HI(c)``
     - RW, idle core only
     - ``0x00000000``
   * - ``0x418 + 0x100 * c``
     - ``LBIST_EXPECTED_LO(c)``
     - RW, idle core only
     - ``0x00000000``
   * - ``0x41C + 0x100 * c``
     - ``LBIST_EXPECTED_HI(c)``
     - RW, idle core only
     - ``0x00000000``
   * - ``0x420 + 0x100 * c``
     - ``LBIST_SIGNATURE_LO(c)``
     - RO
     - ``0x00000000``
   * - ``0x424 + 0x100 * c``
     - ``LBIST_SIGNATURE_HI(c)``
     - RO
     - ``0x00000000``
   * - ``0x428 + 0x100 * c``
     - ``DIAG_CTRL(c)``
     - W
     - ``0x00000000``
   * - ``0x42C + 0x100 * c``
     - ``DIAG_COUNT(c)``
     - RO
     - ``0x00000000``
   * - ``0x430 + 0x100 * c + 8 * n``
     - ``DIAG_ENTRY_A(c, n)``
     - RO
     - ``0x00000000``
   * - ``0x434 + 0x100 * c + 8 * n``
     - ``DIAG_ENTRY_B(c, n)``
     - RO
     - ``0x00000000``
   * - ``0x460 + 0x100 * c + 4 * k``
     - ``LBIST_MASK(c, k)``
     - RW, idle core only
     - ``0xFFFFFFFF``

Every other address is unmapped. This includes unaligned addresses, the global
offsets ``0x034`` to ``0x0FC``, ``0x110`` to ``0x13C`` and ``0x140 + 4 *
NumCores`` to ``0x3FC``, the offsets ``0x50`` to
``0x5C`` and ``0x80`` to ``0xFC`` of a core window, and every window with ``c``
equal to or above ``NumCores``. Reserved bits read as zero and writes to them are
ignored. A write to a read-only register is ignored and completes without an
error. The reset values of the timeout registers are parameters of
``cpn_top`` (see Interface, Parameters), and the values in parentheses are
their defaults.

Global registers
----------------

.. list-table:: ``ID``
   :header-rows: 1

   * - Bits
     - Field
     - Meaning
   * - 31:16
     - ``CODE``
     - ``0xC0E5``
   * - 15:8
     - ``VERSION``
     - ``0x01``
   * - 7:0
     - ``CORES``
     - ``NumCores``

.. list-table:: ``CTRL``
   :header-rows: 1

   * - Bits
     - Field
     - Meaning
   * - 0
     - ``COUNTER_CLEAR``
     - writing 1 clears ``STALE_CNT`` and ``CRC_CNT``. Reads as 0.

.. list-table:: ``WIDTH``
   :header-rows: 1

   * - Bits
     - Field
     - Meaning
   * - 1:0
     - ``LANES``
     - active stream width: 0 for 8 lanes, 1 for 16 lanes, 2 for 32 lanes.
       Writing 3 is refused with an error and leaves the register unchanged.

The ingress applies a new width between packets, as the stream specification
describes.

.. list-table:: ``ERR``
   :header-rows: 1

   * - Bits
     - Field
     - Set by
   * - 0
     - ``HEADER``
     - header check failure or unknown packet type
   * - 1
     - ``CRC``
     - DATA frame CRC failure at the ingress
   * - 2
     - ``CFG_REJECT``
     - CONFIG packet rejected by the ingress
   * - 3
     - ``CFG_EPOCH``
     - accepted CONFIG packet with the active epoch
   * - 4
     - ``STALE``
     - stale DATA packet
   * - 5
     - ``LAYOUT_MISMATCH``
     - DATA frame length differs from the selected set
   * - 6
     - ``DISAGREE``
     - node verdicts differ
   * - 7
     - ``CORE``
     - read-only OR of bits 4:1 of every ``CORE_STATUS(c)``
   * - 8
     - ``LBIST_DONE``
     - read-only OR of bit 5 (``LBIST_DONE``) of every ``CORE_STATUS(c)``
   * - 9
     - ``LBIST_REFUSED``
     - read-only OR of bit 4 (``LBIST_REFUSED``) of every ``CORE_STATUS(c)``
   * - 10
     - ``LAUNCH_REFUSED``
     - a launch refused at the ingress, or a ``LAUNCH`` write refused because
       a launch is outstanding
   * - 11
     - ``LAYOUT_LOST``
     - a loss dropped node 0's pending set or retired its active set (see
       Epoch protocol, Losses)
   * - 12
     - ``STRAY_ACK``
     - read-only OR of bit 12 (``STRAY_ACK``) of every ``CORE_STATUS(c)``
   * - 13
     - ``CAPTURE_REFUSED``
     - read-only OR of bit 13 (``CAPTURE_REFUSED``) of every
       ``CORE_STATUS(c)``

Bits 6:0, 10 and 11 are sticky. Each is set by a one-cycle event and is
cleared by writing 1 to it. When an event and a clearing write meet in the
same cycle the bit stays set, so no event is lost. Bits 9:7, 12 and 13 follow
the per-core bits one cycle later and are cleared only by clearing those.
``CORE`` (bit 7) remains the OR of bits 4:1 of the cores. A stray acknowledge
and a refused capture set only bits 12 and 13, so enabling bit 7 alone gives
no interrupt for them.

.. list-table:: ``IRQ_EN``
   :header-rows: 1

   * - Bits
     - Field
     - Meaning
   * - 13:0
     - ``ENABLE``
     - one enable per bit of ``ERR``

``irq_o`` is the registered OR of ``ERR[13:0]`` ANDed with ``IRQ_EN[13:0]``. It
rises one cycle after an enabled bit is set (two cycles for bits 9:7, 12 and
13) and falls one cycle after the last enabled bit is cleared (two cycles for
bits 9:7, 12 and 13). Enabling bit 8 gives an interrupt at the end of every LBIST run, and
enabling bit 11 one at every loss that leaves a source without its layout.

.. list-table:: ``STALE_CNT`` and ``CRC_CNT``
   :header-rows: 1

   * - Bits
     - Field
     - Meaning
   * - 15:0
     - ``COUNT``
     - number of stale events (``STALE_CNT``) or CRC events (``CRC_CNT``),
       saturating at ``0xFFFF``. A DATA packet that meets a retired set is a
       stale event.

An event in the same cycle as a ``COUNTER_CLEAR`` write is counted after the
clear, so the counter then reads 1.

.. list-table:: ``EPOCH``
   :header-rows: 1

   * - Bits
     - Field
     - Meaning
   * - 3:0
     - ``ACTIVE``
     - epoch of node 0's active set
   * - 4
     - ``ACTIVE_VALID``
     - node 0 has an active set
   * - 5
     - ``ACTIVE_RETIRED``
     - node 0's active set is retired. ``ACTIVE`` still shows its epoch.
   * - 11:8
     - ``PENDING``
     - epoch of node 0's pending set
   * - 12
     - ``PENDING_VALID``
     - node 0 has a pending set

Tile timeouts
-------------

The drain, isolation, tile reset and OCC timeouts of every tile controller
(see Tile control, Timeouts and errors) are held in five global registers.
Each of the four timeout registers holds a count ``N``, and the timeout in bus
cycles is ``N * 2^SHIFT``, where ``SHIFT`` is the shared prescaler of
``TIMEOUT_SCALE``. Every core uses the same four timeouts.

.. list-table:: ``TIMEOUT_SCALE``
   :header-rows: 1

   * - Bits
     - Field
     - Meaning
   * - 1:0
     - ``SHIFT``
     - every timeout count is multiplied by ``2^SHIFT`` (1, 2, 4 or 8). Every
       value is accepted.

.. list-table:: ``DRAIN_TIMEOUT``, ``ISO_TIMEOUT``, ``RESET_TIMEOUT``, ``OCC_TIMEOUT``
   :header-rows: 1

   * - Bits
     - Field
     - Meaning
   * - 15:0
     - ``COUNT``
     - timeout count ``N``, 2 to 65,535. The timeout is ``N * 2^SHIFT`` bus
       cycles.

The range is 2 to 524,280 cycles, which is 5 ns to 1.31 ms at 400 MHz, so a
drain timeout of 1 ms is ``COUNT`` 50,000 with ``SHIFT`` 3. The minimum count
of 2 is the depth of the acknowledge synchronizer, because a shorter wait
would end before any acknowledge could be seen. A write whose bits 15:0 are
below 2 is refused, so it is not performed and ends with an error. Bits 31:16
of the written word are ignored.

The register file shifts each count by ``SHIFT`` in a register stage of its
own and hands the four timeouts in cycles to every tile controller, where
each wait takes its timeout in the cycle before it begins and keeps it to its
end (see Tile control, Handshakes). A write therefore changes every wait that
begins three or more cycles after the write is performed, and no wait that
has already begun. A change of ``SHIFT`` changes all four timeouts in the same
way.

The reset values are the parameters ``TimeoutScale``, ``DrainTimeout``,
``IsoTimeout``, ``ResetTimeout`` and ``OccTimeout`` of ``cpn_top``. Elaboration
stops with an error if a count parameter is below 2 or above 65,535, or if
``TimeoutScale`` is above 3. A bus reset returns the registers to these values
and leaves every wait already begun as it is.

Configuration staging
---------------------

The staging group holds one CONFIG packet's content. A write of 1 to
``LAUNCH`` builds that packet and hands it to the ingress, which inserts it
into the stream at the next packet boundary (see Bus port, Launched packets).
Its epoch is ``STAGE_EPOCH`` with bit 3 set, which names the registers as the
source of the layout.

.. list-table:: ``STAGE_EPOCH``
   :header-rows: 1

   * - Bits
     - Field
     - Meaning
   * - 2:0
     - ``EPOCH``
     - epoch bits 2:0 of the launched packets. Bit 3 is set by the hardware.

.. list-table:: ``STAGE_FRAME``
   :header-rows: 1

   * - Bits
     - Field
     - Meaning
   * - 8:0
     - ``FRAME_LEN``
     - frame length in payload words, less one

.. list-table:: ``STAGE_RECORD(c)``
   :header-rows: 1

   * - Bits
     - Field
     - Meaning
   * - 31:27
     - ``NODE``
     - reads as ``c``. Writes are ignored.
   * - 26:25
     - ``MODE``
     - 0 for no record (core off), 1 stream, 2 compare. 3 is sent as it is
       and makes the ingress reject the packet.
   * - 24
     - ``MASK_RELOAD``
     - as in the CONFIG record
   * - 21:8
     - ``OFFSET``
     - as in the CONFIG record
   * - 7:0
     - ``WIDTH``
     - as in the CONFIG record

.. list-table:: ``LAUNCH``
   :header-rows: 1

   * - Bits
     - Field
     - Meaning
   * - 0
     - ``LAUNCH``
     - writing 1 starts a launch. Reads as 0.
   * - 1
     - ``APPEND_DATA``
     - with ``LAUNCH``, an empty DATA packet (frame count 0, the same epoch and
       frame length) follows the CONFIG packet, so the layout becomes active
       without stream DATA. ``EPOCH`` shows it active once that packet's header
       has passed node 0, which holds the header while core 0 joins and its
       permit is neither granted nor refused (see Epoch protocol, Joining and
       leaving). ``OUTSTANDING`` can therefore fall while ``EPOCH`` still shows
       the layout pending.

.. list-table:: ``LAUNCH_STATUS``
   :header-rows: 1

   * - Bits
     - Field
     - Meaning
   * - 0
     - ``OUTSTANDING``
     - a launch has been written and is not yet decided or judged
   * - 1
     - ``ACCEPTED``
     - the last launch was inserted and the ingress accepted its CONFIG packet
   * - 2
     - ``REFUSED``
     - the last launch was refused and nothing was inserted
   * - 3
     - ``REJECTED``
     - the last launch was inserted and the ingress rejected its CONFIG packet
       (content check)

Bits 3:1 describe the last launch that completed and change only when
``OUTSTANDING`` falls, so exactly one of them is set after the first launch.

The launched CONFIG packet is a header with its check code, the global word
with ``FRAME_LEN``, one record for each core whose ``MODE`` is not 0 in
ascending node order, and the CRC word. Launch rules:

* ``OUTSTANDING`` is set by the ``LAUNCH`` write and cleared when the ingress
  refuses the launch or when the launched CONFIG packet's CRC beat leaves the
  ingress with its verdict.
* The launch is decided at the ingress at the first packet boundary after the
  write. It is refused when the ingress's copy of the epoch state holds a
  pending layout, or when the launched epoch equals the active epoch. A
  refusal sets ``ERR`` bit 10 and ``REFUSED``.
* While ``OUTSTANDING`` is set, a write to any address from ``0x100`` to
  ``0x1FC`` is refused with an error and not performed. A refused ``LAUNCH``
  write with bit 0 set also sets ``ERR`` bit 10. Reads are always answered.
* A content failure of the launched packet sets ``ERR`` bit 2
  (``CFG_REJECT``) and ``REJECTED``. The nodes commit nothing.
* A stream CONFIG packet that arrives later replaces a launched pending layout,
  as it replaces any pending layout. The change is seen in ``EPOCH``.
* A launched CONFIG packet rejected by the content check is a loss of the
  register source. It retires an active launched layout and sets ``ERR``
  bit 11. A loss in the stream leaves launched layouts as they are.
* A bus reset clears the staging registers, ``LAUNCH_STATUS`` and an
  outstanding launch. A launched packet cut by the reset is lost with the rest
  of the ingress contents.

Core registers
--------------

Each core window holds the core's status, its LBIST run inputs and result,
and its diagnosis log. The run inputs go to the core slice as they are, and the
slice reads them from the start of a run to its end (see Logic BIST, Run).

.. list-table:: ``CORE_STATUS(c)``
   :header-rows: 1

   * - Bits
     - Field
     - Access
     - Meaning
   * - 0
     - ``FAIL``
     - RO, write 1 to clear
     - live copy of the core's sticky compare fail. Writing 1 sends the core
       a one-cycle clear, and the bit reads 0 once the core has cleared it.
   * - 1
     - ``REFUSED``
     - W1C
     - the tile controller refused a test permit
   * - 2
     - ``OCC_TIMEOUT``
     - W1C
     - an OCC handshake timed out
   * - 3
     - ``RESTORE_TIMEOUT``
     - W1C
     - a wait of the restore sequence timed out and the tile was left
       isolated
   * - 4
     - ``LBIST_REFUSED``
     - W1C
     - an LBIST start was refused because the stream owns the core
   * - 5
     - ``LBIST_DONE``
     - W1C
     - an LBIST run has ended (passed, failed or refused by the tile
       controller)
   * - 6
     - ``LBIST_PASS``
     - RO
     - result of the last run, cleared by the next accepted start
   * - 7
     - ``LBIST_BUSY``
     - RO
     - an LBIST run is in progress
   * - 8
     - ``GRANTED``
     - RO
     - the tile controller currently grants the test permit
   * - 10:9
     - ``OWNER``
     - RO
     - owner of the core slice: 0 idle, 1 stream, 2 LBIST
   * - 11
     - ``WRITE_REFUSED``
     - W1C
     - a write to this window was refused because the core was not idle
   * - 12
     - ``STRAY_ACK``
     - W1C
     - a drain, isolation or tile reset acknowledge timed out outside the step
       that waits on it and outside the restore (a lost or stray
       acknowledge)
   * - 13
     - ``CAPTURE_REFUSED``
     - W1C
     - a capture request was answered with an error because the isolation
       acknowledge was low under the test permit. In a stream test ``FAIL``
       is set as well.
   * - 15:14
     - ``TILE_PHASE``
     - RO
     - the tile controller's phase: 0 idle, 1 in a test, 2 restoring. 3 is
       never shown.

Bits 3:1, 12 and 13 are set by one-cycle events from the core's tile
controller, bits 4 and 5 by the slice's ``lbist_refused_o`` and
``lbist_done_o`` pulses, and bit 11 by a refused write. An event and a
clearing write in the same cycle leave the bit set. Bits 6, 7, 8, 10:9 and
15:14 are live copies of the slice and the tile controller. The tile
controller's events and its phase are described in Tile control, Timeouts and
errors, and Phase.

``TILE_PHASE`` shows the controller's step one cycle late, and an event of
the controller reaches its status bit two cycles after it happens, so a read
that shows phase 0 after a restore also shows every timeout of that restore
in ``RESTORE_TIMEOUT``. Software that needs the outcome of a restore polls
``CORE_STATUS`` until ``OWNER`` and ``TILE_PHASE`` both read 0 and takes
``RESTORE_TIMEOUT`` from that read. A restore that waits for a missing
acknowledge keeps the phase at 2. During the controller's start-up check,
after ``tile_ctl_rst_ni`` or at power-up, the phase reads 2 for a few cycles,
so ``CORE_STATUS`` reads ``0x00008000`` then and ``0x00000000`` once the tile
controller is idle.

.. list-table:: ``CORE_SETTLE(c)``
   :header-rows: 1

   * - Bits
     - Field
     - Meaning
   * - 3:0
     - ``CYCLES``
     - scan-enable settle time in bus cycles, used by the core's sequencer
       and tile controller

.. list-table:: LBIST registers
   :header-rows: 1

   * - Register
     - Bits
     - Meaning
   * - ``LBIST_CTRL(c)``
     - 0
     - ``START``. Writing 1 sends the slice a one-cycle start pulse two cycles
       after the access is taken. Reads as 0.
   * - ``LBIST_PATTERNS(c)``
     - 15:0
     - number of captures ``P`` of a run
   * - ``LBIST_SEED_LO(c)``, ``LBIST_SEED_HI(c)``
     - 31:0, 15:0
     - ring seed bits 31:0 and 47:32
   * - ``LBIST_EXPECTED_LO(c)``, ``LBIST_EXPECTED_HI(c)``
     - 31:0, 31:0
     - expected signature bits 31:0 and 63:32
   * - ``LBIST_SIGNATURE_LO(c)``, ``LBIST_SIGNATURE_HI(c)``
     - 31:0, 31:0
     - the MISR, bits 31:0 and 63:32, live
   * - ``LBIST_MASK(c, k)``
     - 31:0
     - bit ``i`` lets chain ``32 * k + i`` through to the compactor during a
       run (1 observed, 0 masked)

A run is started by writing the run inputs, then 1 to ``START``. Software
then waits for ``LBIST_DONE`` (or its interrupt) and reads ``LBIST_PASS`` and
the signature. A start while the stream owns the core is refused by the slice
and sets ``LBIST_REFUSED``. A start while a run is in progress has no effect.

.. list-table:: Diagnosis registers
   :header-rows: 1

   * - Register
     - Bits
     - Meaning
   * - ``DIAG_CTRL(c)``
     - 0
     - ``CLEAR``. Writing 1 sends the slice a one-cycle clear of the log and
       count two cycles after the access is taken. Reads as 0.
   * - ``DIAG_COUNT(c)``
     - 15:0
     - failing shift cycles, saturating at ``0xFFFF``
   * -
     - 18:16
     - filled log entries, 0 to 4
   * - ``DIAG_ENTRY_A(c, n)``
     - 15:0
     - pattern number of entry ``n``
   * -
     - 20:16
     - shift index of entry ``n``
   * - ``DIAG_ENTRY_B(c, n)``
     - 7:0
     - compacted bits of entry ``n``
   * -
     - 15:8
     - mismatch bits of entry ``n``

The diagnosis registers show the slice's log as it is (see Diagnosis, Log and
count). An entry that is not filled reads zero.

Ownership rule
~~~~~~~~~~~~~~

``LBIST_PATTERNS``, ``LBIST_SEED_LO``, ``LBIST_SEED_HI``,
``LBIST_EXPECTED_LO``, ``LBIST_EXPECTED_HI`` and ``LBIST_MASK(k)`` can be
written only while the core is idle. A write to one of them is refused when,
in the cycle it is performed, the core's owner is stream or LBIST or a start
pulse written earlier is still on its way to the slice. A refused write is
not performed, ends with an error and sets ``WRITE_REFUSED``. The run inputs
therefore cannot change between an accepted start and the end of the run.
Reads, ``CORE_STATUS``, ``CORE_SETTLE``, ``LBIST_CTRL`` and ``DIAG_CTRL`` are
never refused for ownership.

Access rules
------------

An access is performed completely or not at all. The register file answers
every access it takes exactly once, in the order the accesses were taken.

.. list-table:: Outcomes
   :header-rows: 1

   * - Access
     - Outcome
   * - read of a mapped register
     - data, no error
   * - write of a RW, W or W1C register
     - performed, no error
   * - write of a RO register
     - ignored, no error
   * - write of 3 to ``WIDTH[1:0]``
     - not performed, error
   * - write of a count below 2 to ``DRAIN_TIMEOUT``, ``ISO_TIMEOUT``,
       ``RESET_TIMEOUT`` or ``OCC_TIMEOUT``
     - not performed, error
   * - write of an LBIST run register of a core that is not idle
     - not performed, error, ``WRITE_REFUSED`` set
   * - write of the staging group while a launch is outstanding
     - not performed, error. ``ERR`` bit 10 set when it is a ``LAUNCH``
       write with bit 0 set.
   * - read or write of an unmapped address
     - not performed, error, read data zero
   * - any access while the bus domain is in reset, or cut by a bus reset
     - error (APB port)

Read data is zero on writes and on errors.

The two ports are served in the order in which their requests arrive. When
both arrive in the same cycle the APB request goes first. Each port has at
most one access in the register file at a time, and a port does not see its
next request taken until the answer to the previous one has been given. A
write from one port is visible to a read from the other port taken in a later
cycle.

The register file takes at most one access per cycle. An access is decoded in
the cycle after it is taken and performed in the next, and its answer is given
two cycles after it was taken.

APB port
--------

The APB port is an APB3 slave on ``pclk_i`` with reset ``presetn_i``. It has
no ``PSTRB`` and no ``PPROT``. It takes one transfer at a time and passes it to
the bus domain over a four-phase request and acknowledge pair. Only the
request and acknowledge bits are synchronized. The address, direction, write
data and the answer are held stable while they are read on the other side.

A transfer holds ``PREADY`` low in the access phase until the register file has
answered, which takes at least two synchronizer delays in each direction plus
the register pipeline. ``PREADY`` is high for exactly one cycle of ``pclk_i``,
in the last cycle of the access phase, together with ``PRDATA`` and
``PSLVERR``. ``PRDATA`` is zero on writes and on errors.

``PSLVERR`` is high in these cases:

* the register file answered with an error (unmapped address or refused
  write, such as a timeout count below 2);
* the transfer started while the bus domain was in reset. It then ends in its
  first access cycle, with no wait state;
* a reset of the bus domain met the transfer while it was waiting.

A transfer that ends with ``PSLVERR`` is not performed. A write that had
reached the register file before a bus reset is erased by the reset like every
other register, so it also counts as not performed. A transfer that ends
without an error while a bus reset happens was performed either before the
reset (and erased by it) or after it.

Bus reset handling
~~~~~~~~~~~~~~~~~~

The APB side keeps a flag that is set, asynchronously to ``pclk_i``, as soon
as the bus domain enters reset, so a bus reset shorter than one cycle of
``pclk_i`` is caught as well. From that moment until the crossing is idle
again, every new transfer ends at once with ``PSLVERR``. The flag is cleared in
the first cycle of ``pclk_i`` after the bus domain has left reset (two or three
cycles of ``clk_i`` after ``rst_ni`` rises) in which no transfer is waiting and
the crossing is idle, and it takes two more cycles to reach the transfer
logic. A transfer that starts within three cycles of ``clk_i`` and four cycles
of ``pclk_i`` after ``rst_ni`` rises can therefore end with ``PSLVERR``, and
the first transfer that starts later is served. A pulse on ``rst_ni`` that
covers no rising edge of ``clk_i`` can be missed by the bus domain. It then
resets nothing and sets no flag, so transfers go on as if it had not
happened.

A transfer that is waiting when a bus reset begins ends with ``PSLVERR``
without waiting for the reset to end, provided its request had been up for
three cycles of ``pclk_i`` before the reset was seen. A request that is younger
may have been raised after a very short reset had already ended, so that
transfer waits for the bus side instead. After its own reset the bus side
waits two cycles for its request synchronizer, and answers a request that it
then finds high with an error, without performing it, because the request may
predate the reset. It serves a request only after it has seen the request
line low.

The APB side raises a request only when it sees the bus side idle and its
acknowledge low, and it drops a request only on the acknowledge or on the bus
reset case above.

Reset rules
-----------

.. list-table:: Resets
   :header-rows: 1

   * - Reset
     - Effect
   * - ``rst_ni`` (bus domain)
     - every register returns to its reset value. Transfers end with
       ``PSLVERR`` as described under bus reset handling.
   * - ``presetn_i`` alone
     - the APB side returns to idle and ``PREADY`` goes low. A transfer cut by
       it may or may not be performed. The next transfer waits until the bus
       side has finished the cut one. ``presetn_i`` must be held for at least
       four cycles of ``clk_i``.
   * - ``tile_ctl_rst_ni`` alone
     - no effect on the registers. The ``GRANTED`` bits fall with the
       permits, and ``TILE_PHASE`` reads 2 until each controller has
       finished its start-up check.

The bus reset also ends every LBIST run without a done pulse, returns every
owner to idle and empties every diagnosis log, so the whole register map
reads its reset values afterwards, except ``GRANTED`` and ``TILE_PHASE``. The
tile controllers are not in the bus domain, and each one that had a test
withdraws its permit and runs its restore, which ``TILE_PHASE`` shows.

Both ``rst_ni`` and ``presetn_i`` must be asserted at power-up. A transfer
started in the first cycle after ``presetn_i`` alone is released waits until
the crossing is idle and is then served.

TAP port
--------

The TAP port has the same request and answer types as the APB port, with a
valid and ready pair and a one-cycle answer valid. The JTAG side of the port
is described in the test access port chapter.

Test access port
================

The test access port (``cpn_tap``) is an IEEE 1149.1 TAP that gives a JTAG
host the same register access as the APB port. It runs on ``tck_i`` with the
reset ``trst_ni``. Its controller has the sixteen states of the standard, its
instruction register is 4 bits wide, and it has four data registers: bypass,
identification, register access and status. A register access is shifted in
on TCK and launched across a four-phase crossing to the register file's TAP
port in the bus domain, where it is arbitrated against the APB port as
described in the register chapter.

The module contains the controller (``cpn_tap_fsm``), the instruction and data
registers with TDO, and the crossing (``cpn_tap_if``). The bus half of the
crossing is the responder that the APB port uses too
(``cpn_cross_responder``), set to answer a stale request on its drop line.
Its constants are in ``cpn_tap_pkg``.

Pins
----

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Meaning
   * - ``tck_i``
     - in
     - test clock. It may stop at any time, in any state.
   * - ``trst_ni``
     - in
     - test reset, active low, asynchronous assertion
   * - ``tms_i``
     - in
     - test mode select, sampled on the rising edge of TCK
   * - ``tdi_i``
     - in
     - test data in, sampled on the rising edge of TCK
   * - ``tdo_o``
     - out
     - test data out, changes on the falling edge of TCK

The block has no output enable for TDO. ``tdo_o`` carries the low bit of the
selected register in Shift-IR and Shift-DR and is driven low in every other
state. A chip that shares TDO with other TAPs must add the enable outside the
block.

Instructions
------------

.. list-table::
   :header-rows: 1

   * - Code
     - Instruction
     - Data register
     - Length
   * - ``0001``
     - ``IDCODE``
     - identification
     - 32
   * - ``1000``
     - ``REG_ACCESS``
     - register access
     - 46
   * - ``1001``
     - ``REG_STATUS``
     - access status
     - 6
   * - ``1111``
     - ``BYPASS``
     - bypass
     - 1
   * - any other
     - ``BYPASS``
     - bypass
     - 1

The instruction register captures ``0001`` in Capture-IR. It is set to
``IDCODE`` by ``trst_ni`` and in every cycle spent in Test-Logic-Reset. A new
instruction takes effect on the rising edge of TCK that leaves Update-IR.
The block has no boundary-scan register, so ``EXTEST``, ``SAMPLE`` and
``PRELOAD`` are not provided and their codes select the bypass register like
every other unused code.

Data registers
--------------

Every data register is shifted from TDI towards bit 0, and bit 0 appears on
TDO first. The bypass register captures 0.

.. list-table:: Identification register
   :header-rows: 1

   * - Bits
     - Field
     - Value
   * - 31:28
     - version
     - ``0x1``
   * - 27:12
     - part number
     - ``0xC0E5``
   * - 11:1
     - manufacturer
     - ``0x000``
   * - 0
     - marker
     - 1

The code reads ``0x1C0E5001``. The manufacturer field is a placeholder that
must be replaced by the chip maker's assigned code before the block is used
in a product (``TapIdcode`` in ``cpn_tap_pkg``).

.. list-table:: Register access register, shifted in
   :header-rows: 1

   * - Bits
     - Field
     - Meaning
   * - 45
     - ``WRITE``
     - 1 for a write, 0 for a read
   * - 44:32
     - ``ADDR``
     - byte address of the register
   * - 31:0
     - ``WDATA``
     - write data, ignored on reads

.. list-table:: Register access register, captured
   :header-rows: 1

   * - Bits
     - Field
     - Meaning
   * - 45:38
     - reserved
     - zero
   * - 37:32
     - ``STATUS``
     - the access status below
   * - 31:0
     - ``RDATA``
     - read data of the last access that ended. Zero after a write, an
       error or a drop.

.. list-table:: Access status (``REG_STATUS``, 6 bits)
   :header-rows: 1

   * - Bits
     - Field
     - Meaning
   * - 0
     - ``BUSY``
     - an access is outstanding or the crossing has not yet returned to idle
   * - 1
     - ``ERROR``
     - the register file answered the last access that ended with an error
   * - 2
     - ``DROPPED``
     - the last access that ended was dropped because of a bus-domain reset
       and was not performed
   * - 3
     - ``IGNORED``
     - the last Update-DR under ``REG_ACCESS`` came while ``BUSY`` was set
       and launched nothing
   * - 5:4
     - ``DONE_COUNT``
     - number of accesses that have ended, modulo 4

Update-DR under ``REG_STATUS`` has no effect. ``trst_ni`` clears the whole
status.

Register access
---------------

A host loads ``REG_ACCESS`` and shifts the 46-bit request through Shift-DR.
The rising edge of TCK that leaves Update-DR launches the access, provided
``BUSY`` is clear. The request is then held in the TAP domain and the
register file performs it under the same rules as an APB access. The access
ends when its answer has been synchronized back to TCK. At that edge
``DONE_COUNT`` advances by one and ``ERROR``, ``DROPPED`` and the read data
are replaced together. ``BUSY`` falls once the crossing is idle again, and
from then on the result is final.

Because every pass through Update-DR under ``REG_ACCESS`` launches an access,
the scan that captures a result also launches the next access. A host with no
further access shifts a read of ``ID`` (``0x000``), which has no side
effects. A host that is unsure whether a launch was taken compares
``DONE_COUNT`` with its own count of launches and checks ``IGNORED``.

.. list-table:: Outcome of one launch
   :header-rows: 1

   * - Case
     - ``ERROR``
     - ``DROPPED``
     - ``DONE_COUNT``
     - Performed
   * - register file answered without error
     - 0
     - 0
     - +1
     - yes
   * - register file answered with an error
     - 1
     - 0
     - +1
     - no
   * - launched while the TAP side sees a bus reset, or cut by a bus reset
     - 0
     - 1
     - +1
     - no
   * - launched while ``BUSY`` is set (``IGNORED`` set)
     - unchanged
     - unchanged
     - unchanged
     - no

The answer is synchronized on TCK, so TCK must run for an access to end.
With TCK at most a quarter of the ``clk_i`` frequency and no reset, ``BUSY``
reads 0 at any Capture-DR edge that comes 8 or more rising edges of TCK after
the launch edge.

Crossing
--------

The crossing is four-phase. The TAP side raises a request level with the
access held stable beside it, and the bus side answers on one of two lines:
an acknowledge when the register file has answered, with the answer held
stable beside it, or a drop when it refuses the request. A third line shows
that the bus side is not idle. Only these four bits pass synchronizers of two
stages. The request and the answer are written only while their handshake
bits are low and read only while they are high.

The TAP side raises a request only when the acknowledge, drop and busy lines
all read low, and drops it only on an acknowledge, a drop, or the bus reset
case below. The bus side issues a request to the register file only after it
has seen the request line low since its own reset. A request that it finds
high first may predate the reset, so it answers it with a drop and does not
perform it. An acknowledge seen at the same edge as a drop takes precedence,
because its answer is complete.

Resets
------

.. list-table::
   :header-rows: 1

   * - Reset
     - Effect on the TAP
   * - ``trst_ni`` alone
     - The controller enters Test-Logic-Reset at once, without a TCK edge.
       The instruction becomes ``IDCODE``, TDO goes low and the status and
       read data are cleared. An access in flight may or may not be
       performed, and its result is lost. The bus side finishes it when it
       sees the request fall, and until then ``BUSY`` is set and a launch is
       ignored. The register file and the APB port are not affected.
   * - Test-Logic-Reset through TMS
     - The instruction becomes ``IDCODE``. An outstanding access continues and
       the status is kept.
   * - ``rst_ni`` alone
     - The controller and the instruction are not affected. Accesses are
       dropped as described below.

``trst_ni`` is released through a synchronizer of two stages on ``tck_i``, so
the first two rising edges of TCK after ``trst_ni`` rises are spent in reset.
TMS must be high on both of them, as the standard already requires across
the release. ``trst_ni`` must be asserted at power-up together with
``rst_ni``.

Bus reset during a TAP access
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A bus reset is recorded on the TAP side by a flag that the bus domain's own
reset sets asynchronously, so a reset of any length is caught even while TCK
is stopped. The bus domain takes its reset two or three cycles of ``clk_i``
after ``rst_ni`` falls and leaves it two cycles after ``rst_ni`` rises. The
flag reaches the TAP logic through a synchronizer on TCK and acts from the
third rising edge after the bus domain enters reset (the fourth if that comes
close to the first edge). It is cleared at the first rising edge after the bus
domain has left reset at which the crossing is idle and the flag has reached
the TAP logic (or the next one, if the release comes close to that edge). A launch at the clearing edge or at either
of the next two edges is still dropped, and a launch after them is served. A
pulse on ``rst_ni`` that covers no rising edge of ``clk_i`` can be missed by
the bus domain. It then resets nothing, sets no flag, and the access goes on as
if the pulse had not happened.

While the flag is seen, an access is handled as follows:

* a launch is not sent across and ends at once as dropped;
* an outstanding access launched five or more rising edges of TCK before the
  edge at which the flag first acts ends as dropped at that edge, without
  waiting for the reset to end. The reset surely came after its request, so
  the bus side refuses the request if it is still high when the reset ends;
* a younger outstanding access may have been raised after a very short reset
  had already ended, so it waits for the bus side's own answer. That answer
  is a drop if the bus domain was reset after the request rose, and the
  access stays ``BUSY`` while the reset is held.

If TCK is stopped while the bus domain is reset, all of this is resolved on
the next rising edges of TCK, and the outstanding access ends once, either as
dropped or with its answer. A write that the register file performed before
the reset is erased by the reset like every other register, so it counts as
not performed whichever way it is reported.

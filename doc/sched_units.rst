Field test scheduler units
==========================

``cpn_sched_top`` holds seven units, all in the ``clk_i`` domain. The types
named below are those of ``cpn_sched_pkg``. Every single-cycle input named
"pulse" is high for one cycle per event.

.. code-block:: none

   APB slave --> regs --------------------------------------------------> irq_o
                  |  ^ results                     ^
                  v  |                             | overdue, hold, due
                 pick --- pick --> cmd ---------> apb master ---------> network registers
                  tile_idle_i      |  |  \
                                   |  |   rewriter cmd, abort, done
                  AXI4 <--- dma ---+  |            |
                                   \--+--> rewrite ---------------------> stream out
                                                   | sent
                                          return <------------------------ stream in

Registers (``cpn_sched_regs``)
------------------------------

The APB slave and every register of the interface specification. It keeps
the per-tile results, the counters other than ``OVERDUE_CNT``, the log and
the interrupt status. It sends ``run_now_set_o``, ``hold_clear_o``,
``overdue_clear_o``, ``stopped_clear_o``, ``counter_clear_o`` and ``abort_o``
as pulses, one cycle after the write is performed. ``result_valid_i`` is a
pulse with the ``run_result_t`` of a finished run.

An access is decoded and performed in its first access cycle. The read data
of that cycle, ``pready_o`` and ``pslverr_o`` are registered, so the read
multiplexer over the tile windows and the global registers has a cycle of
its own, and ``pready_o`` is high in the second access cycle. Read-write
registers take the written value at the end of the first access cycle. The
bits that set or clear flags act through the pulses, and the flags kept in
this unit (``IRQ_STATUS``, the counters and the log) are cleared in the
cycle of the pulse as well, so a clearing write meets a setting event in the
same cycle wherever the flag is kept. In that cycle the event wins. The log
keeps a fill count of 0 to 4, and an entry at or above the fill count reads
zero.

Scheduler (``cpn_sched_pick``)
------------------------------

The prescaler (``tick_o`` is a pulse), per-tile countdowns, due flags, grace
counts and overdue flags, the idle synchronizers, the run-now requests, the
hold-off bits, ``STATUS.STOPPED`` and ``OVERDUE_CNT``. It raises
``pick_valid_o`` with ``pick_tile_o`` and keeps both until ``pick_ready_i``.
The pick is registered, so it is made from the flags of the cycle before.
``pick_ready_i`` is high only while the command unit is idle, and a pick
takes effect in the cycle where both are high. A ``result_valid_i`` with
ERROR sets the tile's hold-off bit, and with ``ERR_APB_TIMEOUT`` also
``stopped_o``. ``overdue_event_o`` is a pulse when one or more tiles became
overdue.

The prescaler counts down from ``PRESCALE`` and loads the register again
at each tick, so a new value takes effect at the next tick. After reset the
count starts at the reset value of ``PRESCALE``. ``tick_o`` is a register.

Each tile's countdown is loaded with ``PERIOD`` when ``TILE_CTRL.ENABLE``
changes from 0 to 1, and at its pick while ``ENABLE`` is set. It is decremented at each counting
tick, and at the first counting tick after it reached zero the tile becomes
due, so a due interval is ``PERIOD`` + 1 ticks. The grace count starts at
zero with the due flag and is incremented at each later counting tick. The
tile becomes overdue at the counting tick where the count is already equal
to or above ``GRACE``, so with ``GRACE`` at 0 it becomes overdue at the
first tick after the one that made it due. The count then stops until the
due interval ends at the pick or at a change of ``ENABLE``.

The pick is a rotating priority select over the eligible tiles of one
class, run-now requests before due tiles, starting after the last tile
picked, which is kept as a mask of the tiles above it. It is loaded into
the pick register only while ``pick_ready_i`` is high, ``pick_valid_o`` is
low and ``STATUS.STOPPED`` is clear, and it is taken in the next cycle. A
new pick is not made in the cycle of a take, because the flags of the
picked tile are cleared only at its end. A run-now write in the cycle of
the take of the same tile leaves the request pending.

``OVERDUE_CNT`` adds the number of tiles that became overdue at one tick.
The events are registered and counted in the next stage, so the counter
follows the ``OVERDUE`` bits by two cycles. The counter saturates at
``0xFFFF``.

Command unit (``cpn_sched_cmd``)
--------------------------------

It takes a pick, runs the run sequence of the interface specification and
gives ``result_valid_o`` as a pulse at the end. ``busy_o`` is high from the
pick to the result pulse, inclusive. It latches the run's register values at
the pick and advances the run number there. ``run_o`` holds the run number
from the cycle after the pick to the next pick, for the rewriter and the
return checker.

It fetches commands through the read DMA: one request of one word for the
first word of a command, then one request for its further words.
``route_stream_o`` is low during fetches, so the DMA words come to
``word_valid_i``. For a ``STREAM`` command it raises ``route_stream_o``,
requests the image from the DMA and hands ``rw_cmd_o`` to the rewriter.

Towards the rewriter ``rw_start_o`` is a pulse at run start, after the
``EPOCH`` read, with ``rw_tile_o`` and ``rw_epoch_o`` (the value read) valid
in the same cycle. ``rw_cmd_valid_o`` and ``rw_cmd_ready_i`` hand over one
operation: ``RwOpReset`` (the reset sequence) or ``RwOpStream``. ``rw_abort_o``
is a pulse that ends the current stream with filler. ``rw_done_i`` is a pulse
when the operation is complete and every word of it has been accepted at
``out_ready_i``, with ``rw_status_i`` giving the first error and its flash
address.

Towards the return checker ``rc_clear_o`` is a pulse at run start, in the
cycle after the pick, that zeroes every count and restarts the marker search.
``rc_start_o`` is a pulse when a ``STREAM`` or reset sequence begins.
``rc_wait_o`` is a pulse when the rewriter is done and the wait begins. ``rc_drain_o`` is a level during the wait of the error sequence.
``rc_done_i`` is a pulse with ``rc_status_i`` that ends the wait.

After an error with the DMA active it pulses ``dma_abort_o`` and waits for
``dma_idle_i`` before the next request.

The ``POLL`` time is loaded with ``POLL_TIMEOUT`` at the end of the setup
cycle of the command's first read (the cycle after the APB master takes the
request) and then counts down by one per cycle, stopping at zero. It is
sampled in the cycle of ``apb_rsp_valid_i``, one cycle after the answer,
where zero means that the answer came ``POLL_TIMEOUT`` or more cycles after
the setup cycle.

Read DMA (``cpn_sched_dma``)
----------------------------

``req_i`` asks for ``words`` 32-bit words from the word-aligned byte
``addr``. ``req_ready_o`` rises when the last word of the request in
progress has left the FIFO for the output register, so the next request can
be taken while the consumer has not yet taken that word, and the words stay
in order. The DMA
splits a request into INCR bursts of at most 16 beats that never cross a
4 KB boundary, keeps at most four bursts outstanding, and issues a burst only
when its FIFO has room for every beat of it, so ``rready_o`` stays high. It
hands out the requested words in address order on ``word_o``, each with the
response of its beat and ``last`` on the final word of the request. With
64-bit data the half beats outside the request are dropped. ``abort_i`` is a
pulse: the DMA stops issuing bursts, drops its FIFO and the data of every
outstanding burst. ``idle_o`` is high when no burst is outstanding, the FIFO
is empty and no request is in progress. A word with an error response ends
nothing in the DMA; the consumer decides.

Rewriter (``cpn_sched_rewrite``)
--------------------------------

It parses, checks and rewrites the words of a ``STREAM`` as the interface
specification describes, generates the reset sequence and the filler, and
drives the stream output through a skid buffer. It allocates epochs and
keeps the epoch map, both set up by ``start_i``. A register holds the last
epoch allocated since reset, and every run after the first starts one after
it rather than after the active epoch in ``epoch_i``. ``run_i`` is the run
number, which must be stable from ``start_i`` to the end of the run. It is sent in
bits 31:16 of the reset sequence's global word. ``sent_o`` carries a pulse
per kind when the first word of a packet is accepted at ``out_ready_i``. When
it finds an error it takes no further words, completes the open packet, and
reports done.

Return checker (``cpn_sched_return``)
-------------------------------------

It frames and checks the egress stream as the interface specification
describes and compares its counts with the ``sent_i`` pulses. After
``clear_i`` it searches for the marker of the run in ``run_i`` and frames
nothing else. The marker is taken at its global word, where the SYNC word and
the CONFIG packet are counted in the same cycle. The return timer and the
outcome table of the interface specification are its own.
With ``drain_i`` the wait ends only on equal counts or on the timeout, and
the status is then ignored by the command unit.

APB master (``cpn_sched_apb``)
------------------------------

One access at a time. ``req_ready_o`` is high when no access is in progress.
``rsp_valid_o`` is a pulse with the read data, the error flag and the
timeout flag. ``timeout_i`` is the access limit in cycles of the access
phase.

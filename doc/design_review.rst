Design review
=============

The architecture was reviewed before design work by working concrete cases through it (operations that meet on the same state, full queues, errors and resets in mid-operation) and by recomputing its budgets. Every finding that could be shown with a failing case is listed below with the fix now in the design. The first sixteen come from the review, the next five from a second reading of the architecture, and the last one from the epoch protocol model. A test named in the last column is a test of the top-level testbench unless it is marked as a node test. Where no test covers a finding yet, the column says pending.

.. list-table::
   :header-rows: 1
   :widths: 5 38 9 36 12

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - S1
     - A core that joins a running test misses its first patterns. CONFIG and DATA of a new epoch arrive back to back at 16 tiles, and tile 5 needs 1,000 cycles to drain. The node does not wait for the test permit, so pattern 0 never reaches the chains, compare mode reads the missing result as a pass, and the core starts in mid-pattern once the permit comes.
     - Serious
     - Stage A holds the DATA header that activates the core until the permit is granted or refused. Isolation starts as soon as the layout is pending, and the stream sends CONFIG ahead of the last packet of the old layout, so the hold is normally zero and the 32-cycle gap is kept. A refused core is off for that epoch, is flagged, and never reads as a pass.
     - ``join_slow_drain``, ``join_drain_timeout``, node ``join_slow`` and ``join_refuse``, ``reconfig_gap`` (16 tiles, CONFIG sent ahead)
   * - S2
     - A core that leaves loses its last responses and breaks its capture handshake. The next CONFIG removes core 15 while its last shift words are still in the final frame of the old layout. The permit drops with shift words queued and the capture of the last pattern in flight.
     - Serious
     - The test ends in stream order. Stage A sends an end marker behind the last shift word, and the slice releases ownership only when it has drained, with empty queues, an idle sequencer and OCC request and ack both low.
     - ``leave_boundary``, ``leave_mid_pattern``, node ``leave``
   * - S3
     - A bus reset or a shutdown in a capture window drops the OCC request before its ack. The OCC on its own clock then pulses the tile after the tile reset and leaves its ack high for the next test.
     - Serious
     - The OCC handshake is kept in the tile-control reset domain and holds its request until the ack or a timeout. Restore starts only when request and ack are both low and scan enable has been low for the settle time.
     - ``reset_bus_capture``, ``reset_bus_mid_cycle``, ``sweep_bus_reset_capture`` and ``sweep_tile_ctl_reset_capture`` (every cycle offset of a capture window), ``iso_ack_glitch``
   * - S4
     - An error with words already queued hangs the stream. The OCC never acknowledges and the core goes into error, but words already tagged with insert counts wait at stage B for bits that never come.
     - Serious
     - A core in error keeps taking its queued shift words at one per cycle and returns zero out words. An assertion bounds the wait at stage B.
     - ``occ_dead``, ``drain_timeout_queued``
   * - S5
     - A stale ack grants the permit to a tile that is being released. ``tile_ctl_rst_ni`` pulses alone during a test, and after reset the controller raises drain and isolation again, finds both synchronized acks still high, and grants the permit to a tile that is being reconnected without a tile reset. A late ack after a timeout does the same.
     - Serious
     - A request is never raised while its ack is high and never dropped before its ack arrives, so a timeout flags the error and waits. After its reset the controller waits for every ack to fall before it takes a test, and the permit is ANDed with the live isolation ack. A tile reset is not requested then, because the requests already dropped with the reset and the tile is reconnecting, and the tiles' own resets come with the tile-control reset.
     - ``reset_tile_ctl``, ``tile_ctl_reset_mid_test``, ``late_acks``, ``join_drain_timeout``, and the formal proofs ``cpn_handshake_rules`` and ``cpn_tile_ctl_rules``
   * - S6
     - A register launch replaces the tester's pending layout without a flag. The tester sends CONFIG for epoch E2, software launches its own layout with epoch E2 behind it, and DATA for E2 is unpacked with the software layout.
     - Serious
     - The top bit of the epoch names the source of the layout, and the ingress rejects a stream CONFIG with that bit set. LAUNCH is refused while a layout is pending or a launch is outstanding, and staging writes are refused during a launch.
     - ``launch_race``, ``launch_refusals``
   * - M1
     - Stream mode cannot keep one word per cycle. A 168-bit stream field carries 21 shift words in 5.25 bus words, and with an 8-entry queue stage B holds the stream for 7 + L cycles in every frame.
     - Moderate
     - Stream fields are limited to 64 bits and compare fields to 240 bits. The word queue has 16 entries, and the node latency L is at most 6 cycles, which is stated and checked.
     - ``full_rate_widest`` (16 tiles), node ``full_rate``
   * - M2
     - Capture is hidden only when the pattern length is a multiple of the field. In compare mode with mask reload off a pattern takes 38 words, which 7-word fields do not divide, so captures fall inside fields and every node stalls.
     - Moderate
     - Mask and init words are taken during the capture, and their zero out words are released at once.
     - ``payload_share`` and ``payload_share_noreload`` (16 tiles)
   * - M3
     - One register per stage cannot run at full rate. A combinational ready through 74 stages takes over 2.5 ns, and a registered ready halves the rate.
     - Moderate
     - A two-entry skid buffer is placed at every stage boundary.
     - ``full_rate_widest``, node ``full_rate``, and the ready paths in ``make synth``
   * - M4
     - A test cannot end without another DATA packet. A CONFIG that turns every core off, with no DATA after it, leaves the old layout active and the tiles isolated.
     - Moderate
     - A DATA packet with a frame count of zero is legal and applies the pending layout, and LAUNCH can append one.
     - ``end_empty_data`` (16 tiles)
   * - M5
     - The pattern tool and the models disagree on the number of launch-on-capture pulses. Two pulses give F(F(s)) in the tile, while the tool took F(s) from kyupy.
     - Moderate
     - The specification states two pulses, and the pattern tool simulates them as two time frames with X marks carried across.
     - ``pattern_sets`` (responses against the pattern tool's two-frame simulation)
   * - M6
     - LBIST start and stream activation can both succeed in the same cycle.
     - Moderate
     - Each core slice has one owner register, set by a single arbiter with fixed priority.
     - ``owner_race``
   * - M7
     - After a short bus reset an APB access is answered with an error and is still performed.
     - Moderate
     - The crossings are four-phase. After its reset a side ignores a request until it has seen it low, and a requester that was answered with an error waits for the ack to fall before its next request.
     - ``reset_bus``, ``reset_bus_capture``, ``reset_apb``
   * - M8
     - A first CONFIG that carries the reset epoch is ignored without a flag.
     - Moderate
     - No layout is valid after reset, and an accepted CONFIG with the active epoch is rejected with a configuration error.
     - ``first_config_reset_epoch``
   * - m1
     - The frame-length check uses the active layout, so a layout change that shortens the frame drops the first packet of the new epoch.
     - Minor
     - The check uses the layout that the epoch of the header selects.
     - node ``mismatch`` and ``relayout``, ``random_layouts``
   * - m2
     - The 16-cycle capture window leaves room for a settle of at most 2 cycles.
     - Minor
     - The default settle is 2 cycles, and the specification gives the window length for the OCC clock of the testbench.
     - ``payload_share`` (capture stalls counted, none seen)
   * - R1
     - The bus reset asserts asynchronously, so signals from the bus domain into the tile controllers, which keep running on the same clock, can change between clock edges.
     - Serious
     - Flops whose outputs cross between the bus and tile-control reset domains are reset by resets that assert and release on ``clk_i``, and their paths are timed as data paths. The top level makes ``rst_bus_sync_n`` and ``rst_tile_sync_n`` with a reset synchronizer whose assertion is synchronous.
     - ``reset_bus_mid_cycle``
   * - R2
     - The ring generator is never cleared, so a second test starts from the state that the first one left and loads the wrong stimulus.
     - Serious
     - The ring is cleared at the first init word of every pattern, and the pattern tool and the model start every pattern from zero.
     - ``second_test_ring``
   * - R3
     - A short bus reset leaves an outstanding APB access waiting forever.
     - Serious
     - The bus domain's own reset sets a flag asynchronously on the APB side and on the TAP side. The flag is synchronized into the local clock and held until the outstanding access has been ended, with an error on APB and as dropped on the TAP, so a stopped TCK only delays the answer.
     - ``reset_bus``, ``reset_bus_capture``, APB bench ``bus_reset_access``, ``bus_reset_glitch`` and ``long_bus_reset``
   * - R4
     - A LAUNCH accepted while a stream CONFIG is arriving overwrites that layout.
     - Serious
     - The refusal is decided at the point where the launched packet is inserted. The ingress tracks the pending and active sets from the packets it has forwarded, with the nodes' rules, and refuses a launch while a layout is pending or when its epoch is the active one.
     - ``launch_race``, ``launch_refusals``
   * - R5
     - After a reset in mid-word at a width of 8 or 16 bits, the ingress never finds SYNC again.
     - Serious
     - While unsynchronized, the ingress compares the last 32 bits received with SYNC after every lane transfer. The four bytes of the SYNC code all differ, so no rotation of it matches.
     - ``reset_bus``, ``header_resync``
   * - P1
     - A lost CONFIG leaves the old layout of its source in force. CONFIG E1 with layout A is pending and the CONFIG E1 that replaces it with layout B fails its CRC, so DATA E1 is shifted under A. Two lost CONFIGs from a source whose epochs alternate bring it back to the active epoch, and a header error followed by SYNC does the same. The ingress tracker that refuses LAUNCH shared the rule.
     - Serious
     - A CONFIG packet that is not committed, and the SYNC that ends a search, are a loss of their source (the epoch's top bit). The ingress marks them in stream order (``cfg_ok`` clear, ``resync`` on the SYNC), and every node and the tracker drop that source's pending set and retire its active set. A retired set matches no DATA header, keeps its tiles isolated and its slices' state, and is replaced by the next applied set. ``ERR`` bit 11 and ``EPOCH`` bit 5 show it.
     - ``epoch_lost_replacement``, ``epoch_active_config``, ``epoch_lost_wraps_active``, ``epoch_header_sync``, ``epoch_launch_loss``, ``epoch_launch_race_loss``, ``epoch_dropped_join``, ``random_layouts`` with ``+inject``, node ``lost_replacement``, ``active_config``, ``lost_wraps``, ``header_sync`` and ``launch_loss``, and the model variants ``pending_kept_on_loss`` and ``active_kept_on_loss``

Field test scheduler
--------------------

The plan of the field test scheduler was reviewed the same way, with the
requirements and the network's plan beside it. The budgets were recomputed
and hold: with 32-bit flash data, 32 cycles of read latency need three
16-beat bursts in flight, and the design allows four. The rows from T6 on
come from a review of the return-marker, ``POLL`` and permit changes, which
found no fault in the last two. Every finding below is fixed in the design or
in the specification. Tests
named ``sched_integ_*`` run the scheduler with ``cpn_top`` at 4 tiles, the
others run the scheduler alone against its reference model.

.. list-table::
   :header-rows: 1
   :widths: 5 38 9 36 12

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - T1
     - A header error inside the network's ingress in mid-run makes the
       ingress discard to the next SYNC, so the cleanup CONFIG and empty DATA
       of a run that ends in error are discarded too. The tile stays granted
       in mid-pattern, the next run joins it with the same mode, the core
       keeps its old word count, and every stimulus bit lands one position
       off, so a healthy tile reads FAIL.
     - Serious
     - Every run starts with a SYNC word, a CONFIG packet with no records and
       an empty DATA packet, and every run that ends in error ends with the
       same sequence, SYNC first.
     - ``sched_integ_t1_header_c4``, ``sched_integ_a32_t1_header_c4``,
       ``sched_integ_t1_boundary_c4``
   * - T2
     - A tile picked while idle starts inference before its drain ends. The
       network refuses it and sets the fail flag, and a check of the fail
       flag reads FAIL although no test ran. In the next period the sticky
       refusal bit fails a healthy run.
     - Moderate
     - ``CHECK`` and ``POLL`` name their verdict (FAIL or NOT RUN). Programs
       clear the sticky status bits at the start of a run and check refusal
       and timeouts with NOT RUN before the fail flag.
     - ``sched_integ_no_drain_c4``, ``sched_integ_refusal_c4``
   * - T3
     - The test passes, the program waits for the permit to fall and reads
       the timeout bits at once, and the tile-reset acknowledge never comes.
       ``RESTORE_TIMEOUT`` rises a thousand cycles after the PASS.
     - Moderate
     - The network's core status shows the tile controller's phase (idle, in
       a test, restoring), and programs poll for idle before they check.
     - ``sched_integ_t3_reset_ack_c4``, and the network's
       ``restore_phase_poll``
   * - T4
     - A 2.5 ms LBIST program with a grace of five ticks. The countdown
       reloaded only at the end of the run, so the tile stayed due and was
       flagged overdue while it was being tested.
     - Moderate
     - Picking a tile clears its due flag, stops its grace count and reloads
       its countdown.
     - ``sched_t4_c4``, ``sched_t4_c16``, ``sched_overdue_own_run_c4``
   * - T5
     - A two-tile image in one tile's program drains and scans a second tile
       that is running inference, or a single-tile image for another tile
       gives a false PASS.
     - Moderate
     - A run tests one tile. Every record that a run sends names it, by the
       ``RETARGET`` flag or by a check that turns any other node number into
       a format error, and a CONFIG with more than one record is a format
       error.
     - ``sched_t5_c4``, ``sched_t5_c16``
   * - T6
     - A run whose error wait ends on its timer can leave its error sequence
       in front of node 0, and the next run then starts with the same epoch.
       At 4 tiles with ``RETURN_TIMEOUT`` 200, run 1 tests tile 0 from an
       ``EPOCH`` of active 0. Its reset sequence takes epoch 1, and its
       ``STREAM`` sends tile 0's CONFIG in epoch 2 and an empty DATA packet.
       Tile 0 acknowledges its drain 500 cycles after the request, so node 0
       holds the DATA header, the wait ends with ``RETURN_MISSING``, and the
       five words of the error sequence (epoch 3) queue behind the held header
       while the error wait runs out. Run 2 for tile 1 reads ``EPOCH`` while node 0
       still holds, sees active 1 and pending 2, and takes epoch 3 for its
       reset sequence. Its CONFIG reaches the nodes when run 1's epoch 3 is
       active, so every node takes a loss of the stream source and retires
       the set, and its DATA packet is stale and dropped by the egress. Run 2
       ends with ERROR ``RETURN_MISSING`` on a healthy tile, which is then
       held off.
     - Moderate
     - A run's epochs continue after the last epoch that the block
       allocated, not after the network's active epoch, so they follow those
       of the runs before it in the stream (Epochs). The first run after
       reset still starts from ``EPOCH``.
     - ``sched_stale_epoch_c4``, ``sched_stale_epoch_c16`` and their 32-bit
       rows, the rewriter bench's stale-``EPOCH`` case, the proof
       ``cpn_sched_rewrite_epoch``. ``sched_integ_t6_epoch_c4`` runs the case
       on the network, but there node 0 released the header before run 2
       read ``EPOCH``, so it passes on the old design too
   * - T7
     - ``busy_o`` low no longer means that the network is free of the
       scheduler's words, but Integration rules still let software switch the
       tester multiplexer as soon as ``STATUS.BUSY`` is low. After run 1 of
       T6 ends, software hands the stream to the tester. The tester receives
       run 1's held DATA packet and its whole error sequence ahead of its own
       packets, and a tester that allocates its epoch from ``EPOCH`` as the
       scheduler does meets the collision of T6.
     - Moderate
     - Integration rules state that a run that ended with ERROR can leave
       words in the network, and that software then switches the multiplexer
       only after a reset of the network's bus domain.
     - a rule of use, not tested
   * - T8
     - Return checking says that words of an earlier run are taken for the
       marker only after 65,535 runs, across a scheduler reset, or when a
       DATA payload holds the three marker words in a row. The egress
       recomputes every frame CRC word, which is not payload. An earlier run
       whose frame ends in the SYNC code and a CONFIG header with a record
       count of 0 and a good check code (an image may carry any payload) has
       its frame CRC word, which covers the response bits, hold the later
       run's number in bits 31:16 in about one frame in 65,536. The later
       run takes those three words as its marker, frames and counts from
       there, and ends with ERROR (a bad CRC or extra packets) on a healthy
       tile.
     - Minor
     - The limit names any three returned words of an earlier run in a row
       outside its reset sequences, payload and frame CRC words alike.
     - a stated limit, not tested

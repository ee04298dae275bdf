    // a core joins again while the release of its last test is still running

    localparam bit [7:0] MarkRejoin = 8'h80;

    bit rejoin_watch_on;
    int unsigned rejoin_periods;
    int unsigned rejoin_period_last;
    int unsigned rejoin_configs;
    int unsigned rejoin_busy;
    int unsigned rejoin_resetting;
    int unsigned rejoin_carried;
    int unsigned rejoin_restored;
    int unsigned rejoin_window;
    int unsigned rejoin_faults;

    // the last marked rejoin and the tile as its header found it
    bit rejoin_open;
    bit rejoin_open_busy;
    bit rejoin_open_resetting;
    int unsigned rejoin_open_isolations;

    // every test in the order sent, and whether each marked rejoin was carried over
    bit test_shifts[$];
    bit test_marked[$];
    bit rejoin_kinds[$];

    // Handshake latencies of a tile in bus cycles, rise and fall of each acknowledge, in the
    // order drain, isolation, tile reset, OCC.
    function void fix_latencies(int unsigned core, int unsigned latency[8]);
      tile_knobs[core].drain_min = tile_cycles_for(latency[0]);
      tile_knobs[core].drain_max = tile_knobs[core].drain_min;
      tile_knobs[core].drain_fall = tile_cycles_for(latency[1]);
      tile_knobs[core].iso_min = tile_cycles_for(latency[2]);
      tile_knobs[core].iso_max = tile_knobs[core].iso_min;
      tile_knobs[core].iso_fall = tile_cycles_for(latency[3]);
      tile_knobs[core].reset_min = tile_cycles_for(latency[4]);
      tile_knobs[core].reset_max = tile_knobs[core].reset_min;
      tile_knobs[core].reset_fall = tile_cycles_for(latency[5]);
      // the OCC model runs at 3.3 ns
      tile_knobs[core].occ_rise = (latency[6] * 25) / 33;
      tile_knobs[core].occ_fall = (latency[7] * 25) / 33;
    endfunction

    function void send_idle(int unsigned cycles);
      transfer_t transfer;
      transfer.idle = 1'b1;
      repeat (cycles) tx_queue.push_back(transfer);
    endfunction

    // the CONFIG of a join, its header marked so the watcher sees when it reaches the port
    task send_rejoin_config(layout_t layout);
      int unsigned first;
      first = tx_queue.size();
      send_config(layout);
      tx_queue[first].mark = MarkRejoin;
    endtask

    function layout_t single_core_layout(bit [3:0] epoch, int unsigned core, mode_e mode, bit reload,
                                         int unsigned offset, int unsigned width,
                                         int unsigned frame_words);
      layout_t layout;
      layout = empty_layout(epoch, frame_words);
      set_field(layout, core, mode, reload, offset, width);
      return layout;
    endfunction

    // shift words among the first words of a test
    function int unsigned shift_words_of(mode_e mode, bit reload, int unsigned words);
      int unsigned length;
      int unsigned prefix;
      int unsigned rest;
      length = pattern_words(mode, reload);
      prefix = mask_words(mode, reload) + 6;
      rest = words % length;
      return (words / length) * ChainLength + ((rest > prefix) ? rest - prefix : 0);
    endfunction

    function void note_test(bit shifts, bit marked);
      test_shifts.push_back(shifts);
      test_marked.push_back(marked);
    endfunction

    function void watch_fail(string what);
      if (rejoin_faults == 0) check_fail(what);
      rejoin_faults++;
    endfunction

    // A marked rejoin is restored when the tile is isolated again before the next marked
    // CONFIG reaches the port, and carried over when it is not. The new isolation cannot rise
    // earlier, because the tile controller starts it only once the CONFIG is pending.
    function void close_rejoin(int unsigned core);
      int unsigned isolations;
      if (!rejoin_open) return;
      rejoin_open = 1'b0;
      isolations = tile_isolations[core] - rejoin_open_isolations;
      if (isolations == 0) begin
        rejoin_carried++;
        rejoin_kinds.push_back(1'b1);
        if (!rejoin_open_busy || rejoin_open_resetting) begin
          watch_fail($sformatf("rejoin %0d ran in the isolation of a test whose tile reset had begun",
                               rejoin_kinds.size()));
        end
      end else begin
        rejoin_restored++;
        rejoin_kinds.push_back(1'b0);
        if (rejoin_open_busy && !rejoin_open_resetting) rejoin_window++;
        if (isolations > 1) begin
          watch_fail($sformatf("rejoin %0d took %0d isolations", rejoin_kinds.size(), isolations));
        end
      end
    endfunction

    // The test request falls only when the slice has drained while no pending or active set
    // names the core. Each fall brings one tile reset, then the release of isolation and drain,
    // and the next test needs a new isolation. A test that joins before the drain keeps the
    // request up and runs in the same isolation, so no reset and no release come between.
    task watch_rejoin(int unsigned core);
      int unsigned isolations_seen;
      int unsigned resets_seen;
      bit iso_req_last;
      bit drain_req_last;
      bit busy;
      bit resetting;
      rejoin_watch_on = 1'b1;
      rejoin_periods = 0;
      rejoin_period_last = tile_isolations[core];
      rejoin_configs = 0;
      rejoin_busy = 0;
      rejoin_resetting = 0;
      rejoin_carried = 0;
      rejoin_restored = 0;
      rejoin_window = 0;
      rejoin_faults = 0;
      rejoin_open = 1'b0;
      test_shifts.delete();
      test_marked.delete();
      rejoin_kinds.delete();
      isolations_seen = tile_isolations[core];
      resets_seen = tile_resets[core];
      iso_req_last = vif.iso_req[core];
      drain_req_last = vif.drain_req[core];
      fork
        while (rejoin_watch_on) begin
          @(posedge vif.clk);

          // marked CONFIG at the port
          if (vif.in_valid && vif.in_ready && (vif.in_mark & MarkRejoin) != 0) begin
            close_rejoin(core);
            busy = !tile_quiet(core);
            resetting = vif.tile_rst_req[core] || tile_rst_ack_now[core] ||
                        (tile_resets[core] == tile_isolations[core] && busy);
            rejoin_configs++;
            rejoin_busy += busy;
            rejoin_resetting += resetting;
            rejoin_open = 1'b1;
            rejoin_open_busy = busy;
            rejoin_open_resetting = resetting;
            rejoin_open_isolations = tile_isolations[core];
          end

          // one tile reset per isolation
          if (tile_isolations[core] != isolations_seen) begin
            if (tile_isolations[core] != tile_resets[core] + 1) begin
              watch_fail($sformatf("core %0d isolation %0d began after %0d tile resets",
                                   core, tile_isolations[core], tile_resets[core]));
            end
            isolations_seen = tile_isolations[core];
          end
          if (tile_resets[core] != resets_seen) begin
            if (tile_resets[core] != tile_isolations[core]) begin
              watch_fail($sformatf("core %0d tile reset %0d in isolation %0d", core,
                                   tile_resets[core], tile_isolations[core]));
            end
            resets_seen = tile_resets[core];
          end

          // release only behind the tile reset
          if (((iso_req_last && !vif.iso_req[core]) || (drain_req_last && !vif.drain_req[core])) &&
              tile_resets[core] != tile_isolations[core]) begin
            watch_fail($sformatf("core %0d isolation or drain released in isolation %0d before its tile reset",
                                 core, tile_isolations[core]));
          end
          iso_req_last = vif.iso_req[core];
          drain_req_last = vif.drain_req[core];

          // shifts only inside an isolation that has not been reset
          if (vif.scan_en[core] && vif.shift[core]) begin
            if (tile_isolations[core] != rejoin_period_last) begin
              rejoin_periods++;
              rejoin_period_last = tile_isolations[core];
            end
            if (tile_resets[core] + 1 != tile_isolations[core]) begin
              watch_fail($sformatf("core %0d shifts after %0d tile resets in isolation %0d",
                                   core, tile_resets[core], tile_isolations[core]));
            end
          end
        end
      join_none
    endtask

    // Tests joined by a carried-over rejoin share an isolation, every other test has its own.
    task expect_isolations(int unsigned core);
      int unsigned tests;
      int unsigned groups;
      int unsigned periods;
      int unsigned kind;
      int unsigned shifting;
      bit carried;
      bit group_shifts;
      close_rejoin(core);
      rejoin_watch_on = 1'b0;
      tests = model.core[core].tests_started;
      groups = 0;
      periods = 0;
      kind = 0;
      shifting = 0;
      group_shifts = 1'b0;
      foreach (test_shifts[i]) begin
        carried = 1'b0;
        if (test_marked[i]) begin
          if (kind < rejoin_kinds.size()) carried = rejoin_kinds[kind];
          kind++;
        end
        if (i == 0 || !carried) begin
          groups++;
          periods += group_shifts;
          group_shifts = 1'b0;
        end
        group_shifts |= test_shifts[i];
        shifting += test_shifts[i];
      end
      periods += group_shifts;

      $display("%s: %0d tests, %0d with shifts, %0d isolations, %0d tile resets, %0d rejoins, %0d carried over, %0d restored, %0d of them in the restore window, %0d before the tile was idle, %0d in its tile reset or later, %0d captures checked",
               test_name, tests, shifting, tile_isolations[core], tile_resets[core], rejoin_configs,
               rejoin_carried, rejoin_restored, rejoin_window, rejoin_busy, rejoin_resetting,
               model.core[core].captures_checked);
      require(test_shifts.size() == tests,
              $sformatf("%0d tests sent, %0d started", test_shifts.size(), tests));
      require(kind == rejoin_kinds.size() && kind == rejoin_configs,
              $sformatf("%0d marked tests sent, %0d rejoins judged, %0d seen", kind,
                        rejoin_kinds.size(), rejoin_configs));
      require(rejoin_periods == periods,
              $sformatf("tests with shifts ran in %0d isolations, %0d expected", rejoin_periods,
                        periods));
      require(tile_isolations[core] == groups && tile_resets[core] == groups,
              $sformatf("%0d isolations and %0d tile resets, %0d expected for %0d tests with %0d carried over",
                        tile_isolations[core], tile_resets[core], groups, tests, rejoin_carried));
    endtask

    // Core 0 runs a first test to its end. Each round then joins it, leaves, and joins again
    // a few idle cycles behind the leaving layout at one word per cycle, so the new request
    // meets the end of the test before. The idle cycles before the leaving layout step from
    // none to three, which moves the new request across the drain of the core slice. From one
    // idle cycle on, the request must have fallen and the rejoin must reach the port before
    // the tile reset begins, which is where a grant of the test before can still be high.
    task test_rejoin_stale_permit(bit wide);
      localparam int unsigned Offsets = 4;
      int unsigned latency[8];
      int unsigned width;
      int unsigned frames;
      int unsigned gap;
      int unsigned isolations;
      int unsigned resets;
      int unsigned window;
      bit carried;
      string kind;
      layout_t layout;
      if (wide) begin
        latency = '{17, 6, 19, 25, 9, 32, 13, 13};
        width = 64;
        frames = 2;
        gap = 7;
      end else begin
        latency = '{12, 10, 26, 11, 34, 19, 16, 24};
        width = 40;
        frames = 3;
        gap = 2;
      end
      fix_latencies(0, latency);
      ready_percent = 70;
      start_link();
      watch_rejoin(0);

      // first test, run out and restored
      layout = single_core_layout(take_epoch(), 0, ModeStream, 1'b0, 0, 16, 1);
      streams[0] = new(ModeStream, 1'b0);
      send_config(layout);
      send_data(layout, streams, 3, 3);
      note_test(shift_words_of(ModeStream, 1'b0, 3 * 2) > 0, 1'b0);
      layout = empty_layout(take_epoch(), 1);
      send_config(layout);
      send_data(layout, streams, 1, 1);
      wait_egress_idle();
      wait_idle_tile(0, "the first test");

      ready_percent = 100;
      valid_percent = 100;
      for (int offset = 0; offset < Offsets; offset++) begin
        // join, leave and join again
        isolations = tile_isolations[0];
        resets = tile_resets[0];
        window = rejoin_window;
        layout = single_core_layout(take_epoch(), 0, ModeStream, 1'b0, 0, width, 3);
        streams[0] = new(ModeStream, 1'b0);
        send_config(layout);
        send_data(layout, streams, frames, frames);
        note_test(shift_words_of(ModeStream, 1'b0, frames * width / 8) > 0, 1'b0);
        send_idle(offset);
        layout = empty_layout(take_epoch(), 1);
        send_config(layout);
        send_data(layout, streams, 1, 1);
        send_idle(gap);
        layout = single_core_layout(take_epoch(), 0, ModeStream, 1'b0, 0, 16, 1);
        streams[0] = new(ModeStream, 1'b0);
        send_rejoin_config(layout);
        send_data(layout, streams, 40, 40);
        note_test(shift_words_of(ModeStream, 1'b0, 40 * 2) > 0, 1'b1);
        wait_egress_idle();
        check_registers($sformatf("%0d idle cycles before the leaving layout, the rejoined test",
                                  offset));
        require(rejoin_busy == offset + 1,
                $sformatf("%0d idle cycles before the leaving layout: the rejoin found the tile idle",
                          offset));

        // leave, and start the next round from a restored tile
        layout = empty_layout(take_epoch(), 1);
        send_config(layout);
        send_data(layout, streams, 1, 1);
        wait_egress_idle();
        wait_idle_tile(0, "the rejoined test");
        check_registers($sformatf("%0d idle cycles before the leaving layout, the end", offset));
        close_rejoin(0);
        carried = rejoin_kinds[$];
        kind = carried ? "carried over" : "restored";
        $display("%s: %0d idle cycles before the leaving layout, rejoin %s", test_name, offset, kind);
        if (offset > 0) begin
          require(rejoin_window == window + 1,
                  $sformatf("%0d idle cycles before the leaving layout: the rejoin missed the restore window",
                            offset));
        end
        require(tile_isolations[0] == isolations + 2 - carried &&
                tile_resets[0] == resets + 2 - carried,
                $sformatf("%0d idle cycles before the leaving layout: %0d isolations and %0d tile resets for two tests, %0d carried over",
                          offset, tile_isolations[0] - isolations, tile_resets[0] - resets, carried));
        apb_write(core_reg(0, CoreStatus), StatusSticky | 32'h1);
      end
      finish_model();
      check_registers();
      expect_isolations(0);
      require(model.core[0].tests_started == 1 + 2 * Offsets,
              $sformatf("%0d tests started on core 0", model.core[0].tests_started));
      require(rejoin_configs == Offsets, $sformatf("%0d rejoins seen", rejoin_configs));
      expect_captures(0, 2 * Offsets);
      expect_restored(0);
    endtask

    // Core 0 joins and leaves again and again with random fields and handshake latencies.
    // The leaving layout follows the last DATA packet within a few idle cycles or after the
    // egress has drained, and the next CONFIG follows it after 0 to 8 idle cycles. Both kinds
    // of rejoin must occur, carried over and restored with the header ahead of the tile reset.
    task test_rejoin_random();
      int unsigned latency[8];
      int unsigned rounds;
      int unsigned words;
      int unsigned size;
      int unsigned offset;
      int unsigned frames;
      mode_e mode;
      bit reload;
      layout_t layout;
      if (!$value$plusargs("rounds=%d", rounds)) rounds = 40;
      ready_percent = random_range(60, 100);
      valid_percent = 100;
      start_link();
      watch_rejoin(0);
      for (int r = 0; r < rounds; r++) begin
        for (int i = 0; i < 8; i++) latency[i] = random_range(2, 40);
        fix_latencies(0, latency);

        mode = ($urandom % 3 == 0) ? ModeCompare : ModeStream;
        reload = $urandom % 2;
        size = (mode == ModeCompare) ? 24 * random_range(1, 3) : 8 * random_range(1, 8);
        offset = random_range(0, 40);
        layout = single_core_layout(take_epoch(), 0, mode, reload, offset, size,
                                    (offset + size + 31) / 32 + random_range(0, 1));
        streams[0] = new(mode, reload);
        words = random_range(2, 90);
        frames = (words * word_bits(mode) + size - 1) / size;
        if (r == 0) send_config(layout);
        else send_rejoin_config(layout);
        send_data(layout, streams, frames, random_range(1, 8));
        note_test(shift_words_of(mode, reload, frames * (size / word_bits(mode))) > 0, r > 0);

        if ($urandom % 4 == 0) wait_egress_idle();
        else send_idle(random_range(0, 3));
        layout = empty_layout(take_epoch(), 1);
        send_config(layout);
        send_data(layout, streams, 1, 1);
        send_idle(random_range(0, 8));

        // the next round is queued before the last transfers of this one leave
        while (tx_queue.size() > 4) @(posedge vif.clk);
      end
      finish_model();
      check_registers();
      expect_isolations(0);
      require(model.core[0].tests_started == rounds,
              $sformatf("%0d tests started for %0d rounds", model.core[0].tests_started, rounds));
      require(rejoin_configs == rounds - 1, $sformatf("%0d rejoins seen", rejoin_configs));
      require(rejoin_busy >= rounds / 2,
              $sformatf("%0d of %0d rejoins found the tile busy", rejoin_busy, rejoin_configs));
      require(rejoin_carried > 0, "no rejoin was carried over");
      require(rejoin_window > 0, "no restored rejoin reached the port ahead of the tile reset");
      require(model.core[0].captures_checked > 0, "no capture was checked");
      expect_restored(0);
    endtask

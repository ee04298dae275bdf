    // one-byte stream fields on byte boundaries at 8-bit width, so each field lies in one
    // bus transfer, in both payload words of a frame and beside a three-transfer field
    task test_byte_fields();
      layout_t next;
      ready_percent = 75;
      valid_percent = 85;
      start_link();
      set_width(8);
      layout_now = empty_layout(4'd1, 1);
      set_field(layout_now, 0, ModeStream, 1'b0, 8, 8);
      set_field(layout_now, num_cores - 1, ModeStream, 1'b1, 24, 8);
      new_streams(layout_now, 2);
      send_config(layout_now);
      send_data(layout_now, streams, frames_for(layout_now, num_cores, streams), 8);

      // core 0 moves to the second payload word, the last core becomes a compare field
      next = empty_layout(4'd2, 2);
      set_field(next, 0, ModeStream, 1'b0, 32, 8);
      set_field(next, num_cores - 1, ModeCompare, 1'b0, 40, 24);
      streams[0].words.delete();
      streams[0].add_patterns(1);
      streams[num_cores-1] = new(ModeCompare, 1'b0);
      streams[num_cores-1].add_patterns(2);
      send_config(next);
      send_data(next, streams, frames_for(next, num_cores, streams), 6);
      layout_now = next;

      // the same layout at 16-bit width, then back to 8 for the last pattern
      set_width(16);
      for (int c = 0; c < num_cores; c++) begin
        if (layout_now.field[c].mode != ModeOff) streams[c].add_patterns(1);
      end
      send_data(layout_now, streams, frames_for(layout_now, num_cores, streams), 5);
      set_width(8);
      for (int c = 0; c < num_cores; c++) begin
        if (layout_now.field[c].mode != ModeOff) streams[c].add_patterns(1);
      end
      send_data(layout_now, streams, frames_for(layout_now, num_cores, streams), 7);
      set_width(32);
      stop_all(4'd3);
      finish_model();
      check_registers();
      expect_captures(0, 4);
      expect_captures(num_cores - 1, 5);
      for (int c = 0; c < num_cores; c++) expect_restored(c);
    endtask

    // An accepted launch with the empty DATA packet behind a long DATA packet, while the egress
    // takes a transfer only now and then, so the launched words wait at the ingress for room
    // in node 0. LAUNCH_STATUS and EPOCH follow the model, no launched word leaves the egress,
    // and the launched layout then runs with every egress word checked.
    task test_launch_backpressure();
      layout_t tester;
      layout_t launched;
      bit [31:0] words[$];
      bit [31:0] expected;
      ready_percent = 85;
      valid_percent = 100;
      launch_checks = 0;
      start_link();
      tester = spread_layout(4'd1, ModeStream, 1'b0, 32, 0);
      new_streams(tester, 2);
      send_config(tester);
      send_data(tester, streams, frames_for(tester, num_cores, streams), 8);
      wait_egress_idle();
      launched = launch_layout(4'hC, 24, 1'b1);
      stage_layout(launched);
      expect_staged(launched, "staged");

      // the nodes fill with one long packet while the egress nearly stops
      ready_percent = 2;
      for (int c = 0; c < num_cores; c++) streams[c].add_patterns(6);
      send_data(tester, streams, frames_for(tester, num_cores, streams), 64);
      wait_tx_idle();
      launch_words(words, launched, 1'b1);
      launch_write(RegLaunch, LaunchStart | LaunchAppend, 1'b0);
      expected = model.launch(words);
      launch_expect(RegLaunchStatus, StatusOutstanding, 32'h1, "outstanding behind a full network");
      wait_cycles(2000);
      ready_percent = 85;
      wait_launch_done("launch behind a full network");
      launch_expect(RegLaunchStatus, expected, 32'hF, "LAUNCH_STATUS");
      require(expected == StatusAccepted, "the launch behind a full network was not expected to be accepted");
      wait_egress_idle();
      wait_epoch_active(4'hC, "after the launch");
      expect_launch_registers("after the launch");

      // the launched layout runs
      for (int c = 0; c < num_cores; c++) begin
        if (launched.field[c].mode != tester.field[c].mode ||
            launched.field[c].reload != tester.field[c].reload) begin
          streams[c] = new(launched.field[c].mode, launched.field[c].reload);
        end
        streams[c].words.delete();
        streams[c].add_patterns(2);
      end
      send_data(launched, streams, frames_for(launched, num_cores, streams), 4);
      stop_all(4'd2);
      finish_model();
      check_registers();
      expect_launch_registers("end");
      for (int c = 0; c < num_cores; c++) begin
        expect_captures(c, 2);
        expect_restored(c);
      end
      end_launch_test();
    endtask

    // A join of the last core is withdrawn before its fabric answers the drain request: a
    // second CONFIG without the core replaces the pending layout. The controller releases the
    // drain once it is acknowledged, with no isolation, tile reset or refusal, the field passes
    // unchanged, and a later join is granted.
    int unsigned drain_falls;

    task test_join_withdrawn();
      layout_t joining;
      layout_t withdrawn;
      int unsigned last;
      int unsigned waited;
      int unsigned isolations;
      int unsigned resets;
      last = num_cores - 1;
      ready_percent = 90;
      tile_knobs[last].drain_min = 1200;
      tile_knobs[last].drain_max = 1500;
      start_link();
      layout_now = spread_layout(4'd1, ModeStream, 1'b1, 32, 0);
      layout_now.field[last].mode = ModeOff;
      new_streams(layout_now, 2);
      send_config(layout_now);
      send_data(layout_now, streams, 10, 5);
      wait_tx_idle();
      isolations = tile_isolations[last];
      resets = tile_resets[last];

      // the pending layout names the core, so its tile is asked to drain
      joining = spread_layout(4'd2, ModeStream, 1'b1, 32, 0);
      send_config(joining);
      wait_tx_idle();
      waited = 0;
      while (!vif.drain_req[last] && waited < 2000) begin
        @(posedge vif.clk);
        waited++;
      end
      require(vif.drain_req[last], "no drain request for the pending join");
      // the drain request may fall only with its acknowledge seen high
      fork
        begin
          bit was_up;
          was_up = 1'b1;
          drain_falls = 0;
          repeat (12000) begin
            @(posedge vif.clk);
            if (was_up && !vif.drain_req[last]) begin
              drain_falls++;
              if (!vif.drain_ack[last]) check_fail("the drain request fell before its acknowledge");
            end
            was_up = vif.drain_req[last];
          end
        end
      join_none
      withdrawn = layout_now;
      withdrawn.epoch = 4'd3;
      send_config(withdrawn);
      send_data(withdrawn, streams, 10, 5);
      wait_egress_idle();
      check_registers();
      waited = 0;
      while ((vif.drain_req[last] || vif.drain_ack[last]) && waited < 10000) begin
        @(posedge vif.clk);
        waited++;
      end
      expect_restored(last);
      require(!vif.drain_ack[last], "the drain was never released");
      require(drain_falls == 1, $sformatf("%0d falls of the drain request", drain_falls));
      require(tile_isolations[last] == isolations, "the withdrawn join isolated the tile");
      require(tile_resets[last] == resets, "the withdrawn join reset the tile");
      expect_core_status(last, "after the withdrawn join");

      // a new join is granted
      tile_knobs[last].drain_min = 2;
      tile_knobs[last].drain_max = 12;
      layout_now = withdrawn;
      joining.epoch = 4'd4;
      streams[last] = new(ModeStream, 1'b1);
      streams[last].add_patterns(2);
      send_config(joining);
      send_data(joining, streams, frames_for(joining, num_cores, streams), 5);
      stop_all(4'd5);
      finish_model();
      check_registers();
      expect_captures(last, 2);
      for (int c = 0; c < num_cores; c++) expect_restored(c);
    endtask

    // The last core's OCC never answers. Its capture times out, the layout then drops the
    // core, and the restore waits in the quiesce step past the reset timeout, which sets
    // RESTORE_TIMEOUT and keeps the tile isolated. A join in that time is refused at once.
    // Once the OCC answers, the tile is restored and a new join is granted.
    task test_quiesce_timeout();
      layout_t leave;
      layout_t rejoin;
      bit [RegAddrW-1:0] status_address;
      int unsigned last;
      int unsigned waited;
      last = num_cores - 1;
      status_address = RegCoreBase + RegAddrW'(last * 'h100) + CoreStatus;
      ready_percent = 90;
      tile_knobs[last].occ_dead = 1'b1;
      model.core[last].capture_dead = 1'b1;
      start_link();
      layout_now = spread_layout(4'd1, ModeStream, 1'b0, 32, 0);
      new_streams(layout_now, 2);
      send_config(layout_now);
      send_data(layout_now, streams, frames_for(layout_now, num_cores, streams), 4);
      wait_egress_idle(200000);
      wait_cycles(100);
      check_registers();
      require(model.core[last].occ_timeout, "no capture timeout was predicted");

      // the core leaves, and the quiesce step waits on the open OCC request
      leave = layout_now;
      leave.epoch = 4'd2;
      leave.field[last].mode = ModeOff;
      for (int c = 0; c < last; c++) streams[c].add_patterns(1);
      send_config(leave);
      send_data(leave, streams, frames_for(leave, num_cores, streams), 4);
      wait_egress_idle();
      wait_cycles(1500);
      model.core[last].restore_timeout = 1'b1;
      model.core[last].phase = PhaseRestore;
      expect_core_status(last, "RESTORE_TIMEOUT after the quiesce step");
      require(vif.iso_req[last] && vif.drain_req[last] && vif.occ_req[last],
              "the tile was released while its OCC request is open");

      // the timeout is reported once, so the cleared bit stays clear while the wait goes on
      apb_write(status_address, 32'h8);
      wait_cycles(200);
      expect_core_status(last, "RESTORE_TIMEOUT reported twice for one wait");

      // a join while the restore has timed out is refused within a few cycles
      rejoin = layout_now;
      rejoin.epoch = 4'd3;
      streams[last] = new(ModeStream, 1'b0);
      streams[last].add_patterns(1);
      for (int c = 0; c < last; c++) streams[c].add_patterns(1);
      model.refuse_join[last] = 1'b1;
      send_config(rejoin);
      send_data(rejoin, streams, frames_for(rejoin, num_cores, streams), 4);
      wait_egress_idle(3000);
      wait_cycles(50);
      check_registers();
      require(model.core[last].refused, "the join was not refused");
      require(vif.iso_req[last] && !vif.scan_en[last], "the refused tile left isolation or scanned");
      expect_core_status(last, "RESTORE_TIMEOUT after the refused join");

      // the late OCC acknowledge ends the restore
      tile_knobs[last].occ_dead = 1'b0;
      model.refuse_join[last] = 1'b0;
      waited = 0;
      while ((vif.iso_req[last] || vif.iso_ack[last] || vif.drain_req[last]) && waited < 20000) begin
        @(posedge vif.clk);
        waited++;
      end
      expect_restored(last);
      wait_cycles(4);
      model.core[last].phase = PhaseIdle;
      apb_write(status_address, 32'hF);
      model.core[last].capture_dead = 1'b0;
      expect_core_status(last, "after the clear");

      // a layout without the core ends the refusal, and the next join is granted
      leave.epoch = 4'd4;
      for (int c = 0; c < last; c++) streams[c].add_patterns(1);
      send_config(leave);
      send_data(leave, streams, frames_for(leave, num_cores, streams), 4);
      rejoin.epoch = 4'd5;
      streams[last] = new(ModeStream, 1'b0);
      streams[last].add_patterns(2);
      for (int c = 0; c < last; c++) streams[c].add_patterns(1);
      send_config(rejoin);
      send_data(rejoin, streams, frames_for(rejoin, num_cores, streams), 4);
      stop_all(4'd6);
      finish_model();
      check_registers();
      expect_captures(last, 2);
      for (int c = 0; c < num_cores; c++) expect_restored(c);
    endtask

    // An LBIST run on core 0 whose fabric never answers the drain request. The tile
    // controller refuses at the drain timeout, the run ends with done, pass low and a zero
    // signature, and the tile is never isolated, reset, shifted or captured. Once the fabric
    // answers, the drain is released and a run on the same core passes.
    task test_lbist_tile_refused();
      lbist_case_t cases[$];
      bit [31:0] status;
      int unsigned isolations;
      int unsigned resets;
      int unsigned captures;
      longint shifts;
      int unsigned polls;
      if (!lbist_cases_from_args(cases)) return;
      ready_percent = 80;
      tile_knobs[0].drain_never = 1'b1;
      start_link();
      lbist_load(0, cases[0], cases[0].signature);
      isolations = tile_isolations[0];
      resets = tile_resets[0];
      captures = tile_captures[0];
      shifts = tile_shifts[0];
      watch_drain();
      apb_write(core_reg(0, CoreLbistCtrl), 32'h1);
      polls = 0;
      do begin
        wait_cycles(100);
        apb_read(core_reg(0, CoreStatus), status);
        polls++;
      end while (!status[StatusLbistDone] && polls < 100);
      require(status[StatusLbistDone], "LBIST done never set after the refusal");
      lbist_model_done(0, 1'b0);
      model.core[0].refused = 1'b1;
      require(status[1] && !status[StatusLbistPass] && !status[StatusLbistBusy] &&
              !status[StatusLbistRefused],
              $sformatf("CORE_STATUS(0) %h after the refused run", status));
      lbist_check_signature(0, 64'h0, "refused run");
      require(drain_seen[0], "no drain request for the run");
      require(vif.drain_req[0], "the drain request fell before its acknowledge");
      require(tile_isolations[0] == isolations && tile_resets[0] == resets &&
              tile_captures[0] == captures && tile_shifts[0] == shifts,
              "the refused run isolated, reset, shifted or captured the tile");

      // the late drain acknowledge releases the tile, and the next run passes
      tile_knobs[0].drain_never = 1'b0;
      wait_tile_restored(0);
      drain_watch_on = 1'b0;
      apb_read(core_reg(0, CoreStatus), status);
      require(status_owner(status) == 0, $sformatf("owner %0d after the refused run", status_owner(status)));
      expect_core_status(0, "after the refused run");
      apb_write(core_reg(0, CoreStatus), 32'h7 | (32'(1) << StatusLbistDone));
      lbist_run_checked(0, cases[0], cases[0].signature);
      stream_smoke(4'd1);
      finish_model();
      check_registers();
      for (int c = 0; c < num_cores; c++) expect_captures(c, 2);
    endtask

    // epoch losses

    longint quiet_shifts[MaxCores];
    int unsigned quiet_captures[MaxCores];
    int unsigned quiet_resets[MaxCores];
    int unsigned quiet_stale;
    int unsigned loss_checks;

    // The same modes and mask reloads in every variant, so a core keeps its test across the
    // layouts. Variants 1 and 2 share their frame length and differ in the fields.
    function layout_t loss_layout(bit [3:0] epoch, int unsigned variant);
      layout_t layout;
      int unsigned last;
      last = num_cores - 1;
      case (variant)
        0: begin
          layout = empty_layout(epoch, 3);
          set_field(layout, 0, ModeStream, 1'b1, 0, 32);
          set_field(layout, last, ModeCompare, 1'b0, 40, 48);
        end
        1: begin
          layout = empty_layout(epoch, 2);
          set_field(layout, 0, ModeStream, 1'b1, 8, 16);
          set_field(layout, last, ModeCompare, 1'b0, 32, 24);
        end
        default: begin
          layout = empty_layout(epoch, 2);
          set_field(layout, 0, ModeStream, 1'b1, 0, 8);
          set_field(layout, last, ModeCompare, 1'b0, 16, 48);
        end
      endcase
      return layout;
    endfunction

    // a DATA packet that no core may take, so it uses no stream words
    task send_stale_data(bit [3:0] epoch, int unsigned frame_words, int unsigned frames);
      bit [31:0] payload[$];
      bit [31:0] words[$];
      for (int i = 0; i < frame_words * frames; i++) payload.push_back($urandom);
      data_packet(words, epoch, frame_words, payload);
      send_words(words);
    endtask

    // a packet whose header fails its check code, then the SYNC that ends the search
    task send_broken(bit [31:0] words[$]);
      words[0] = words[0] ^ 32'h0000_0001;
      send_words(words);
      send_sync();
    endtask

    // a broken DATA header with no SYNC behind it, so the ingress is left searching
    task send_unsynced(layout_t layout);
      bit [31:0] payload[$];
      bit [31:0] words[$];
      for (int i = 0; i < layout.frame_words; i++) payload.push_back($urandom);
      data_packet(words, layout.epoch, layout.frame_words, payload);
      words[0] = words[0] ^ 32'h0000_0001;
      send_words(words);
      wait_tx_idle();
    endtask

    task send_config_broken(layout_t layout);
      bit [31:0] words[$];
      config_packet(words, layout, num_cores);
      send_broken(words);
    endtask

    task send_data_broken(layout_t layout, int unsigned frames);
      bit [31:0] payload[$];
      bit [31:0] words[$];
      for (int i = 0; i < layout.frame_words * frames; i++) payload.push_back($urandom);
      data_packet(words, layout.epoch, layout.frame_words, payload);
      send_broken(words);
    endtask

    // tile counters once everything sent has left and any capture is over
    task quiet_begin();
      wait_egress_idle();
      wait_cycles(600);
      for (int c = 0; c < num_cores; c++) begin
        quiet_shifts[c] = tile_shifts[c];
        quiet_captures[c] = tile_captures[c];
        quiet_resets[c] = tile_resets[c];
      end
      quiet_stale = model.stale_count;
    endtask

    // No chain bit moved since quiet_begin, and the tiles of active cores stayed isolated. A
    // tile prepared for a dropped join is restored with a tile reset, so an off core may reset.
    task quiet_end(string what, int unsigned stale_packets);
      wait_egress_idle();
      wait_cycles(600);
      for (int c = 0; c < num_cores; c++) begin
        if (tile_shifts[c] != quiet_shifts[c] || tile_captures[c] != quiet_captures[c] ||
            (model.core_on[c] && tile_resets[c] != quiet_resets[c])) begin
          check_fail($sformatf("%s: tile %0d moved (%0d shifts, %0d captures, %0d resets)", what,
                               c, tile_shifts[c] - quiet_shifts[c],
                               tile_captures[c] - quiet_captures[c],
                               tile_resets[c] - quiet_resets[c]));
        end
        if (model.core_on[c] && !(vif.iso_req[c] && vif.iso_ack[c])) begin
          check_fail($sformatf("%s: tile %0d of an active core is not isolated", what, c));
        end
      end
      require(model.stale_count == quiet_stale + stale_packets,
              $sformatf("%s: the model judged %0d packets stale, the test sent %0d stale", what,
                        model.stale_count - quiet_stale, stale_packets));
      loss_checks++;
    endtask

    // ERR with bit 11, EPOCH with bit 5, and the interrupt of bit 11 alone
    task check_loss_registers(string what);
      bit [31:0] errors;
      errors = model.err_register();
      apb_expect(RegErr, errors, 32'hFFFF_FFFF, {what, ": ERR"});
      apb_expect(RegEpoch, model.epoch_register(), 32'hFFFF_FFFF, {what, ": EPOCH"});
      apb_expect(RegStaleCount, model.stale_count, 32'hFFFF_FFFF, {what, ": STALE_CNT"});
      apb_write(RegIrqEn, 32'h1 << ErrLayoutLost);
      wait_cycles(8);
      if (vif.irq !== errors[ErrLayoutLost]) begin
        check_fail($sformatf("%s: irq_o %b with ERR bit 11 %b enabled alone", what, vif.irq,
                             errors[ErrLayoutLost]));
      end
      apb_write(RegIrqEn, 32'h0);
      loss_checks++;
    endtask

    task clear_layout_lost();
      apb_write(RegErr, 32'h1 << ErrLayoutLost);
      model.layout_lost = 1'b0;
    endtask

    // Every tile's chains against the model once the stream is quiet, including the shifts
    // that no capture has checked yet. The tile's snapshot arrives as a resync record.
    task check_chains_now(string what);
      tile_record_t record;
      wait_egress_idle();
      wait_cycles(600);
      for (int c = 0; c < num_cores; c++) begin
        while (model.core[c].words.size() > 0) model.core[c].execute_word();
        model.core[c].consume_records();
        tile_resync_request[c] = 1'b1;
      end
      wait_cycles(4);
      for (int c = 0; c < num_cores; c++) begin
        if (model.core[c].in_error || model.core[c].blind) continue;
        if (model.core[c].records.size() != 1 || model.core[c].records[0].kind != TileResync) begin
          check_fail($sformatf("%s: core %0d: %0d tile records where the snapshot alone was due",
                               what, c, model.core[c].records.size()));
          continue;
        end
        record = model.core[c].records.pop_front();
        if (record.shifts != model.core[c].shifts_done) begin
          check_fail($sformatf("%s: tile %0d made %0d shifts, model %0d", what, c, record.shifts,
                               model.core[c].shifts_done));
        end else if (record.prior != model.core[c].chains) begin
          check_fail($sformatf("%s: tile %0d chains: %s", what, c,
                               state_diff(model.core[c].chains, record.prior)));
        end
      end
      loss_checks++;
    endtask

    // layout A in force, the cores part of the way into their tests
    task loss_start(int unsigned patterns = 4);
      ready_percent = 85;
      valid_percent = 90;
      loss_checks = 0;
      start_link();
      layout_now = loss_layout(4'd1, 0);
      new_streams(layout_now, patterns);
      send_config(layout_now);
      send_data(layout_now, streams, 24, 4);
    endtask

    // a new layout of the source picks the tests up where they stopped
    task loss_resume(bit [3:0] epoch, int unsigned variant, int unsigned frames);
      layout_now = loss_layout(epoch, variant);
      send_config(layout_now);
      send_data(layout_now, streams, frames, 4);
    endtask

    task loss_finish(bit [3:0] stop_epoch);
      send_data(layout_now, streams, frames_for(layout_now, num_cores, streams), 4);
      check_chains_now("before the cores leave");
      stop_all(stop_epoch);
      finish_model();
      check_registers();
      check_loss_registers("end");
      expect_captures(0, 3);
      expect_captures(num_cores - 1, 3);
      for (int c = 0; c < num_cores; c++) expect_restored(c);
      $display("%s: %0d loss checks, %0d losses, %0d retired, %0d pending dropped", test_name,
               loss_checks, model.losses, model.retirements, model.drops);
      require(model.retirements > 0, "no active set was retired");
    endtask

    // a good CONFIG E2, then its replacement lost to a bad CRC word, then to a header error
    task test_epoch_lost_replacement();
      layout_t meant;
      loss_start();
      layout_now = loss_layout(4'd2, 1);
      send_config(layout_now);
      quiet_begin();
      check_loss_registers("E2 pending");
      require(model.pending.valid && model.pending.epoch == 4'd2, "CONFIG E2 is not pending");

      meant = loss_layout(4'd2, 2);
      send_config(meant, 1'b1);
      send_stale_data(4'd2, meant.frame_words, 3);
      send_stale_data(4'd1, 3, 2);
      send_stale_data(4'd1, 4, 1);
      quiet_end("bad CRC", 3);
      require(!model.pending.valid && model.active.retired, "the bad CRC lost nothing");
      require(!model.err[ErrLayout], "a retired set raised a layout mismatch");
      check_loss_registers("bad CRC");
      clear_layout_lost();
      check_loss_registers("ERR bit 11 cleared");

      // the source starts over with a new epoch
      loss_resume(4'd3, 1, 12);
      layout_now = loss_layout(4'd4, 2);
      send_config(layout_now);
      quiet_begin();
      meant = loss_layout(4'd4, 1);
      send_config_broken(meant);
      send_stale_data(4'd4, meant.frame_words, 2);
      send_stale_data(4'd3, meant.frame_words, 2);
      quiet_end("header error in the replacement", 2);
      require(model.err[ErrHeader], "no header error");
      require(!model.pending.valid && model.active.retired && model.active.epoch == 4'd3,
              "the header error lost nothing");
      check_loss_registers("header error");

      loss_resume(4'd5, 1, 10);
      loss_finish(4'd6);
    endtask

    // an accepted CONFIG with the active epoch, then DATA of that epoch
    task test_epoch_active_config();
      layout_t again;
      loss_start();
      quiet_begin();
      again = loss_layout(4'd1, 1);
      send_config(again);
      send_stale_data(4'd1, 3, 2);
      send_stale_data(4'd1, again.frame_words, 2);
      quiet_end("CONFIG with the active epoch", 2);
      require(model.err[ErrCfgEpoch] && model.active.retired, "the active set was not retired");
      check_loss_registers("CONFIG with the active epoch");
      clear_layout_lost();

      // the retired epoch commits nothing and finds nothing left to lose
      quiet_begin();
      send_config(again);
      send_stale_data(4'd1, again.frame_words, 1);
      quiet_end("CONFIG with the retired epoch", 1);
      require(!model.layout_lost && !model.pending.valid, "the retired epoch was committed");
      check_loss_registers("CONFIG with the retired epoch");

      loss_resume(4'd2, 1, 12);
      loss_finish(4'd3);
    endtask

    // two CONFIG packets lost in a row bring the source back to the active epoch
    task test_epoch_lost_wraps_active();
      layout_t meant;
      loss_start();
      quiet_begin();
      send_config(loss_layout(4'd2, 1), 1'b1);
      send_stale_data(4'd2, 2, 2);
      meant = loss_layout(4'd1, 1);
      send_config(meant, 1'b1);
      send_stale_data(4'd1, meant.frame_words, 2);
      send_stale_data(4'd1, 3, 2);
      quiet_end("two lost CONFIG packets", 3);
      require(model.losses >= 3 && model.active.retired && model.active.epoch == 4'd1,
              "the lost packets retired nothing");
      check_loss_registers("two lost CONFIG packets");

      // the same with the last CONFIG good: an accepted packet with the retired epoch
      clear_layout_lost();
      quiet_begin();
      send_config(loss_layout(4'd2, 2), 1'b1);
      send_config(meant);
      send_stale_data(4'd1, meant.frame_words, 2);
      quiet_end("good CONFIG with the retired epoch", 1);
      require(model.err[ErrCfgEpoch] && !model.pending.valid, "CONFIG E1 was committed");
      check_loss_registers("good CONFIG with the retired epoch");

      loss_resume(4'd3, 1, 12);
      loss_finish(4'd4);
    endtask

    // a header error and the SYNC search, then DATA of the old active epoch
    task test_epoch_header_sync();
      layout_t old;
      loss_start();
      old = layout_now;
      quiet_begin();
      send_data_broken(old, 2);
      send_stale_data(4'd1, old.frame_words, 3);
      quiet_end("header error in DATA", 1);
      require(model.active.retired && model.err[ErrHeader], "the header error retired nothing");
      check_loss_registers("header error in DATA");
      clear_layout_lost();

      // from the middle of a word at 8-bit width, with nothing left to retire
      set_width(8);
      quiet_begin();
      send_lanes(32'h5A);
      send_lanes(32'h96);
      send_data_broken(old, 1);
      send_stale_data(4'd1, old.frame_words, 1);
      quiet_end("second search", 1);
      require(!model.layout_lost, "a second loss found something to retire");
      check_loss_registers("second search");
      set_width(32);

      // the next layout turns the last core off, judged against the retired set
      layout_now = loss_layout(4'd2, 1);
      layout_now.field[num_cores-1].mode = ModeOff;
      send_config(layout_now);
      send_data(layout_now, streams, 12, 4);
      wait_egress_idle();
      wait_cycles(400);
      expect_restored(num_cores - 1);
      require(model.leaves > 0, "the last core did not leave");

      // and brings it back with a new test
      streams[num_cores-1] = new(ModeCompare, 1'b0);
      streams[num_cores-1].add_patterns(3);
      loss_resume(4'd3, 1, 12);
      loss_finish(4'd4);
    endtask

    // a launched layout in force while the stream loses packets, and the LAUNCH refusals
    task test_epoch_launch_loss();
      layout_t launched;
      layout_t second;
      layout_t stream_layout;
      layout_t broken;
      layout_t third;
      ready_percent = 85;
      valid_percent = 90;
      loss_checks = 0;
      launch_checks = 0;
      start_link();
      wait_cycles(100);

      // launched epoch 0xB active, stream DATA under it
      launched = loss_layout(4'hB, 0);
      stage_layout(launched);
      launch_now(launched, 1'b1, "launch 0xB");
      require(model.active.valid && model.active.epoch == 4'hB, "0xB is not active");
      layout_now = launched;
      new_streams(layout_now, 5);
      send_data(layout_now, streams, 16, 4);

      // a stream header error and search leave the launched layout in force
      send_data_broken(layout_now, 1);
      send_data(layout_now, streams, 8, 4);
      wait_egress_idle();
      require(!model.active.retired && !model.layout_lost, "a stream loss touched 0xB");
      check_loss_registers("stream search under 0xB");

      // a stream CONFIG pending, the LAUNCH refused, the CONFIG replacement lost and LAUNCH 0xC
      // accepted: the tracker dropped the stream pending set with the nodes
      stream_layout = loss_layout(4'd2, 1);
      send_config(stream_layout);
      second = loss_layout(4'hC, 1);
      stage_layout(second);
      launch_now(second, 1'b0, "launch over a stream pending set");
      require(model.launch_refused, "the launch over a pending set was not refused");
      clear_launch_refused();
      send_config(loss_layout(4'd2, 2), 1'b1);
      wait_tx_idle();
      require(!model.pending.valid && !model.active.retired, "the stream loss took the wrong set");
      check_loss_registers("stream pending dropped");
      clear_layout_lost();
      launch_now(second, 1'b0, "launch after the stream loss");
      require(model.pending.valid && model.pending.epoch == 4'hC, "0xC not pending");
      expect_launch_registers("0xC pending");

      // the launched pending set survives a stream search and still refuses a LAUNCH
      send_data_broken(layout_now, 1);
      wait_tx_idle();
      require(model.pending.valid && model.pending.epoch == 4'hC, "the search dropped 0xC");
      launch_now(second, 1'b0, "launch over the launched pending set");
      require(model.launch_refused, "the launch over 0xC pending was not refused");
      clear_launch_refused();
      layout_now = second;
      send_data(layout_now, streams, 12, 4);
      wait_egress_idle();
      require(model.active.epoch == 4'hC && !model.active.retired, "0xC did not apply");
      check_loss_registers("0xC active");

      // a launched CONFIG rejected by content retires 0xC, and leaves the stream's sets alone
      broken = loss_layout(4'hD, 1);
      broken.field[0].width = 12;
      stage_layout(broken);
      quiet_begin();
      launch_now(broken, 1'b0, "launch with a bad width");
      send_stale_data(4'hC, second.frame_words, 2);
      quiet_end("launched CONFIG rejected", 1);
      require(model.active.retired && model.active.epoch == 4'hC, "0xC was not retired");
      check_loss_registers("launched CONFIG rejected");
      clear_layout_lost();
      stage_layout(second);
      launch_now(second, 1'b1, "launch with the retired epoch");
      require(model.launch_refused, "the launch with the retired epoch was not refused");
      clear_launch_refused();

      // a stream layout replaces the retired one; a launched loss then leaves it alone
      layout_now = loss_layout(4'd3, 0);
      send_config(layout_now);
      send_data(layout_now, streams, 10, 4);
      wait_egress_idle();
      stage_layout(broken);
      launch_now(broken, 1'b0, "launch with a bad width under a stream layout");
      require(!model.active.retired && !model.layout_lost, "a launched loss touched E3");
      check_loss_registers("launched loss under E3");
      send_data(layout_now, streams, 8, 4);

      // a LAUNCH during a search is decided before the loss that the SYNC brings
      send_config(loss_layout(4'd5, 1));
      send_unsynced(layout_now);
      third = loss_layout(4'hE, 0);
      stage_layout(third);
      launch_now(third, 1'b1, "launch during a search over a stream pending set");
      require(model.launch_refused, "the launch during the search was not refused");
      clear_launch_refused();
      send_sync();
      wait_tx_idle();
      require(!model.pending.valid && model.active.retired, "the SYNC lost nothing");
      check_loss_registers("search ended under E3");
      clear_layout_lost();
      launch_now(third, 1'b1, "launch after the search");
      layout_now = third;
      send_data(layout_now, streams, 8, 4);

      // accepted during a search, the launched layout outlives the SYNC
      send_unsynced(layout_now);
      third = loss_layout(4'hF, 1);
      stage_layout(third);
      launch_now(third, 1'b1, "launch during a search");
      require(model.active.epoch == 4'hF, "the launch during the search was not applied");
      send_sync();
      layout_now = third;
      send_data(layout_now, streams, 8, 4);
      wait_egress_idle();
      require(!model.active.retired, "the SYNC retired the launched layout");
      check_loss_registers("search ended under 0xF");
      check_chains_now("before the cores leave");

      stop_all(4'd4);
      finish_model();
      check_registers();
      check_loss_registers("end");
      expect_launch_registers("end");
      for (int c = 0; c < num_cores; c++) expect_restored(c);
      $display("%s: %0d loss checks, %0d launch checks", test_name, loss_checks, launch_checks);
      require(model.retirements >= 1 && model.drops >= 1, "no loss retired or dropped a set");
    endtask

    // a DATA packet with a random error: a bad frame CRC, or a broken header and a search
    task send_data_injected(layout_t layout, ref core_stream streams[MaxCores],
                            input int unsigned frames, input int unsigned frames_per_packet,
                            input int unsigned inject, ref int unsigned injected);
      bit [31:0] payload[$];
      bit [31:0] words[$];
      int unsigned count;
      int unsigned sent;
      int bad_frame;
      bit broken;
      sent = 0;
      do begin
        count = (frames - sent > frames_per_packet) ? frames_per_packet : frames - sent;
        payload.delete();
        words.delete();
        pack_frames(payload, layout, num_cores, count, streams);
        bad_frame = -1;
        broken = 1'b0;
        if (($urandom % 100) < inject) begin
          injected++;
          if ($urandom % 2) bad_frame = $urandom % count;
          else broken = 1'b1;
        end
        data_packet(words, layout.epoch, layout.frame_words, payload, bad_frame);
        if (broken) send_broken(words);
        else send_words(words);
        sent += count;
      end while (sent < frames);
    endtask

    // LAUNCH written inside a stream CONFIG that is then lost, at each of its words. The
    // launch is decided after the CRC beat, so the tracker has dropped the stream pending set.
    task test_epoch_launch_race_loss();
      layout_t launched;
      layout_t tester;
      bit [31:0] words[$];
      bit [31:0] launched_packet[$];
      bit [31:0] expected;
      bit [31:0] head[$];
      bit [31:0] tail[$];
      bit [3:0] epoch;
      ready_percent = 85;
      valid_percent = 90;
      loss_checks = 0;
      launch_checks = 0;
      start_link();
      wait_cycles(100);
      layout_now = loss_layout(4'd1, 1);
      new_streams(layout_now, 4);
      send_config(layout_now);
      send_data(layout_now, streams, 10, 4);
      epoch = 4'd1;
      words.delete();
      config_packet(words, layout_now, num_cores, 1'b1);
      for (int offset = 1; offset < words.size(); offset++) begin
        epoch = (epoch % 7) + 1;
        send_config(loss_layout(epoch, 1));
        epoch = (epoch % 7) + 1;
        words.delete();
        config_packet(words, loss_layout(epoch, offset % 2 + 1), num_cores, 1'b1);
        head.delete();
        tail.delete();
        foreach (words[i]) begin
          if (i < offset) head.push_back(words[i]);
          else tail.push_back(words[i]);
        end
        launched = loss_layout((offset % 2) ? 4'h9 : 4'hA, 1);
        stage_layout(launched);
        send_words(head);
        wait_tx_idle();
        wait_cycles(20);
        launch_write(RegLaunch, LaunchStart | LaunchAppend, 1'b0);
        launch_expect(RegLaunchStatus, StatusOutstanding, 32'h1,
                      $sformatf("offset %0d: outstanding inside the lost CONFIG", offset));
        send_words(tail);
        wait_tx_idle();
        launched_packet.delete();
        launch_words(launched_packet, launched, 1'b1);
        expected = model.launch(launched_packet);
        wait_launch_done($sformatf("offset %0d", offset));
        launch_expect(RegLaunchStatus, expected, 32'hF, $sformatf("offset %0d: LAUNCH_STATUS", offset));
        require(expected == StatusAccepted, "a launch behind a lost CONFIG was expected to go in");
        layout_now = launched;
        send_data(layout_now, streams, 4, 4);
        wait_egress_idle();
        expect_launch_registers($sformatf("offset %0d: launched layout applied", offset));
        check_loss_registers($sformatf("offset %0d", offset));
        clear_layout_lost();
      end

      // A bus CONFIG with a launched epoch is rejected and is a loss of the stream: the
      // launched pending set stays, the stream's active set retires.
      tester = loss_layout(4'd3, 1);
      send_config(tester);
      send_data(tester, streams, 6, 3);
      launched = loss_layout(4'hC, 1);
      stage_layout(launched);
      launch_now(launched, 1'b0, "launch 0xC pending");
      quiet_begin();
      send_config(loss_layout(4'hC, 2));
      send_stale_data(4'd3, tester.frame_words, 2);
      quiet_end("bus CONFIG with a launched epoch", 1);
      require(model.pending.valid && model.pending.epoch == 4'hC && model.active.retired,
              "the bus CONFIG with a launched epoch lost the wrong set");
      check_loss_registers("bus CONFIG with a launched epoch");
      layout_now = launched;
      send_data(layout_now, streams, frames_for(layout_now, num_cores, streams), 4);
      check_chains_now("before the cores leave");
      stop_all(4'd4);
      finish_model();
      check_registers();
      check_loss_registers("end");
      expect_launch_registers("end");
      for (int c = 0; c < num_cores; c++) expect_restored(c);
      $display("%s: %0d loss checks, %0d launch checks", test_name, loss_checks, launch_checks);
    endtask

    // A lost CONFIG drops a pending set that names a core the active set has off, and the
    // tile controller restores the tile it had prepared. The next layout joins it again.
    task test_epoch_dropped_join();
      int unsigned last;
      layout_t next;
      last = num_cores - 1;
      ready_percent = 85;
      valid_percent = 90;
      loss_checks = 0;
      start_link();
      layout_now = loss_layout(4'd1, 0);
      layout_now.field[last].mode = ModeOff;
      new_streams(layout_now, 3);
      send_config(layout_now);
      send_data(layout_now, streams, 12, 4);

      next = loss_layout(4'd2, 0);
      send_config(next);
      wait_tx_idle();
      wait_cycles(400);
      if (!(vif.iso_req[last] && vif.iso_ack[last])) begin
        check_fail($sformatf("tile %0d not isolated for the pending set that names it", last));
      end
      check_registers();

      quiet_begin();
      send_config(loss_layout(4'd2, 2), 1'b1);
      send_stale_data(4'd2, next.frame_words, 2);
      quiet_end("pending join dropped", 1);
      wait_cycles(400);
      expect_restored(last);
      require(!model.pending.valid && model.drops > 0, "the pending join was not dropped");
      check_registers();
      check_loss_registers("pending join dropped");

      // the join comes back with a new epoch
      streams[last] = new(ModeCompare, 1'b0);
      streams[last].add_patterns(3);
      layout_now = loss_layout(4'd3, 0);
      send_config(layout_now);
      send_data(layout_now, streams, frames_for(layout_now, num_cores, streams), 4);
      check_chains_now("before the cores leave");
      stop_all(4'd4);
      finish_model();
      check_registers();
      check_loss_registers("end");
      expect_captures(last, 3);
      for (int c = 0; c < num_cores; c++) expect_restored(c);
      $display("%s: %0d loss checks, %0d joins", test_name, loss_checks, model.joins);
    endtask

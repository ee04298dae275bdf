    // logic BIST held off on its final word, the tile timeouts and the tile status bits

    // an accepted start clears the result of the last run
    function void lbist_model_start(int unsigned core);
      model.core[core].lbist_busy = 1'b1;
      model.core[core].lbist_pass = 1'b0;
    endfunction

    // Core 0's isolation acknowledge drops for a few cycles near the end of the final unload
    // of an LBIST run. The drop is placed a given number of shifts before the final one and
    // swept one cycle at a time, so one offset holds off exactly the final word, when the
    // LBIST controller has already entered its drain step. The tile's shift count tells
    // which word was held off. A held-off run must end with done and pass low and leave the
    // fail flag alone, and the next run must pass, which it can only do once the aborted run
    // has sent the end marker that takes the sequencer out of its error state.
    task test_lbist_final_drop();
      localparam int unsigned Offsets = 10;
      localparam int unsigned DropCycles = 6;
      lbist_case_t cases[$];
      lbist_case_t one;
      bit [31:0] status;
      bit busy_seen;
      bit watching;
      longint total;
      longint start_shifts;
      longint seen;
      int unsigned final_hits;
      int unsigned early_hits;
      int unsigned misses;
      if (!lbist_cases_from_args(cases)) return;
      one = cases[0];
      foreach (cases[i]) if (cases[i].patterns < one.patterns) one = cases[i];
      total = longint'(ChainLength) * (one.patterns + 1);
      ready_percent = 90;
      start_link();
      final_hits = 0;
      early_hits = 0;
      misses = 0;
      for (int offset = 0; offset < Offsets; offset++) begin
        lbist_load(0, one, one.signature);
        start_shifts = tile_shifts[0];
        watching = 1'b1;
        fork
          begin
            wait (!watching || tile_shifts[0] >= start_shifts + total - 1 - offset);
            if (watching) begin
              #0.1;
              iso_ack_drop[0] = 1'b1;
              wait_cycles(DropCycles);
              #0.1;
              iso_ack_drop[0] = 1'b0;
            end
          end
        join_none
        apb_write(core_reg(0, CoreLbistCtrl), 32'h1);
        lbist_model_start(0);
        lbist_wait_done(0, status, busy_seen);
        require(busy_seen, $sformatf("offset %0d: LBIST never seen busy", offset));
        wait_cycles(DropCycles + 4);
        watching = 1'b0;
        wait_tile_restored(0);
        seen = tile_shifts[0] - start_shifts;
        if (seen > total) begin
          check_fail($sformatf("offset %0d: %0d shifts for a run of %0d", offset, seen, total));
        end
        if (seen == total) begin
          misses++;
          lbist_model_done(0, 1'b1);
          lbist_check_signature(0, one.signature, $sformatf("drop %0d shifts before the end", offset));
          lbist_check_model(0, one);
        end else begin
          if (seen == total - 1) final_hits++;
          else early_hits++;
          lbist_model_done(0, 1'b0);
          wait_cycles(20);
          model.core[0].take_tile_state(tile_shifts[0]);
        end
        $display("offset %0d: %0d of %0d shifts reached the tile, pass %0b", offset, seen, total,
                 status[StatusLbistPass]);
        check_registers($sformatf("drop %0d shifts before the end", offset));
        apb_write(core_reg(0, CoreStatus), 32'(1) << StatusLbistDone);
      end
      $display("final word held off %0d times, an earlier word %0d times, no word %0d times",
               final_hits, early_hits, misses);
      require(final_hits > 0, "no offset held off the final word of the run");
      require(early_hits > 0, "no offset held off a word before the final one");

      // a clean run and a stream test on the same core
      lbist_run_checked(0, one, one.signature);
      stream_smoke(4'd1);
      finish_model();
      check_registers();
      for (int c = 0; c < num_cores; c++) expect_captures(c, 2);
    endtask

    // timeout registers

    function bit [RegAddrW-1:0] timeout_reg(int unsigned slot);
      return RegDrainTimeout + RegAddrW'(4 * slot);
    endfunction

    function string timeout_name(int unsigned slot);
      case (slot)
        TimeoutDrain: return "DRAIN_TIMEOUT";
        TimeoutIso: return "ISO_TIMEOUT";
        TimeoutReset: return "RESET_TIMEOUT";
        default: return "OCC_TIMEOUT";
      endcase
    endfunction

    // A tile model latency in bus cycles: the delay in tile-control cycles, the far side's
    // synchronizer and the controller's, with the tile clock at its period of 4.1 ns.
    function int unsigned far_cycles(int unsigned tile_cycles);
      return ((tile_cycles + 2) * 41 + 24) / 25 + 2;
    endfunction

    // Core 0 alone runs its patterns, then a layout without it. The model refuses the join
    // when the test says so.
    task core0_test(bit refused, int unsigned patterns = 1);
      layout_t layout;
      layout = spread_layout(take_epoch(), ModeStream, 1'b0, 16, 0);
      for (int c = 1; c < num_cores; c++) layout.field[c].mode = ModeOff;
      new_streams(layout, patterns);
      model.refuse_join[0] = refused;
      send_config(layout);
      send_data(layout, streams, frames_for(layout, num_cores, streams), 4);
      stop_all(take_epoch());
      wait_egress_idle(200000);
    endtask

    // every register and status bit of a round against the model, then the sticky bits cleared
    task end_round(string what, bit refused);
      require(model.core[0].refused == refused,
              $sformatf("%s: the model %s the join", what, refused ? "did not refuse" : "refused"));
      check_registers(what);
      apb_write(core_reg(0, CoreStatus), StatusSticky | 32'h1);
      model.refuse_join[0] = 1'b0;
      model.core[0].capture_dead = 1'b0;
    endtask

    // A drain or isolation acknowledge slower than its timeout refuses the join, and the
    // release that follows waits as long again, which is a restore timeout. One well inside
    // the timeout is granted. The latencies are chosen so that the default timeouts would
    // grant every join, and the count of 2 refuses every one.
    task join_timeout_round(int unsigned slot, int unsigned count, int unsigned scale,
                            int unsigned tile_cycles);
      int unsigned latency;
      bit refused;
      string what;
      apb_write(RegTimeoutScale, scale);
      apb_write(timeout_reg(slot), count);
      wait_cycles(4);
      latency = far_cycles(tile_cycles);
      refused = latency >= model.timeout_cycles(slot);
      what = $sformatf("%s %0d, scale %0d, %0d bus cycles of %s latency", timeout_name(slot), count,
                       scale, latency, slot == TimeoutDrain ? "drain" : "isolation");
      require(refused ? latency > model.timeout_cycles(slot) + 8 :
                        latency + 8 < model.timeout_cycles(slot),
              {what, ": the latency is too close to the timeout"});
      $display("round: %s, join %s", what, refused ? "refused" : "granted");
      if (slot == TimeoutDrain) begin
        tile_knobs[0].drain_min = tile_cycles;
        tile_knobs[0].drain_max = tile_cycles;
      end else begin
        tile_knobs[0].iso_min = tile_cycles;
        tile_knobs[0].iso_max = tile_cycles;
      end
      core0_test(refused, 2);
      model.core[0].restore_timeout = refused;
      end_round(what, refused);
      default_knobs();
    endtask

    task test_timeout_join(int unsigned slot);
      int unsigned fast;
      int unsigned slow;
      ready_percent = 90;
      start_link();
      send_sync();
      check_timeouts("reset values");
      fast = (slot == TimeoutDrain) ? 60 : 40;
      slow = (slot == TimeoutDrain) ? 200 : 150;
      join_timeout_round(slot, 200, 0, fast);
      join_timeout_round(slot, 200, 0, slow);
      join_timeout_round(slot, 50, 3, slow);
      join_timeout_round(slot, 50, 0, slow);
      join_timeout_round(slot, 2, 0, 6);
      join_timeout_round(slot, 2, 0, 12);
      apb_write(timeout_reg(slot), 32'(model.timeout_reset_count[slot]));
      apb_write(RegTimeoutScale, 32'h0);
      core0_test(1'b0, 2);
      finish_model();
      end_round("default timeouts again", 1'b0);
      expect_captures(0, 6);
    endtask

    // The tile reset handshake of the restore against RESET_TIMEOUT, where a slow tile reset
    // is a restore timeout and the tile is restored once the acknowledges come. The count of
    // 2 times out every restore.
    task reset_timeout_round(int unsigned count, int unsigned tile_cycles);
      int unsigned latency;
      bit late;
      string what;
      apb_write(RegResetTimeout, count);
      wait_cycles(4);
      latency = far_cycles(tile_cycles);
      late = latency >= model.timeout_cycles(TimeoutReset);
      what = $sformatf("RESET_TIMEOUT %0d, %0d bus cycles of tile reset latency", count, latency);
      require(late ? latency > model.timeout_cycles(TimeoutReset) + 8 :
                     latency + 8 < model.timeout_cycles(TimeoutReset),
              {what, ": the latency is too close to the timeout"});
      $display("round: %s, restore timeout %0b", what, late);
      tile_knobs[0].reset_min = tile_cycles;
      tile_knobs[0].reset_max = tile_cycles;
      core0_test(1'b0, 2);
      model.core[0].restore_timeout = late;
      end_round(what, 1'b0);
      default_knobs();
    endtask

    task test_timeout_reset();
      ready_percent = 90;
      start_link();
      send_sync();
      reset_timeout_round(100, 20);
      reset_timeout_round(100, 100);
      reset_timeout_round(2, 8);
      apb_write(RegResetTimeout, 32'(model.timeout_reset_count[TimeoutReset]));
      core0_test(1'b0, 2);
      finish_model();
      end_round("default timeouts again", 1'b0);
      expect_captures(0, 8);
    endtask

    // OCC_TIMEOUT at a count the clock controller meets, then at its minimum, where the first
    // capture times out and the test ends with an error until the layout drops the core
    task test_timeout_occ();
      ready_percent = 90;
      start_link();
      send_sync();
      apb_write(RegOccTimeout, 32'd40);
      core0_test(1'b0, 3);
      end_round("OCC_TIMEOUT 40", 1'b0);
      apb_write(RegOccTimeout, 32'd2);
      wait_cycles(4);
      model.core[0].capture_dead = 1'b1;
      core0_test(1'b0, 3);
      require(model.core[0].occ_timeout, "no capture timeout was predicted at OCC_TIMEOUT 2");
      end_round("OCC_TIMEOUT 2", 1'b0);
      apb_write(RegOccTimeout, 32'(model.timeout_reset_count[TimeoutOcc]));
      core0_test(1'b0, 2);
      finish_model();
      end_round("default timeouts again", 1'b0);
      expect_captures(0, 5);
    endtask

    // Writes below the minimum count end with an error and change nothing, in the registers
    // or in the waits. Bits 31:16 of a count are ignored, and every prescaler is taken. A bus
    // reset returns the reset values.
    task test_timeout_refused_write();
      ready_percent = 90;
      start_link();
      send_sync();
      check_timeouts("reset values");
      for (int slot = 0; slot < TimeoutSlots; slot++) begin
        apb_write(timeout_reg(slot), 32'h0, 1'b1);
        apb_write(timeout_reg(slot), 32'h1, 1'b1);
        apb_write(timeout_reg(slot), 32'hFFFF_0001, 1'b1);
        check_timeouts($sformatf("after refused writes to %s", timeout_name(slot)));
        apb_write(timeout_reg(slot), 32'h0003_0002);
        check_timeouts($sformatf("%s at its minimum", timeout_name(slot)));
        apb_write(timeout_reg(slot), 32'hA5A5_FFFF);
        check_timeouts($sformatf("%s at its maximum", timeout_name(slot)));
        apb_write(timeout_reg(slot), 32'(model.timeout_reset_count[slot]));
      end
      apb_write(RegTimeoutScale, 32'hFFFF_FFFE);
      check_timeouts("TIMEOUT_SCALE with upper bits");
      apb_write(RegTimeoutScale, 32'h0);

      // a refused count leaves the wait at its old value, so a slow drain is still granted
      apb_write(RegDrainTimeout, 32'd200);
      apb_write(RegDrainTimeout, 32'h1, 1'b1);
      tile_knobs[0].drain_min = 60;
      tile_knobs[0].drain_max = 60;
      core0_test(1'b0, 2);
      end_round("a slow drain after a refused write", 1'b0);
      default_knobs();

      // a bus reset returns the reset values
      apb_write(RegTimeoutScale, 32'h2);
      apb_write(RegIsoTimeout, 32'd77);
      bus_reset_pulse(5);
      wait_cycles(20);
      wait_register_access();
      check_timeouts("after a bus reset");
      send_sync();
      core0_test(1'b0, 2);
      finish_model();
      end_round("after a bus reset", 1'b0);
    endtask

    // A write during a running test changes only the waits that begin after it. The join's
    // drain wait keeps the default timeout and is granted, the release of the same test
    // takes the new count and times out, and the next join is refused.
    task test_timeout_write_running();
      layout_t layout;
      int unsigned waited;
      ready_percent = 90;
      start_link();
      send_sync();
      tile_knobs[0].drain_min = 200;
      tile_knobs[0].drain_max = 200;
      require(far_cycles(200) > 100 + 8 && far_cycles(200) + 8 < model.timeout_cycles(TimeoutDrain),
              "the drain latency does not separate the two timeouts");
      layout = spread_layout(take_epoch(), ModeStream, 1'b0, 16, 0);
      for (int c = 1; c < num_cores; c++) layout.field[c].mode = ModeOff;
      new_streams(layout, 2);
      send_config(layout);
      send_data(layout, streams, frames_for(layout, num_cores, streams), 4);
      waited = 0;
      while (!vif.drain_req[0] && waited < 20000) begin
        @(posedge vif.clk);
        waited++;
      end
      require(vif.drain_req[0] && !vif.drain_ack[0], "the drain wait of the join was not seen");
      wait_cycles(10);
      apb_write(RegDrainTimeout, 32'd100);
      require(vif.drain_req[0] && !vif.drain_ack[0], "the drain wait ended before the write");
      stop_all(take_epoch());
      wait_egress_idle(200000);
      model.core[0].restore_timeout = 1'b1;
      end_round("a write during the drain wait of a running test", 1'b0);

      // the next join waits with the new count
      core0_test(1'b1, 2);
      model.core[0].restore_timeout = 1'b1;
      end_round("the join after the write", 1'b1);
      default_knobs();
      apb_write(RegDrainTimeout, 32'(model.timeout_reset_count[TimeoutDrain]));
      core0_test(1'b0, 2);
      finish_model();
      end_round("default timeouts again", 1'b0);
      expect_captures(0, 4);
    endtask

    // The interrupt of ERR with one enable bit set
    task expect_irq_alone(int unsigned bit_index, string what);
      bit [31:0] errors;
      apb_write(RegIrqEn, 32'h1 << bit_index);
      wait_cycles(8);
      errors = model.err_register();
      if (vif.irq !== errors[bit_index]) begin
        check_fail($sformatf("%s: irq_o %b with ERR %h and IRQ_EN bit %0d alone", what, vif.irq,
                             errors, bit_index));
      end
      apb_write(RegIrqEn, 32'h0);
    endtask

    // A drain acknowledge that rises in Idle and stays up past the drain timeout is a stray
    // acknowledge. It sets STRAY_ACK and ERR bit 12 with their interrupt, and nothing of
    // RESTORE_TIMEOUT or ERR bit 7.
    task test_stray_ack_status();
      int unsigned last;
      realtime held_at;
      last = num_cores - 1;
      ready_percent = 90;
      start_link();
      send_sync();
      apb_write(RegDrainTimeout, 32'd100);
      core0_test(1'b0, 1);
      end_round("before the stray acknowledge", 1'b0);

      @(posedge vif.clk);
      #0.1;
      tile_knobs[last].drain_hold = 1'b1;
      held_at = $realtime;
      wait_cycles_from(held_at, 60);
      expect_core_status(last, "a stray drain acknowledge before its timeout");
      wait_cycles_from(held_at, 160);
      model.core[last].stray_ack = 1'b1;
      check_registers("a stray drain acknowledge past its timeout");
      expect_irq_alone(ErrStrayAck, "STRAY_ACK");
      expect_irq_alone(ErrCore, "STRAY_ACK with ERR bit 7 enabled");
      tile_knobs[last].drain_hold = 1'b0;
      wait_cycles(20);
      apb_write(core_reg(last, CoreStatus), 32'h1 << StatusStrayAckBit);
      check_registers("STRAY_ACK cleared");
      expect_irq_alone(ErrStrayAck, "STRAY_ACK cleared");
      apb_write(RegDrainTimeout, 32'(model.timeout_reset_count[TimeoutDrain]));
      core0_test(1'b0, 2);
      finish_model();
      end_round("a test after the stray acknowledge", 1'b0);
    endtask

    // Core 0's isolation acknowledge drops right after the last shift of its second pattern
    // and stays low through the settle cycles, so its capture is refused under the permit.
    // The test ends with an error, CAPTURE_REFUSED and FAIL are set with ERR bit 13 and its
    // interrupt, and no capture reaches the tile.
    task test_capture_refused_status();
      longint target;
      int unsigned captures_before;
      ready_percent = 90;
      start_link();
      send_sync();
      apb_write(core_reg(0, CoreSettle), 32'd12);
      target = model.core[0].shifts_done + 2 * ChainLength;
      require(tile_shifts[0] == model.core[0].shifts_done, "the model and the tile disagree on the shifts");
      model.core[0].refuse_capture_at = target;
      fork
        begin
          wait (tile_shifts[0] >= target);
          #0.1;
          iso_ack_drop[0] = 1'b1;
          wait_cycles(40);
          #0.1;
          iso_ack_drop[0] = 1'b0;
        end
      join_none
      core0_test(1'b0, 4);
      require(model.core[0].capture_refused, "the model saw no refused capture");
      require(tile_shifts[0] == target, $sformatf("core 0 shifted %0d times after the refused capture",
                                                  tile_shifts[0] - target));
      captures_before = tile_captures[0];
      check_registers("a refused capture");
      expect_irq_alone(ErrCaptureRefused, "CAPTURE_REFUSED");
      expect_irq_alone(ErrCore, "CAPTURE_REFUSED with ERR bit 7 enabled");
      apb_write(core_reg(0, CoreStatus), (32'h1 << StatusCaptureRefusedBit) | 32'h1);
      check_registers("CAPTURE_REFUSED cleared");
      expect_irq_alone(ErrCaptureRefused, "CAPTURE_REFUSED cleared");
      require(tile_captures[0] == captures_before, "a capture reached the tile after the refusal");
      apb_write(core_reg(0, CoreSettle), 32'd2);
      core0_test(1'b0, 2);
      finish_model();
      end_round("a test after the refused capture", 1'b0);
      expect_captures(0, 3);
    endtask

    // Software waits for a restore by polling CORE_STATUS until OWNER and TILE_PHASE read 0,
    // and takes RESTORE_TIMEOUT from that read. With the tile reset acknowledge missing, the
    // poll never sees idle. Once it comes, late, the first idle read shows the timeout.
    task test_restore_phase_poll();
      bit [31:0] status;
      int unsigned polls;
      bit restoring_seen;
      bit timeout_seen;
      realtime started;
      ready_percent = 90;
      start_link();
      send_sync();
      apb_write(RegResetTimeout, 32'd100);

      // the acknowledge never comes while the knob holds it low
      tile_knobs[0].reset_drop = 1'b1;
      core0_test(1'b0, 1);
      started = $realtime;
      restoring_seen = 1'b0;
      timeout_seen = 1'b0;
      while ($realtime < started + 1500 * model.access.clk_period) begin
        apb_read(core_reg(0, CoreStatus), status);
        if (status[StatusOwnerLsb+:2] == 0 && status[StatusPhaseLsb+:2] == PhaseIdle) begin
          check_fail($sformatf("CORE_STATUS(0) %h, idle while the tile reset acknowledge is missing",
                               status));
          break;
        end
        if (status[StatusPhaseLsb+:2] == PhaseRestore) restoring_seen = 1'b1;
        if (status[StatusRestoreBit]) timeout_seen = 1'b1;
      end
      require(restoring_seen, "the restore was never seen in TILE_PHASE");
      require(timeout_seen, "no restore timeout while the tile reset acknowledge is missing");
      require(vif.tile_rst_req[0], "the tile reset request fell without its acknowledge");
      model.core[0].restore_timeout = 1'b1;
      model.core[0].phase = PhaseRestore;
      expect_core_status(0, "a missing tile reset acknowledge");

      // the acknowledge comes, and the first idle read shows the timeout
      tile_knobs[0].reset_drop = 1'b0;
      polls = 0;
      do begin
        apb_read(core_reg(0, CoreStatus), status);
        polls++;
      end while (!(status[StatusOwnerLsb+:2] == 0 && status[StatusPhaseLsb+:2] == PhaseIdle) && polls < 2000);
      require(polls < 2000, "the restore never ended after the acknowledge came");
      if (!status[StatusRestoreBit]) check_fail($sformatf("CORE_STATUS(0) %h, idle without RESTORE_TIMEOUT", status));
      model.core[0].phase = PhaseIdle;
      end_round("the late tile reset acknowledge", 1'b0);

      // a slow tile reset: every read from the end of the test on, until the first idle one
      tile_knobs[0].reset_min = 100;
      tile_knobs[0].reset_max = 100;
      require(far_cycles(100) > 100 + 8, "the tile reset latency is too close to the timeout");
      core0_test(1'b0, 1);
      polls = 0;
      restoring_seen = 1'b0;
      do begin
        apb_read(core_reg(0, CoreStatus), status);
        if (status[StatusPhaseLsb+:2] == PhaseRestore) restoring_seen = 1'b1;
        polls++;
      end while (!(status[StatusOwnerLsb+:2] == 0 && status[StatusPhaseLsb+:2] == PhaseIdle) && polls < 2000);
      require(restoring_seen, "the slow restore was never seen in TILE_PHASE");
      if (!status[StatusRestoreBit]) check_fail($sformatf("CORE_STATUS(0) %h, idle without RESTORE_TIMEOUT after a slow tile reset", status));
      model.core[0].restore_timeout = 1'b1;
      end_round("a slow tile reset", 1'b0);
      default_knobs();
      apb_write(RegResetTimeout, 32'(model.timeout_reset_count[TimeoutReset]));
      core0_test(1'b0, 2);
      finish_model();
      end_round("default timeouts again", 1'b0);
    endtask

    // Core 0's isolation acknowledge drops in the shift words of its second pattern, which
    // ends the test with an error and sets FAIL on entry to the error state. A FAIL clear
    // written while the sequencer waits there for its end marker sticks, through the rest of
    // the packets and the end marker.
    task test_fail_clear_error_wait();
      layout_t layout;
      int unsigned waited;
      ready_percent = 85;
      start_link();
      send_sync();
      layout = spread_layout(take_epoch(), ModeStream, 1'b1, 24, 8);
      new_streams(layout, 6);
      send_config(layout);
      send_data(layout, streams, frames_for(layout, num_cores, streams), 6);
      waited = 0;
      while (!(vif.shift[0] && tile_shifts[0] >= ChainLength &&
               tile_shifts[0] % ChainLength >= 8 && tile_shifts[0] % ChainLength <= 20) &&
             waited < 200000) begin
        @(posedge vif.clk);
        waited++;
      end
      require(vif.shift[0], "core 0 never reached the middle of its second pattern");
      model.core[0].blind = 1'b1;
      #0.3;
      iso_ack_drop[0] = 1'b1;
      wait_cycles(8);
      iso_ack_drop[0] = 1'b0;
      wait_cycles(30);
      model.core[0].fail = 1'b1;
      model.core[0].in_error = 1'b1;
      require(tx_queue.size() > 0, "the packets of the test were sent before the clear");
      expect_core_status(0, "FAIL set by the error");
      apb_write(core_reg(0, CoreStatus), 32'h1);
      wait_cycles(40);
      expect_core_status(0, "FAIL cleared in the error state");
      stop_all(take_epoch());
      finish_model();
      check_registers("FAIL cleared before the end marker");
      for (int c = 1; c < num_cores; c++) expect_captures(c, 6);
      for (int c = 0; c < num_cores; c++) expect_restored(c);
    endtask

    // tile-control cycles of a far side whose latency is about the given bus cycles
    function int unsigned tile_cycles_for(int unsigned bus_cycles);
      return (bus_cycles * 25) / 41;
    endfunction

    // The bench passes timeout parameters to the top, and the registers come out of reset
    // with them. A drain slower than that timeout, and faster than the default one, refuses
    // the join, and a fast one is granted. A bus reset returns the parameter values.
    task test_timeout_params();
      int unsigned timeout;
      ready_percent = 90;
      start_link();
      send_sync();
      check_timeouts("reset values of the top's parameters");
      require(model.timeout_reset_scale != 0 || model.timeout_reset_count != TimeoutDefaults,
              "the run sets no timeout parameter (-GTimeoutScale, -GDrainTimeout and others)");
      timeout = model.timeout_cycles(TimeoutDrain);
      require(3 * timeout / 2 + 8 < int'(TimeoutDefaults[TimeoutDrain]),
              "the drain timeout parameter is too close to the default to tell them apart");
      tile_knobs[0].drain_min = tile_cycles_for(timeout / 2);
      tile_knobs[0].drain_max = tile_knobs[0].drain_min;
      core0_test(1'b0, 2);
      end_round($sformatf("a drain of %0d cycles under a timeout of %0d", far_cycles(tile_knobs[0].drain_min),
                          timeout), 1'b0);
      tile_knobs[0].drain_min = tile_cycles_for(3 * timeout / 2);
      tile_knobs[0].drain_max = tile_knobs[0].drain_min;
      core0_test(1'b1, 2);
      model.core[0].restore_timeout = 1'b1;
      end_round($sformatf("a drain of %0d cycles under a timeout of %0d", far_cycles(tile_knobs[0].drain_min),
                          timeout), 1'b1);
      default_knobs();

      // a bus reset returns the parameter values
      apb_write(RegTimeoutScale, 32'(model.timeout_scale ^ 2'b11));
      for (int slot = 0; slot < TimeoutSlots; slot++) apb_write(timeout_reg(slot), 32'd99);
      bus_reset_pulse(5);
      wait_cycles(20);
      wait_register_access();
      check_timeouts("after a bus reset");
      send_sync();
      core0_test(1'b0, 2);
      finish_model();
      end_round("after a bus reset", 1'b0);
      expect_captures(0, 3);
    endtask

    // resets in each step of the tile controller, and acknowledges held, lost or stray

    typedef enum int {
      StepDrain,
      StepIsolate,
      StepTileReset,
      StepReleaseIsolation,
      StepReleaseDrain
    } tile_step_e;

    // handshake timeouts the top ties to every tile controller, and CORE_STATUS bits
    localparam int unsigned TileDrainTimeout = 4096;
    localparam int unsigned TileIsoTimeout = 1024;
    localparam int unsigned TileResetTimeout = 1024;
    localparam int unsigned TileOccTimeout = 256;
    localparam int unsigned StatusBitFail = 0;
    localparam int unsigned StatusBitRefused = 1;
    localparam int unsigned StatusBitOcc = 2;
    localparam int unsigned StatusBitRestore = 3;

    bit [3:0] epoch_next = 4'd1;
    bit order_watch_on = 1'b0;
    bit idle_seen = 1'b0;

    // consecutive layouts never share an epoch
    function bit [3:0] take_epoch();
      bit [3:0] epoch;
      epoch = epoch_next;
      epoch_next = (epoch_next % 7) + 1;
      return epoch;
    endfunction

    function string step_name(tile_step_e step);
      case (step)
        StepDrain: return "drain wait";
        StepIsolate: return "isolation wait";
        StepTileReset: return "tile reset";
        StepReleaseIsolation: return "isolation release";
        default: return "drain release";
      endcase
    endfunction

    // the step as core 0's ports show it
    function bit in_step(tile_step_e step);
      bit drain_req;
      bit drain_ack;
      bit iso_req;
      bit iso_ack;
      bit reset_any;
      drain_req = vif.drain_req[0];
      drain_ack = vif.drain_ack[0];
      iso_req = vif.iso_req[0];
      iso_ack = vif.iso_ack[0];
      reset_any = vif.tile_rst_req[0] || tile_rst_ack_now[0];
      case (step)
        StepDrain: return drain_req && !drain_ack && !iso_req && !iso_ack && !reset_any;
        StepIsolate: return iso_req && !iso_ack && !reset_any && !vif.occ_req[0];
        StepTileReset: return reset_any && !vif.occ_req[0];
        StepReleaseIsolation: return iso_ack && !iso_req && !reset_any;
        default: return (drain_req || drain_ack) && !iso_req && !iso_ack && !reset_any;
      endcase
    endfunction

    task expect_status(int unsigned core, string what);
      expect_core_status(core, what);
    endtask

    // clears the status bits the round expected, in the registers and the model
    task clear_status(int unsigned core);
      apb_write(core_reg(core, CoreStatus), StatusSticky | 32'h1);
      model.refuse_join[core] = 1'b0;
      wait_cycles(8);
    endtask

    task wait_register_access();
      while ($realtime < model.access.apb_served_from()) @(posedge vif.clk);
    endtask

    task wait_cycles_from(realtime start, int unsigned count);
      while ($realtime < start + count * model.access.clk_period) @(posedge vif.clk);
    endtask

    task wait_idle_tile(int unsigned core, string what, int unsigned limit = 20000);
      int unsigned waited;
      waited = 0;
      while ((vif.drain_req[core] || vif.drain_ack[core] || vif.iso_req[core] || vif.iso_ack[core] ||
              vif.tile_rst_req[core] || tile_rst_ack_now[core] || vif.occ_req[core] ||
              vif.occ_ack[core]) && waited < limit) begin
        @(posedge vif.clk);
        waited++;
      end
      if (waited >= limit) check_fail($sformatf("%s: core %0d never returned to idle", what, core));
    endtask

    task release_knobs(int unsigned core);
      tile_knobs[core].drain_hold = 1'b0;
      tile_knobs[core].drain_drop = 1'b0;
      tile_knobs[core].iso_hold = 1'b0;
      tile_knobs[core].reset_hold = 1'b0;
      tile_knobs[core].reset_drop = 1'b0;
      tile_knobs[core].occ_hold = 1'b0;
      tile_knobs[core].occ_drop = 1'b0;
      iso_ack_drop[core] = 1'b0;
    endtask

    // Outside a tile-control reset the isolation request falls only once the tile reset
    // handshake is over, and the drain request only once the isolation acknowledge has
    // fallen. A request flop that changes on an edge acted on the port value sampled two
    // edges earlier, which is index 3 of the history here.
    task watch_release_order();
      logic [3:0] iso_req_seen[MaxCores];
      logic [3:0] iso_ack_seen[MaxCores];
      logic [3:0] drain_req_seen[MaxCores];
      logic [3:0] reset_req_seen[MaxCores];
      logic [3:0] reset_ack_seen[MaxCores];
      int unsigned quiet;
      for (int c = 0; c < MaxCores; c++) begin
        iso_req_seen[c] = '0;
        iso_ack_seen[c] = '0;
        drain_req_seen[c] = '0;
        reset_req_seen[c] = '0;
        reset_ack_seen[c] = '0;
      end
      quiet = 0;
      while (order_watch_on) begin
        @(posedge vif.clk);
        quiet = vif.tile_ctl_rst_n ? quiet + 1 : 0;
        for (int c = 0; c < num_cores; c++) begin
          iso_req_seen[c] = {iso_req_seen[c][2:0], vif.iso_req[c]};
          iso_ack_seen[c] = {iso_ack_seen[c][2:0], vif.iso_ack[c]};
          drain_req_seen[c] = {drain_req_seen[c][2:0], vif.drain_req[c]};
          reset_req_seen[c] = {reset_req_seen[c][2:0], vif.tile_rst_req[c]};
          reset_ack_seen[c] = {reset_ack_seen[c][2:0], tile_rst_ack_now[c]};
          if (quiet < 12) continue;
          if (iso_req_seen[c][1] && !iso_req_seen[c][0] &&
              (reset_req_seen[c][1] || reset_ack_seen[c][3])) begin
            check_fail($sformatf("core %0d isolation released during a tile reset handshake", c));
          end
          if (drain_req_seen[c][1] && !drain_req_seen[c][0] &&
              (iso_req_seen[c][1] || iso_ack_seen[c][3])) begin
            check_fail($sformatf("core %0d drain released before the isolation acknowledge fell", c));
          end
        end
      end
    endtask

    // After a tile-control reset the first request to the tile may rise only once every
    // acknowledge of that tile has been low at the port two edges earlier.
    task watch_first_request(int unsigned core, int unsigned limit);
      logic [3:0] ack_seen;
      bit any_ack;
      bit any_request;
      wait (vif.tile_ctl_rst_n === 1'b1);
      ack_seen = '1;
      for (int cycle = 0; cycle < limit; cycle++) begin
        @(posedge vif.clk);
        any_ack = vif.drain_ack[core] || vif.iso_ack[core] || vif.occ_ack[core] ||
                  tile_rst_ack_now[core];
        any_request = vif.drain_req[core] || vif.iso_req[core] || vif.occ_req[core] ||
                      vif.tile_rst_req[core];
        ack_seen = {ack_seen[2:0], any_ack};
        if (any_request) begin
          if (ack_seen[3]) begin
            check_fail($sformatf("core %0d request raised after a tile-control reset before every acknowledge fell",
                                 core));
          end
          break;
        end
      end
    endtask

    // From a bus reset until the tile is idle again, nothing starts: no scan activity, no
    // isolation or tile reset after a cut join, and no new isolation after a cut restore.
    task watch_until_idle(int unsigned core, tile_step_e step);
      bit iso_before;
      idle_seen = 1'b0;
      iso_before = vif.iso_req[core];
      while (!idle_seen) begin
        @(posedge vif.clk);
        if (!vif.drain_req[core] && !vif.drain_ack[core] && !vif.iso_req[core] && !vif.iso_ack[core] &&
            !vif.tile_rst_req[core] && !tile_rst_ack_now[core]) begin
          idle_seen = 1'b1;
          break;
        end
        if (vif.scan_en[core] || vif.shift[core] || vif.occ_req[core]) begin
          check_fail($sformatf("core %0d scan or capture before its tile was idle after a bus reset", core));
          break;
        end
        if (step <= StepIsolate && vif.tile_rst_req[core]) begin
          check_fail($sformatf("core %0d tile reset after its join was cut by a bus reset", core));
          break;
        end
        if ((step == StepDrain || !iso_before) && vif.iso_req[core]) begin
          check_fail($sformatf("core %0d isolation requested again before its tile was idle", core));
          break;
        end
        iso_before = vif.iso_req[core];
      end
    endtask

    // core 0 alone, one pattern, then a layout without it
    task send_core0_test();
      layout_t layout;
      layout = spread_layout(take_epoch(), ModeStream, 1'b0, 16, 0);
      for (int c = 1; c < num_cores; c++) layout.field[c].mode = ModeOff;
      new_streams(layout, 1);
      send_sync();
      send_config(layout);
      send_data(layout, streams, frames_for(layout, num_cores, streams), 4);
      stop_all(take_epoch());
    endtask

    // The tile-control reset stays low until the tile models have seen their requests fall,
    // so that a tile reset they finish inside the reset is not taken for a new one.
    task place_reset(bit tile_ctl);
      if (tile_ctl) tile_ctl_reset_pulse(random_range(10, 14));
      else begin
        bus_reset_assert();
        wait_cycles(random_range(3, 8));
        bus_reset_release();
      end
    endtask

    // Core 0 joins alone while its drain or isolation acknowledge is held low, and the reset
    // comes the given number of cycles into that wait. A bus reset withdraws the test request,
    // so the controller keeps the raised requests up until their acknowledges and releases
    // them in order, with no isolation after a cut drain and no tile reset. A new test asked
    // for right after the bus reset waits until the tile is idle. After a tile-control reset
    // the join is served again from the drain step and the test runs as usual, or with the
    // acknowledge held past its timeout it is refused.
    task join_round(tile_step_e step, bit tile_ctl, int unsigned offset, bit long_hold);
      layout_t layout;
      int unsigned waited;
      int unsigned resets_before;
      int unsigned captures_before;
      bit refused;
      string what;
      what = $sformatf("%s reset %0d cycles into the %s%s", tile_ctl ? "tile-control" : "bus",
                       offset, step_name(step), long_hold ? ", held past its timeout" : "");
      $display("round: %s", what);
      layout = spread_layout(take_epoch(), ModeStream, 1'b0, 16, 0);
      for (int c = 1; c < num_cores; c++) layout.field[c].mode = ModeOff;
      new_streams(layout, 1);
      resets_before = tile_resets[0];
      captures_before = tile_captures[0];
      refused = tile_ctl && long_hold;
      model.refuse_join[0] = refused;
      if (step == StepDrain) tile_knobs[0].drain_drop = 1'b1;
      else iso_ack_drop[0] = 1'b1;
      send_sync();
      send_config(layout);
      send_data(layout, streams, frames_for(layout, num_cores, streams), 4);

      waited = 0;
      while (!(step == StepDrain ? vif.drain_req[0] : vif.iso_req[0]) && waited < 20000) begin
        @(posedge vif.clk);
        waited++;
      end
      if (waited >= 20000) begin
        check_fail($sformatf("%s: the step was never reached", what));
        release_knobs(0);
        return;
      end
      wait_cycles(offset);
      require(in_step(step), $sformatf("%s: core 0 left the step before the reset", what));
      place_reset(tile_ctl);

      if (!tile_ctl) begin
        fork
          watch_until_idle(0, step);
        join_none
        send_core0_test();
        wait_cycles(random_range(5, 60));
        require(vif.drain_req[0], $sformatf("%s: drain request dropped before its acknowledge", what));
        if (step == StepIsolate) begin
          require(vif.iso_req[0], $sformatf("%s: isolation request dropped before its acknowledge", what));
        end
        release_knobs(0);
        wait_egress_idle(100000);
        wait_idle_tile(0, what);
        require(idle_seen, $sformatf("%s: the next test started before the tile was idle", what));
        require(tile_resets[0] == resets_before + 1 && tile_captures[0] == captures_before + 1,
                $sformatf("%s: %0d tile resets and %0d captures, 1 and 1 expected in the next test",
                          what, tile_resets[0] - resets_before, tile_captures[0] - captures_before));
        wait_register_access();
        expect_status(0, what);
      end else begin
        fork
          watch_first_request(0, 3000);
        join_none
        wait_cycles(long_hold ? ((step == StepDrain) ? TileDrainTimeout : TileIsoTimeout) + 300 :
                                random_range(5, 60));
        if (long_hold) begin
          require(step == StepDrain ? vif.drain_req[0] && !vif.iso_req[0] : vif.iso_req[0],
                  $sformatf("%s: request not held after the timeout", what));
        end
        release_knobs(0);
        wait_egress_idle(100000);
        stop_all(take_epoch());
        wait_egress_idle(100000);
        wait_idle_tile(0, what);
        if (refused) begin
          require(model.core[0].refused, $sformatf("%s: the model saw no refusal", what));
          require(tile_resets[0] == resets_before && tile_captures[0] == captures_before,
                  $sformatf("%s: the refused tile was reset or captured", what));
        end else begin
          require(tile_captures[0] == captures_before + 1,
                  $sformatf("%s: %0d captures in the test served again, 1 expected", what,
                            tile_captures[0] - captures_before));
          require(tile_resets[0] == resets_before + 1,
                  $sformatf("%s: %0d tile resets, 1 expected at the end of the test", what,
                            tile_resets[0] - resets_before));
        end
        expect_status(0, what);
      end
      check_registers();
      clear_status(0);
    endtask

    // Core 0 runs a test alone and is held in a step of its restore by its tile reset,
    // isolation or drain acknowledge. For the tile reset, the late phase holds the
    // acknowledge high after the request has fallen, the early one holds it low under the
    // request. The next test is asked for right after the reset, while the step is still held.
    // A bus reset leaves the restore running in order, with one tile reset, and the next test
    // waits until the tile is idle. A tile-control reset drops every request and asks for no
    // further tile reset, and the next test waits until every acknowledge has fallen. An
    // acknowledge held past its timeout sets RESTORE_TIMEOUT, and the next test, still
    // waiting then, is refused.
    task restore_round(tile_step_e step, bit tile_ctl, int unsigned offset, bit late_phase,
                       bit long_hold);
      int unsigned waited;
      int unsigned resets_before;
      int unsigned captures_before;
      int unsigned hold;
      bit reached;
      bit ack_low;
      string what;
      what = $sformatf("%s reset %0d cycles into the %s%s%s", tile_ctl ? "tile-control" : "bus",
                       offset, step_name(step),
                       step == StepTileReset ? (late_phase ? " (acknowledge high)" : " (request up)") : "",
                       long_hold ? ", held past its timeout" : "");
      $display("round: %s", what);
      resets_before = tile_resets[0];
      captures_before = tile_captures[0];
      ack_low = step == StepTileReset && !late_phase;
      if (ack_low) tile_knobs[0].reset_drop = 1'b1;
      send_core0_test();

      waited = 0;
      while (!vif.iso_ack[0] && waited < 20000) begin
        @(posedge vif.clk);
        waited++;
      end
      if (step == StepReleaseIsolation) tile_knobs[0].iso_hold = 1'b1;
      if (step == StepReleaseDrain) tile_knobs[0].drain_hold = 1'b1;
      if (step == StepTileReset && late_phase) begin
        while (!tile_rst_ack_now[0] && waited < 20000) begin
          @(posedge vif.clk);
          waited++;
        end
        #0.1;
        tile_knobs[0].reset_hold = 1'b1;
      end

      // the start of the step
      reached = 1'b0;
      while (!reached && waited < 20000) begin
        @(posedge vif.clk);
        waited++;
        case (step)
          StepTileReset: reached = late_phase ? !vif.tile_rst_req[0] && tile_rst_ack_now[0] :
                                                vif.tile_rst_req[0];
          StepReleaseIsolation: reached = !vif.iso_req[0];
          default: reached = !vif.drain_req[0] && !vif.iso_ack[0];
        endcase
      end
      if (!reached) begin
        check_fail($sformatf("%s: the step was never reached", what));
        release_knobs(0);
        return;
      end
      wait_cycles(offset);
      require(in_step(step), $sformatf("%s: core 0 left the step before the reset", what));
      place_reset(tile_ctl);
      if (tile_ctl) begin
        fork
          watch_first_request(0, 6000);
        join_none
      end else begin
        fork
          watch_until_idle(0, step);
        join_none
      end
      model.refuse_join[0] = long_hold;
      send_core0_test();

      if (!long_hold) hold = random_range(5, 60);
      else if (step == StepReleaseDrain) hold = TileDrainTimeout + 300;
      else hold = TileResetTimeout + 300;
      wait_cycles(hold);
      if (tile_ctl && !ack_low) begin
        require(!vif.drain_req[0] && !vif.iso_req[0] && !vif.tile_rst_req[0],
                $sformatf("%s: a request is up while an acknowledge is still held high", what));
      end
      if (!tile_ctl) begin
        case (step)
          StepTileReset: begin
            require(vif.iso_req[0] && vif.drain_req[0],
                    $sformatf("%s: isolation or drain released before the tile reset ended", what));
            if (!late_phase) begin
              require(vif.tile_rst_req[0], $sformatf("%s: tile reset request dropped before its acknowledge",
                                                     what));
            end
          end
          StepReleaseIsolation: begin
            require(vif.drain_req[0], $sformatf("%s: drain released before the isolation acknowledge fell",
                                                what));
          end
          default: begin
          end
        endcase
      end
      release_knobs(0);
      wait_egress_idle(100000);
      wait_idle_tile(0, what);
      wait_cycles(2);
      if (!tile_ctl) require(idle_seen, $sformatf("%s: the next test started before the tile was idle", what));

      // one tile reset for each test that ran, and none asked for by a tile-control reset
      if (long_hold) require(model.core[0].refused, $sformatf("%s: the next test was not refused", what));
      if (tile_ctl && ack_low) begin
        require(tile_resets[0] >= resets_before + 1 && tile_resets[0] <= resets_before + 2,
                $sformatf("%s: %0d tile resets, 1 or 2 expected", what, tile_resets[0] - resets_before));
      end else begin
        require(tile_resets[0] == resets_before + (long_hold ? 1 : 2),
                $sformatf("%s: %0d tile resets in the two tests, %0d expected", what,
                          tile_resets[0] - resets_before, long_hold ? 1 : 2));
      end
      require(tile_captures[0] == captures_before + (long_hold ? 1 : 2),
              $sformatf("%s: core 0 made %0d captures in the two tests, %0d expected", what,
                        tile_captures[0] - captures_before, long_hold ? 1 : 2));
      wait_register_access();
      model.core[0].restore_timeout = long_hold;
      expect_status(0, what);
      clear_status(0);
      check_registers();
    endtask

    // The bus or the tile-control reset in every step of the controller that a held
    // acknowledge can stretch, at offsets from the first cycles of the step to well inside
    // it, each round followed by the next round's test. A last test on both tiles is
    // checked bit for bit.
    task test_reset_step_sweep(bit tile_ctl);
      int unsigned lows[3] = '{0, 3, 16};
      int unsigned highs[3] = '{2, 15, 80};
      int unsigned rounds;
      realtime started;
      ready_percent = 100;
      valid_percent = 100;
      measure_pclk();
      start_link();
      order_watch_on = 1'b1;
      fork
        watch_release_order();
      join_none
      rounds = 0;
      started = $realtime;
      for (int step = StepDrain; step <= StepReleaseDrain; step++) begin
        for (int index = 0; index < 3; index++) begin
          if (step <= StepIsolate) begin
            join_round(tile_step_e'(step), tile_ctl, random_range(lows[index], highs[index]), 1'b0);
          end else begin
            restore_round(tile_step_e'(step), tile_ctl, random_range(lows[index], highs[index]),
                          index % 2 == 1, 1'b0);
          end
          rounds++;
        end
      end

      // Acknowledges held past the isolation or tile reset timeout. The drain timeout is
      // four times longer and is left to the drain tests, to keep the sweep short.
      if (tile_ctl) begin
        join_round(StepIsolate, 1'b1, random_range(3, 40), 1'b1);
        restore_round(StepTileReset, 1'b1, random_range(3, 40), 1'b1, 1'b1);
      end else begin
        restore_round(StepTileReset, 1'b0, random_range(3, 40), 1'b0, 1'b1);
        restore_round(StepReleaseIsolation, 1'b0, random_range(3, 40), 1'b0, 1'b1);
      end
      rounds += 2;
      $display("%0d rounds of %s resets in the drain, isolation, tile reset and release steps, %0d cycles",
               rounds, tile_ctl ? "tile-control" : "bus",
               int'(($realtime - started) / model.access.clk_period));

      clean_capture_test(take_epoch(), take_epoch(), "the test after the sweep");
      order_watch_on = 1'b0;
      finish_model();
      check_registers();
    endtask

    // A drain acknowledge that rises while the last core's controller is idle and stays up.
    // A join asked for before the timeout waits for it and is then refused, with
    // RESTORE_TIMEOUT for the stray acknowledge, and the drain is never requested. A second
    // stray acknowledge falls before its timeout, and the join waiting on it is granted.
    task test_drain_ack_stuck_join();
      layout_t next;
      layout_t spread;
      int unsigned last;
      int unsigned hold;
      realtime held_at;
      bit [31:0] status;
      last = num_cores - 1;
      ready_percent = 90;
      start_link();
      layout_now = spread_layout(4'd1, ModeStream, 1'b1, 24, 0);
      layout_now.field[last].mode = ModeOff;
      new_streams(layout_now, 2);
      send_config(layout_now);
      send_data(layout_now, streams, 10, 5);
      wait_tx_idle();

      // stuck past the drain timeout, the join asked for well before it
      @(posedge vif.clk);
      #0.1;
      tile_knobs[last].drain_hold = 1'b1;
      held_at = $realtime;
      wait_cycles(random_range(0, 1500));
      next = layout_now;
      next.epoch = 4'd2;
      spread = spread_layout(4'd0, ModeStream, 1'b1, 24, 0);
      next.field[last] = spread.field[last];
      streams[last] = new(ModeStream, 1'b1);
      streams[last].add_patterns(2);
      model.refuse_join[last] = 1'b1;
      send_config(next);
      send_data(next, streams, 30, 5);
      wait_cycles_from(held_at, TileDrainTimeout - 200);
      apb_read(core_reg(last, CoreStatus), status);
      require(status[StatusBitRefused] == 1'b0 && status[StatusStrayAckBit] == 1'b0,
              $sformatf("CORE_STATUS(%0d) %h, the stray drain acknowledge timed out early", last, status));
      wait_cycles_from(held_at, TileDrainTimeout + 100);
      model.core[last].stray_ack = 1'b1;
      apb_read(core_reg(last, CoreStatus), status);
      require(status[StatusBitRefused] && status[StatusStrayAckBit],
              $sformatf("CORE_STATUS(%0d) %h, REFUSED and STRAY_ACK expected 100 cycles after the drain timeout",
                        last, status));
      wait_egress_idle(100000);
      wait_cycles(100);
      check_registers();
      require(model.core[last].refused, "the join was not refused");
      require(!vif.drain_req[last] && !vif.iso_req[last] && !vif.scan_en[last],
              "the refused tile was asked to drain or isolate");

      // the acknowledge falls, and a join after a layout without the core is granted
      tile_knobs[last].drain_hold = 1'b0;
      layout_now = next;
      layout_now.epoch = 4'd3;
      layout_now.field[last].mode = ModeOff;
      send_config(layout_now);
      send_data(layout_now, streams, 4, 2);
      wait_egress_idle();
      wait_cycles(100);
      clear_status(last);
      next.epoch = 4'd4;
      streams[last] = new(ModeStream, 1'b1);
      streams[last].add_patterns(2);
      send_config(next);
      send_data(next, streams, frames_for(next, num_cores, streams), 5);
      layout_now = next;
      layout_now.epoch = 4'd5;
      layout_now.field[last].mode = ModeOff;
      send_config(layout_now);
      send_data(layout_now, streams, 4, 2);
      wait_egress_idle(100000);
      wait_idle_tile(last, "after the granted join");
      expect_status(last, "a join after the stuck acknowledge fell");
      check_registers();
      expect_captures(last, 1);

      // stuck for less than the timeout, with a join waiting on it
      @(posedge vif.clk);
      #0.1;
      tile_knobs[last].drain_hold = 1'b1;
      held_at = $realtime;
      hold = random_range(300, 800);
      wait_cycles(random_range(10, 150));
      next.epoch = 4'd6;
      streams[last] = new(ModeStream, 1'b1);
      streams[last].add_patterns(2);
      send_config(next);
      send_data(next, streams, frames_for(next, num_cores, streams), 5);
      while ($realtime < held_at + hold * model.access.clk_period) begin
        @(posedge vif.clk);
        if (vif.drain_req[last] || vif.iso_req[last] || vif.scan_en[last]) begin
          check_fail("drain or isolation requested while the drain acknowledge was stuck high");
          break;
        end
      end
      tile_knobs[last].drain_hold = 1'b0;
      stop_all(4'd7);
      finish_model();
      wait_idle_tile(last, "after the short stuck acknowledge");
      expect_status(last, "a join waiting on a stuck acknowledge that fell before its timeout");
      check_registers();
      expect_captures(last, 2);
      for (int c = 0; c < num_cores; c++) expect_restored(c);
    endtask

    // Core 0's drain acknowledge falls under the permit. A short loss changes nothing. A loss
    // past the drain timeout sets RESTORE_TIMEOUT while the test goes on to its end, and the
    // drain request is held until the acknowledge returns. Every bit of both tests is checked.
    task test_drain_ack_lost_permit();
      int unsigned waited;
      int unsigned resets_before;
      longint shifts_before;
      realtime lost_at;
      ready_percent = 90;
      start_link();

      // a short loss in the shift words of the second pattern
      layout_now = spread_layout(4'd1, ModeStream, 1'b1, 24, 0);
      new_streams(layout_now, 8);
      send_config(layout_now);
      send_data(layout_now, streams, frames_for(layout_now, num_cores, streams), 5);
      stop_all(4'd2);
      waited = 0;
      while (!(vif.shift[0] && tile_shifts[0] >= ChainLength + 4) && waited < 40000) begin
        @(posedge vif.clk);
        waited++;
      end
      require(vif.shift[0], "core 0 never reached its second pattern");
      #0.3;
      tile_knobs[0].drain_drop = 1'b1;
      shifts_before = tile_shifts[0];
      wait_cycles(random_range(40, 120));
      require(vif.drain_req[0] && vif.iso_req[0] && tile_shifts[0] > shifts_before,
              $sformatf("core 0 drain %0b, isolation %0b, %0d shifts during a short drain loss",
                        vif.drain_req[0], vif.iso_req[0], tile_shifts[0] - shifts_before));
      tile_knobs[0].drain_drop = 1'b0;
      wait_egress_idle(100000);
      for (int c = 0; c < num_cores; c++) wait_idle_tile(c, "after a short drain loss");
      expect_status(0, "a short loss of the drain acknowledge");
      check_registers();

      // a loss past the drain timeout, from the first pattern into the restore
      resets_before = tile_resets[0];
      layout_now = spread_layout(4'd3, ModeStream, 1'b0, 24, 8);
      new_streams(layout_now, 3);
      send_config(layout_now);
      send_data(layout_now, streams, frames_for(layout_now, num_cores, streams), 5);
      stop_all(4'd4);
      waited = 0;
      while (!vif.shift[0] && waited < 40000) begin
        @(posedge vif.clk);
        waited++;
      end
      #0.3;
      tile_knobs[0].drain_drop = 1'b1;
      lost_at = $realtime;
      wait_egress_idle(100000);
      waited = 0;
      while ((vif.iso_req[0] || vif.iso_ack[0]) && waited < 4000) begin
        @(posedge vif.clk);
        waited++;
      end
      require(!vif.iso_req[0] && !vif.iso_ack[0], "core 0 restore did not reach the drain release");
      require(tile_resets[0] == resets_before + 1, "core 0 tile not reset in the restore");
      wait_cycles_from(lost_at, TileDrainTimeout + 200);
      require(vif.drain_req[0], "drain request dropped before its acknowledge returned");
      model.core[0].restore_timeout = 1'b1;
      model.core[0].phase = PhaseRestore;
      expect_status(0, "a drain acknowledge lost past its timeout");
      tile_knobs[0].drain_drop = 1'b0;
      for (int c = 0; c < num_cores; c++) wait_idle_tile(c, "after a long drain loss");
      model.core[0].phase = PhaseIdle;
      apb_write(core_reg(0, CoreStatus), 32'h8);
      wait_cycles(8);
      check_registers();

      // the next test
      stream_smoke(4'd5);
      finish_model();
      check_registers();
      for (int c = 0; c < num_cores; c++) begin
        expect_captures(c, 13);
        expect_restored(c);
      end
    endtask

    // A tile reset acknowledge with no request. In Idle, past its timeout, it sets
    // RESTORE_TIMEOUT and a join made while it stays up is refused. Under the permit a short
    // one changes nothing and a long one sets RESTORE_TIMEOUT, the test goes on, and the tile
    // reset of the restore is asked for only once the acknowledge has fallen.
    task test_tile_rst_ack_stray();
      layout_t next;
      layout_t spread;
      int unsigned last;
      int unsigned waited;
      int unsigned resets_before;
      longint shifts_before;
      realtime held_at;
      last = num_cores - 1;
      ready_percent = 90;
      start_link();
      layout_now = spread_layout(4'd1, ModeStream, 1'b0, 24, 0);
      layout_now.field[last].mode = ModeOff;
      new_streams(layout_now, 2);
      send_config(layout_now);
      send_data(layout_now, streams, 10, 5);
      wait_tx_idle();

      // in Idle, past the tile reset timeout, then a join
      @(posedge vif.clk);
      #0.1;
      tile_knobs[last].reset_hold = 1'b1;
      held_at = $realtime;
      wait_cycles_from(held_at, TileResetTimeout - 200);
      expect_status(last, "a stray tile reset acknowledge before its timeout");
      wait_cycles_from(held_at, TileResetTimeout + 100);
      model.core[last].stray_ack = 1'b1;
      expect_status(last, "a stray tile reset acknowledge in Idle past its timeout");
      next = layout_now;
      next.epoch = 4'd2;
      spread = spread_layout(4'd0, ModeStream, 1'b0, 24, 0);
      next.field[last] = spread.field[last];
      streams[last] = new(ModeStream, 1'b0);
      streams[last].add_patterns(2);
      model.refuse_join[last] = 1'b1;
      send_config(next);
      send_data(next, streams, 20, 5);
      wait_egress_idle(100000);
      wait_cycles(100);
      require(model.core[last].refused, "the join was not refused");
      require(!vif.drain_req[last] && !vif.iso_req[last] && !vif.tile_rst_req[last] && !vif.scan_en[last],
              "the tile was asked to drain, isolate or reset under a stray tile reset acknowledge");
      expect_status(last, "a join under a stray tile reset acknowledge");
      check_registers();
      tile_knobs[last].reset_hold = 1'b0;
      layout_now = next;
      layout_now.epoch = 4'd3;
      layout_now.field[last].mode = ModeOff;
      send_config(layout_now);
      send_data(layout_now, streams, 4, 2);
      wait_egress_idle();
      wait_cycles(100);
      clear_status(last);

      // under the permit, a short one in the first pattern and a long one from the third
      resets_before = tile_resets[0];
      layout_now = spread_layout(4'd4, ModeStream, 1'b0, 24, 0);
      new_streams(layout_now, 8);
      send_config(layout_now);
      send_data(layout_now, streams, frames_for(layout_now, num_cores, streams), 5);
      stop_all(4'd5);
      waited = 0;
      while (!vif.shift[0] && waited < 40000) begin
        @(posedge vif.clk);
        waited++;
      end
      #0.3;
      shifts_before = tile_shifts[0];
      tile_knobs[0].reset_hold = 1'b1;
      wait_cycles(random_range(40, 100));
      tile_knobs[0].reset_hold = 1'b0;
      require(tile_shifts[0] > shifts_before, "core 0 stopped shifting under a short stray tile reset acknowledge");
      expect_status(0, "a short stray tile reset acknowledge under the permit");
      waited = 0;
      while (!(vif.shift[0] && tile_shifts[0] >= shifts_before + 2 * ChainLength) && waited < 40000) begin
        @(posedge vif.clk);
        waited++;
      end
      require(vif.shift[0], "core 0 never reached its third pattern");
      #0.3;
      tile_knobs[0].reset_hold = 1'b1;
      held_at = $realtime;
      wait_egress_idle(100000);
      waited = 0;
      while (vif.scan_en[0] && waited < 2000) begin
        @(posedge vif.clk);
        waited++;
      end
      // The timeout falls in the restore when the test has ended well before it, and is then
      // a restore timeout. Under the permit it would be a stray acknowledge.
      require($realtime + 100 * model.access.clk_period < held_at + TileResetTimeout * model.access.clk_period,
              "the test with the stray tile reset acknowledge ended too close to its timeout");
      wait_cycles(100);
      require(!vif.tile_rst_req[0] && vif.iso_req[0] && tile_resets[0] == resets_before,
              $sformatf("tile reset request %0b, isolation request %0b, %0d tile resets at the end of the test with the stray acknowledge high",
                        vif.tile_rst_req[0], vif.iso_req[0], tile_resets[0] - resets_before));
      wait_cycles_from(held_at, TileResetTimeout + 200);
      model.core[0].restore_timeout = 1'b1;
      model.core[0].phase = PhaseRestore;
      expect_status(0, "a stray tile reset acknowledge under the permit past its timeout");
      require(!vif.tile_rst_req[0] && vif.iso_req[0],
              $sformatf("tile reset request %0b, isolation request %0b past the timeout with the stray acknowledge high",
                        vif.tile_rst_req[0], vif.iso_req[0]));
      tile_knobs[0].reset_hold = 1'b0;
      for (int c = 0; c < num_cores; c++) wait_idle_tile(c, "after the stray tile reset acknowledge");
      wait_cycles(4);
      model.core[0].phase = PhaseIdle;
      require(tile_resets[0] == resets_before + 1,
              $sformatf("core 0: %0d tile resets in the restore, 1 expected", tile_resets[0] - resets_before));
      apb_write(core_reg(0, CoreStatus), 32'h8);
      wait_cycles(8);
      check_registers();

      // the next test
      stream_smoke(4'd6);
      finish_model();
      check_registers();
      for (int c = 0; c < num_cores; c++) begin
        expect_captures(c, 10);
        expect_restored(c);
      end
    endtask

    // An OCC acknowledge with no request. In Idle, past the OCC timeout, it sets OCC_TIMEOUT
    // alone and a join made while it stays up is refused. A short one in Idle holds a join
    // until it falls. Under the permit a short one only delays the next capture, and every
    // bit is checked.
    task test_occ_ack_stray();
      layout_t next;
      layout_t spread;
      int unsigned last;
      int unsigned hold;
      int unsigned waited;
      int unsigned captures_before;
      realtime held_at;
      last = num_cores - 1;
      ready_percent = 90;
      start_link();
      layout_now = spread_layout(4'd1, ModeStream, 1'b0, 24, 0);
      layout_now.field[last].mode = ModeOff;
      new_streams(layout_now, 2);
      send_config(layout_now);
      send_data(layout_now, streams, 10, 5);
      wait_tx_idle();

      // in Idle, past its timeout, then a join
      @(posedge vif.clk);
      #0.1;
      tile_knobs[last].occ_hold = 1'b1;
      held_at = $realtime;
      wait_cycles_from(held_at, TileOccTimeout - 100);
      expect_status(last, "a stray OCC acknowledge before its timeout");
      wait_cycles_from(held_at, TileOccTimeout + 100);
      model.core[last].occ_timeout = 1'b1;
      expect_status(last, "a stray OCC acknowledge in Idle past its timeout");
      next = layout_now;
      next.epoch = 4'd2;
      spread = spread_layout(4'd0, ModeStream, 1'b0, 24, 0);
      next.field[last] = spread.field[last];
      streams[last] = new(ModeStream, 1'b0);
      streams[last].add_patterns(2);
      model.refuse_join[last] = 1'b1;
      model.core[last].occ_timeout = 1'b1;
      send_config(next);
      send_data(next, streams, 20, 5);
      wait_egress_idle(100000);
      wait_cycles(100);
      require(model.core[last].refused, "the join was not refused");
      require(!vif.drain_req[last] && !vif.iso_req[last] && !vif.occ_req[last] && !vif.scan_en[last],
              "the tile was asked to drain, isolate or capture under a stray OCC acknowledge");
      expect_status(last, "a join under a stray OCC acknowledge");
      check_registers();
      tile_knobs[last].occ_hold = 1'b0;
      layout_now = next;
      layout_now.epoch = 4'd3;
      layout_now.field[last].mode = ModeOff;
      send_config(layout_now);
      send_data(layout_now, streams, 4, 2);
      wait_egress_idle();
      wait_cycles(100);
      clear_status(last);

      // in Idle, shorter than the timeout, with a join waiting on it
      @(posedge vif.clk);
      #0.1;
      tile_knobs[last].occ_hold = 1'b1;
      held_at = $realtime;
      hold = random_range(120, 200);
      next.epoch = 4'd4;
      streams[last] = new(ModeStream, 1'b0);
      streams[last].add_patterns(4);
      send_config(next);
      send_data(next, streams, frames_for(next, num_cores, streams), 5);
      stop_all(4'd5);
      while ($realtime < held_at + hold * model.access.clk_period) begin
        @(posedge vif.clk);
        if (vif.drain_req[last]) begin
          check_fail("drain requested while the OCC acknowledge was high in Idle");
          break;
        end
      end
      tile_knobs[last].occ_hold = 1'b0;

      // under the permit, shorter than the timeout, in the shift words of a pattern
      waited = 0;
      while (!(vif.shift[last] && tile_shifts[last] % ChainLength == 10 &&
               tile_shifts[last] >= ChainLength) && waited < 40000) begin
        @(posedge vif.clk);
        waited++;
      end
      require(vif.shift[last], "the last core never reached its second pattern");
      captures_before = tile_captures[last];
      #0.3;
      tile_knobs[last].occ_hold = 1'b1;
      wait_cycles(random_range(60, 200));
      require(!vif.occ_req[last] && tile_captures[last] == captures_before,
              "a capture was asked for while the OCC acknowledge was high");
      tile_knobs[last].occ_hold = 1'b0;
      finish_model();
      wait_idle_tile(last, "after the stray OCC acknowledges");
      expect_status(last, "short stray OCC acknowledges");
      check_registers();
      expect_captures(last, 4);
      for (int c = 0; c < num_cores; c++) expect_restored(c);
    endtask

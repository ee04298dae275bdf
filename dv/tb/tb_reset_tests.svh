    realtime pclk_period = 0;
    bit [31:0] irq_enable_now = '0;

    task measure_pclk();
      realtime first;
      @(posedge vif.pclk);
      first = $realtime;
      @(posedge vif.pclk);
      pclk_period = $realtime - first;
      model.access.pclk_period = pclk_period;
    endtask

    function realtime served_from();
      return model.access.apb_served_from();
    endfunction

    // rst_ni alone, asserted and released a random time into a clock cycle
    task bus_reset_assert();
      #(real'(random_range(100, 2400)) / 1000.0);
      bus_reset_fall();
    endtask

    task bus_reset_release();
      #(real'(random_range(100, 2400)) / 1000.0);
      bus_reset_rise();
    endtask

    // rst_ni falls now, and the bench forgets what the bus domain will lose
    task bus_reset_fall();
      vif.rst_n = 1'b0;
      reset_fall_at = $realtime;
      reset_enter_at = -1;
      reset_rise_at = -1;
      model.bus_reset();
      irq_enable_now = '0;
      tx_queue.delete();
      tx_holding = 1'b0;
      rx_flush = 1'b1;
      fork
        begin
          repeat (3) @(posedge vif.clk);
          reset_enter_at = $realtime;
        end
      join_none
    endtask

    task bus_reset_rise();
      vif.rst_n = 1'b1;
      reset_rise_at = $realtime;
      current_width = 32;
    endtask

    task bus_reset_pulse(int unsigned low_cycles);
      bus_reset_assert();
      wait_cycles(low_cycles);
      bus_reset_release();
    endtask

    // Judges the last access against the model's window around the last bus reset. Every
    // access of apb_access passes here, with a refusal of the register file allowed.
    function void apb_judge(string what, bit error, bit may_refuse = 1'b0);
      string reason;
      if (!apb_done) return;
      reason = model.access.apb_judge(apb_start_at, apb_end_at, apb_waits, error, may_refuse);
      if (reason != "") check_fail($sformatf("%s %s", what, reason));
    endfunction

    task apb_read_judged(bit [RegAddrW-1:0] address, output bit [31:0] data, output bit error,
                         input string what);
      apb_access(1'b0, address, 32'h0, data, error);
      apb_judge(what, error);
    endtask

    // from the first pclk_i cycle after rst_ni rises until an access past the window is served
    task apb_after_reset();
      bit [31:0] data;
      bit error;
      bit served_late;
      int unsigned round;
      wait (vif.rst_n === 1'b1);
      apb_read_judged(RegId, data, error, "ID read in the first cycle after a bus reset");
      if (!error && data != (32'hC0E5_0100 | num_cores)) begin
        check_fail($sformatf("ID read %h in the first access after a bus reset", data));
      end
      served_late = 1'b0;
      round = 0;
      while (!served_late && round < 20) begin
        apb_access(1'b1, RegIrqEn, 32'h5A ^ round, data, error);
        apb_judge("IRQ_EN write after a bus reset", error);
        if (!error) irq_enable_now = 32'h5A ^ round;
        served_late = !error && apb_start_at >= served_from();
        apb_read_judged(RegIrqEn, data, error, "IRQ_EN read after a bus reset");
        if (!error && data != irq_enable_now) begin
          check_fail($sformatf("IRQ_EN reads %h after a bus reset, expected %h", data,
                               irq_enable_now));
        end
        round++;
      end
      require(served_late, "no access was served after a bus reset");
      apb_write(RegIrqEn, 32'h0);
      irq_enable_now = '0;
    endtask

    // bus reset alone in mid-traffic or inside a capture window, accesses around it
    task test_reset_bus(bit in_capture);
      bit [31:0] data;
      bit error;
      int unsigned waited;
      ready_percent = 80;
      measure_pclk();
      start_link();
      apb_after_reset();
      set_width(16);
      layout_now = spread_layout(4'd1, ModeStream, 1'b1, 32, 8);
      new_streams(layout_now, 4);
      send_config(layout_now);
      send_data(layout_now, streams, 60, 4);
      waited = 0;
      if (in_capture) begin
        while (!vif.occ_req[0] && waited < 20000) begin
          @(posedge vif.clk);
          waited++;
        end
        require(vif.occ_req[0], "no capture window was reached");
        wait_cycles(random_range(0, 12));
      end else begin
        while (words_checked < 40 && waited < 20000) begin
          @(posedge vif.clk);
          waited++;
        end
      end

      // an access started once the domain is in reset, then accesses from the first cycle after
      fork
        bus_reset_pulse(random_range(4, 20));
        begin
          wait (vif.rst_n === 1'b0);
          repeat (3) @(posedge vif.clk);
          apb_read_judged(RegId, data, error, "ID read in a bus reset");
          apb_after_reset();
        end
      join
      apb_expect(RegWidth, 32'h2, 32'h3, "WIDTH after a bus reset");

      // an access in the first cycle after a reset
      fork
        bus_reset_pulse(random_range(4, 20));
        begin
          wait (vif.rst_n === 1'b0);
          apb_after_reset();
        end
      join

      // an access in flight when the next reset asserts
      fork
        begin
          apb_read_judged(RegId, data, error, "ID read cut by a bus reset");
          if (!error && data != (32'hC0E5_0100 | num_cores)) begin
            check_fail($sformatf("ID read %h across a bus reset", data));
          end
        end
        begin
          @(posedge vif.pclk);
          #(real'(random_range(0, 3 * 7300)) / 1000.0);
          bus_reset_pulse(random_range(4, 20));
        end
      join
      apb_after_reset();

      // the source resumes one byte into a word
      set_width(8);
      send_lanes(32'hA5);
      send_sync();
      layout_now = spread_layout(4'd3, ModeStream, 1'b0, 16, 0);
      new_streams(layout_now, 2);
      send_config(layout_now);
      send_data(layout_now, streams, frames_for(layout_now, num_cores, streams), 6);
      stop_all(4'd4);
      finish_model();
      check_registers();
      for (int c = 0; c < num_cores; c++) begin
        expect_captures(c, 2);
        expect_restored(c);
      end
    endtask

    // APB reset alone inside an access, then an access in the first cycle after it
    task test_reset_apb();
      bit [31:0] data;
      ready_percent = 90;
      measure_pclk();
      start_link();
      apb_after_reset();
      layout_now = spread_layout(4'd1, ModeStream, 1'b0, 24, 0);
      new_streams(layout_now, 2);
      send_config(layout_now);
      send_data(layout_now, streams, frames_for(layout_now, num_cores, streams), 4);
      apb_write(RegIrqEn, 32'h0);
      for (int round = 0; round < 3; round++) begin
        @(posedge vif.pclk);
        vif.psel <= 1'b1;
        vif.penable <= 1'b0;
        vif.pwrite <= 1'b1;
        vif.paddr <= RegIrqEn;
        vif.pwdata <= 32'h5A;
        @(posedge vif.pclk);
        vif.penable <= 1'b1;
        repeat (round) @(posedge vif.pclk);
        #(real'(random_range(100, 3000)) / 1000.0);
        vif.presetn = 1'b0;
        vif.psel <= 1'b0;
        vif.penable <= 1'b0;
        #0.1;
        if (vif.pready) check_fail("pready_o high in APB reset");
        repeat (4) @(posedge vif.pclk);
        @(negedge vif.pclk);
        vif.presetn = 1'b1;
        apb_read(RegIrqEn, data);
        if (data != 32'h0 && data != 32'h5A) begin
          check_fail($sformatf("IRQ_EN reads %h after a cut write of 5a", data));
        end
        apb_write(RegIrqEn, 32'h0);
        apb_expect(RegIrqEn, 32'h0, 32'hFF, "IRQ_EN after an APB reset");
      end
      stop_all(4'd2);
      finish_model();
      check_registers();
    endtask

    // tile-control reset alone, asserted a random time into a cycle
    task tile_ctl_reset_pulse(int unsigned low_cycles);
      #(real'(random_range(100, 2400)) / 1000.0);
      vif.tile_ctl_rst_n = 1'b0;
      repeat (3) @(posedge vif.clk);
      #0.1;
      for (int c = 0; c < num_cores; c++) begin
        if (vif.scan_en[c]) begin
          check_fail($sformatf("core %0d scan enable still high three edges into a tile-control reset", c));
        end
      end
      @(posedge vif.clk);
      #0.1;
      for (int c = 0; c < num_cores; c++) begin
        if (vif.drain_req[c] || vif.iso_req[c] || vif.occ_req[c]) begin
          check_fail($sformatf("core %0d request still high four edges into a tile-control reset", c));
        end
      end
      wait_cycles(low_cycles > 4 ? low_cycles - 4 : 0);
      #(real'(random_range(100, 2400)) / 1000.0);
      vif.tile_ctl_rst_n = 1'b1;
      fork
        watch_no_tile_reset();
      join_none
    endtask

    // after a tile-control reset no tile reset is asked for until the next test is granted
    task watch_no_tile_reset();
      bit done[MaxCores];
      int unsigned resets[MaxCores];
      int unsigned left;
      left = num_cores;
      for (int c = 0; c < num_cores; c++) begin
        done[c] = 1'b0;
        resets[c] = tile_resets[c];
      end
      for (int cycle = 0; cycle < 4000 && left > 0; cycle++) begin
        @(posedge vif.clk);
        for (int c = 0; c < num_cores; c++) begin
          if (done[c]) continue;
          if (vif.drain_req[c] || !vif.tile_ctl_rst_n) begin
            done[c] = 1'b1;
            left--;
          end else if (tile_rst_req_seen(c) || tile_resets[c] != resets[c]) begin
            check_fail($sformatf("core %0d tile reset requested after a tile-control reset", c));
            done[c] = 1'b1;
            left--;
          end
        end
      end
    endtask

    function bit tile_rst_req_seen(int unsigned core);
      return vif.tile_rst_req[core];
    endfunction

    // tile-control reset alone, with the tiles restored and with a test granted and idle
    task test_reset_tile_ctl();
      int unsigned captures_before[MaxCores];
      int unsigned shifts_before[MaxCores];
      ready_percent = 90;
      start_link();
      layout_now = spread_layout(4'd1, ModeStream, 1'b0, 16, 0);
      new_streams(layout_now, 1);
      send_config(layout_now);
      send_data(layout_now, streams, frames_for(layout_now, num_cores, streams), 4);
      stop_all(4'd2);
      wait_egress_idle();
      wait_cycles(400);
      tile_ctl_reset_pulse(random_range(3, 10));
      wait_cycles(100);

      // A test stopped at a pattern boundary, granted and idle. The slice loses
      // the permit with the controller's reset, so the test ends with an error
      // and the fail flag, no further shift or capture, and responses that the
      // specification leaves open until the layout turns the cores off.
      layout_now = spread_layout(4'd3, ModeStream, 1'b0, 16, 0);
      new_streams(layout_now, 2);
      send_config(layout_now);
      send_data(layout_now, streams, 19, 4);
      wait_egress_idle();
      wait_cycles(200);
      for (int c = 0; c < num_cores; c++) model.core[c].blind = 1'b1;
      tile_ctl_reset_pulse(random_range(3, 10));
      wait_cycles(600);
      for (int c = 0; c < num_cores; c++) begin
        captures_before[c] = tile_captures[c];
        shifts_before[c] = tile_shifts[c];
        model.core[c].fail = 1'b1;
        model.core[c].in_error = 1'b1;
      end
      send_data(layout_now, streams, frames_for(layout_now, num_cores, streams), 4);
      stop_all(4'd4);
      finish_model();
      check_registers();
      for (int c = 0; c < num_cores; c++) begin
        require(tile_captures[c] == captures_before[c],
                $sformatf("core %0d captured after it lost the permit", c));
        require(tile_shifts[c] == shifts_before[c],
                $sformatf("core %0d shifted after it lost the permit", c));
        expect_restored(c);
      end
    endtask

    // Clears the status bits a disturbed test may leave and takes the chains from the tiles,
    // so the next test is checked exactly.
    task resync_cores();
      for (int c = 0; c < num_cores; c++) begin
        apb_write(RegCoreBase + RegAddrW'(c * 'h100) + CoreStatus, 32'hF);
        model.core[c].fail = 1'b0;
        model.core[c].refused = 1'b0;
        model.core[c].occ_timeout = 1'b0;
        model.core[c].blind = 1'b0;
        model.core[c].resync_from_tile();
        tile_resync_request[c] = 1'b1;
      end
      wait_cycles(4);
    endtask

    // both resets at random points between clock edges, in traffic and in capture windows
    task test_reset_bus_mid_cycle();
      bit [3:0] epoch;
      int unsigned waited;
      int unsigned bus_resets;
      int unsigned tile_ctl_resets;
      ready_percent = 85;
      measure_pclk();
      start_link();
      apb_after_reset();
      epoch = 4'd1;
      bus_resets = 0;
      tile_ctl_resets = 0;
      for (int round = 0; round < 12; round++) begin
        for (int c = 0; c < num_cores; c++) model.core[c].blind = 1'b1;
        layout_now = spread_layout(epoch, ModeStream, 1'b0, 16, 0);
        new_streams(layout_now, 3);
        send_sync();
        send_config(layout_now);
        send_data(layout_now, streams, frames_for(layout_now, num_cores, streams), 4);
        waited = 0;
        if (round % 2 == 1) begin
          while (!vif.occ_req[round%num_cores] && waited < 20000) begin
            @(posedge vif.clk);
            waited++;
          end
          wait_cycles(random_range(0, 10));
        end else begin
          wait_cycles(random_range(40, 300));
        end
        if (round % 3 != 2) begin
          bus_reset_pulse(random_range(3, 12));
          bus_resets++;
          wait_cycles(4);
        end else begin
          tile_ctl_reset_pulse(random_range(3, 12));
          tile_ctl_resets++;
          wait_egress_idle(100000);
          stop_all(epoch == 4'd7 ? 4'd2 : epoch + 1);
        end
        wait_egress_idle(100000);
        wait_cycles(600);
        epoch = (epoch >= 4'd6) ? 4'd1 : epoch + 2;
      end

      // a last test checked bit for bit
      bus_reset_pulse(random_range(4, 12));
      bus_resets++;
      wait_cycles(600);
      resync_cores();
      apb_after_reset();
      layout_now = spread_layout(4'd2, ModeStream, 1'b1, 24, 8);
      new_streams(layout_now, 2);
      send_sync();
      send_config(layout_now);
      send_data(layout_now, streams, frames_for(layout_now, num_cores, streams), 4);
      stop_all(4'd3);
      finish_model();
      check_registers();
      for (int c = 0; c < num_cores; c++) begin
        expect_captures(c, 2);
        expect_restored(c);
      end
      require(bus_resets >= 8 && tile_ctl_resets >= 4, "too few resets");
    endtask

    // a compare test to its end, then an independent test on the same cores, and a test whose
    // first pattern has corrupted channel bits
    task test_second_test_ring();
      bit [23:0] clean[MaxCores][$];
      bit [23:0] init_words[6];
      bit [23:0] shift_words[32];
      int unsigned length;
      int unsigned masks;
      int unsigned first_load[MaxCores];
      state_t load;
      ready_percent = 80;
      start_link();

      // first test, compare mode with mask reload
      layout_now = spread_layout(4'd1, ModeCompare, 1'b1, 48, 8);
      new_streams(layout_now, 3);
      for (int c = 0; c < num_cores; c++) clean[c] = streams[c].words;
      send_config(layout_now);
      send_data(layout_now, streams, frames_for(layout_now, num_cores, streams), 4);
      stop_all(4'd2);
      wait_egress_idle();
      wait_cycles(600);
      for (int c = 0; c < num_cores; c++) first_load[c] = tile_captures[c];

      // second test, new patterns, the first one with corrupted channel bits
      layout_now = spread_layout(4'd3, ModeCompare, 1'b0, 72, 0);
      new_streams(layout_now, 4);
      for (int c = 0; c < num_cores; c++) begin
        clean[c] = streams[c].words;
        for (int i = 0; i < 6 + ChainLength; i++) begin
          streams[c].words[i][7:0] = streams[c].words[i][7:0] ^ 8'(random_range(1, 255));
        end
      end
      send_config(layout_now);
      send_data(layout_now, streams, frames_for(layout_now, num_cores, streams), 5);
      stop_all(4'd4);
      finish_model();
      check_registers();

      // chain loads against the clean stimulus, each pattern from a cleared ring
      length = pattern_words(ModeCompare, 1'b0);
      masks = mask_words(ModeCompare, 1'b0);
      for (int c = 0; c < num_cores; c++) begin
        require(model.core[c].loads.size() == first_load[c] + 4,
                $sformatf("core %0d: %0d captures in the second test, 4 expected", c,
                          model.core[c].loads.size() - first_load[c]));
        for (int p = 0; p < 4 && first_load[c] + p < model.core[c].loads.size(); p++) begin
          for (int i = 0; i < 6; i++) init_words[i] = clean[c][p*length+masks+i];
          for (int j = 0; j < 32; j++) shift_words[j] = clean[c][p*length+masks+6+j];
          load = pattern_load(init_words, shift_words);
          if (p == 0 && model.core[c].loads[first_load[c]] == load) begin
            check_fail($sformatf("core %0d: the corrupted pattern loaded the clean stimulus", c));
          end
          if (p > 0 && model.core[c].loads[first_load[c]+p] != load) begin
            check_fail($sformatf("core %0d pattern %0d: chain load differs from the clean stimulus: %s",
                                 c, p, state_diff(load, model.core[c].loads[first_load[c]+p])));
          end
        end
        expect_captures(c, 7);
        expect_restored(c);
      end
    endtask

    // the first CONFIG after a bus reset with epoch 0, a middle epoch and epoch 7
    task test_first_config_reset_epoch();
      bit [3:0] epochs[3];
      bit [3:0] stop;
      int unsigned checked;
      ready_percent = 85;
      measure_pclk();
      epochs[0] = 4'd0;
      epochs[1] = 4'(random_range(1, 6));
      epochs[2] = 4'd7;
      start_link();
      apb_after_reset();
      foreach (epochs[e]) begin
        if (e > 0) begin
          bus_reset_pulse(random_range(4, 20));
          wait_cycles(300);
          apb_after_reset();
          send_sync();
        end
        require(!model.active.valid && !model.pending.valid, "a layout set is valid after reset");
        layout_now = spread_layout(epochs[e], ModeStream, 1'b0, 16, 8);
        new_streams(layout_now, 2);

        // no set is valid, so DATA of the epoch is stale before the CONFIG
        send_data(layout_now, streams, 2, 2);
        send_config(layout_now);
        checked = payload_words_checked;
        send_data(layout_now, streams, frames_for(layout_now, num_cores, streams), 4);
        wait_egress_idle();
        wait_cycles(20);
        require(model.active.valid && model.active.epoch == epochs[e],
                $sformatf("epoch %0d was not applied", epochs[e]));
        require(!model.err[ErrCfgEpoch], "configuration epoch error predicted");
        require(payload_words_checked > checked,
                $sformatf("no payload checked with epoch %0d", epochs[e]));
        check_registers();
        stop = (epochs[e] == 4'd1) ? 4'd2 : 4'd1;
        stop_all(stop);
        wait_egress_idle();
        wait_cycles(400);
        for (int c = 0; c < num_cores; c++) expect_restored(c);
      end
      finish_model();
      check_registers();
      require(model.stale_count >= 1, "no stale packet before the first CONFIG");
    endtask

    // a drain timeout and an isolation timeout, each answered late, then a normal join
    task test_late_acks();
      layout_t next;
      layout_t spread;
      int unsigned last;
      int unsigned waited;
      last = num_cores - 1;
      ready_percent = 90;
      start_link();
      layout_now = spread_layout(4'd1, ModeStream, 1'b0, 24, 0);
      layout_now.field[last].mode = ModeOff;
      new_streams(layout_now, 2);
      send_config(layout_now);
      send_data(layout_now, streams, 10, 5);

      for (int kind = 0; kind < 2; kind++) begin
        if (kind == 0) tile_knobs[last].drain_never = 1'b1;
        else begin
          // The late acknowledge comes well after the register check below. Its fall is made
          // quick as soon as it rises, so the release of isolation does not time out.
          tile_knobs[last].iso_min = 1100;
          tile_knobs[last].iso_max = 1150;
          fork
            begin
              wait (vif.iso_ack[last]);
              tile_knobs[last].iso_min = 1;
              tile_knobs[last].iso_max = 10;
            end
          join_none
        end
        next = layout_now;
        next.epoch = 4'(2 + 2 * kind);
        spread = spread_layout(4'd0, ModeStream, 1'b0, 24, 0);
        next.field[last] = spread.field[last];
        streams[last] = new(ModeStream, 1'b0);
        streams[last].add_patterns(2);
        model.refuse_join[last] = 1'b1;
        send_config(next);
        send_data(next, streams, 20, 5);
        wait_egress_idle(100000);
        wait_cycles(100);
        // a refused join releases the tile, and the late acknowledge holds that release
        model.core[last].phase = PhaseRestore;
        check_registers($sformatf("refused join, kind %0d", kind));
        model.core[last].phase = PhaseIdle;
        require(model.core[last].refused, "the join was not refused");

        // the request stays up until its late acknowledge, then the tile is released
        if (kind == 0) begin
          require(vif.drain_req[last] && !vif.drain_ack[last], "drain request not held after the timeout");
          require(!vif.iso_req[last], "isolation requested after a drain timeout");
          tile_knobs[last].drain_never = 1'b0;
        end else begin
          waited = 0;
          while (!vif.iso_ack[last] && waited < 20000) begin
            require(vif.iso_req[last], "isolation request dropped before its late acknowledge");
            @(posedge vif.clk);
            waited++;
          end
          tile_knobs[last].iso_min = 1;
          tile_knobs[last].iso_max = 10;
        end
        model.refuse_join[last] = 1'b0;
        waited = 0;
        while ((vif.drain_req[last] || vif.iso_req[last] || vif.iso_ack[last]) && waited < 20000) begin
          @(posedge vif.clk);
          waited++;
        end
        expect_restored(last);
        require(vif.scan_en[last] == 1'b0, "scan enable after a refused join");

        // a layout without the core, so the next one joins it again
        layout_now = next;
        layout_now.field[last].mode = ModeOff;
        layout_now.epoch = 4'(3 + 2 * kind);
        send_config(layout_now);
        send_data(layout_now, streams, 4, 2);
        wait_egress_idle();
        apb_write(RegCoreBase + RegAddrW'(last * 'h100) + CoreStatus, 32'h3);
        model.core[last].refused = 1'b0;
        model.core[last].fail = 1'b0;
      end

      // the next test works
      next = layout_now;
      next.epoch = 4'd6;
      spread = spread_layout(4'd0, ModeStream, 1'b0, 24, 0);
      next.field[last] = spread.field[last];
      streams[last] = new(ModeStream, 1'b0);
      streams[last].add_patterns(2);
      send_config(next);
      send_data(next, streams, frames_for(next, num_cores, streams), 5);
      stop_all(4'd7);
      finish_model();
      check_registers();
      expect_captures(last, 1);
      for (int c = 0; c < num_cores; c++) expect_restored(c);
    endtask

    // tile-control reset alone while shift words flow, then a new test
    task test_tile_ctl_reset_mid_test();
      int unsigned waited;
      ready_percent = 90;
      start_link();
      layout_now = spread_layout(4'd1, ModeStream, 1'b0, 16, 0);
      new_streams(layout_now, 4);
      for (int c = 0; c < num_cores; c++) model.core[c].blind = 1'b1;
      send_config(layout_now);
      send_data(layout_now, streams, frames_for(layout_now, num_cores, streams), 4);
      waited = 0;
      while (words_checked < 60 && waited < 20000) begin
        @(posedge vif.clk);
        waited++;
      end
      require(vif.scan_en[0] || vif.drain_req[0], "core 0 not in its test at the reset");
      tile_ctl_reset_pulse(random_range(3, 10));
      for (int c = 0; c < num_cores; c++) begin
        require(!vif.scan_en[c] && !vif.shift[c], $sformatf("core %0d scan enable after the reset", c));
      end
      wait_egress_idle(200000);
      stop_all(4'd2);
      wait_egress_idle();
      wait_cycles(800);
      for (int c = 0; c < num_cores; c++) expect_restored(c);
      resync_cores();

      layout_now = spread_layout(4'd3, ModeStream, 1'b1, 24, 0);
      new_streams(layout_now, 2);
      send_config(layout_now);
      send_data(layout_now, streams, frames_for(layout_now, num_cores, streams), 4);
      stop_all(4'd4);
      finish_model();
      check_registers();
      for (int c = 0; c < num_cores; c++) begin
        expect_captures(c, 2);
        expect_restored(c);
      end
    endtask

    // a wrong verdict tag forced on the beat from node 0 to node 1
    task test_disagree_fault();
      ready_percent = 90;
      start_link();
      layout_now = spread_layout(4'd1, ModeStream, 1'b0, 16, 0);
      new_streams(layout_now, 4);
      send_config(layout_now);
      send_data(layout_now, streams, 20, 4);
      wait_egress_idle();
      wait_cycles(20);
      require(verdict_apply_known, "the apply verdict was never seen at node 1");
      check_registers("before the fault");

      // an active packet that reaches node 1 tagged apply
      fault_verdict_force = 1'b1;
      wait_cycles(4);
      send_data(layout_now, streams, 4, 4);
      wait_egress_idle();
      wait_cycles(4);
      fault_verdict_force = 1'b0;
      wait_cycles(4);
      model.err[ErrDisagree] = 1'b1;
      check_registers();
      send_data(layout_now, streams, frames_for(layout_now, num_cores, streams), 4);
      stop_all(4'd2);
      finish_model();
      check_registers();
    endtask

    // A test on both cores, stopped at the first capture of core 0: returns once scan enable
    // has fallen after the last shift of its first pattern, in the cycle counted as offset 0.
    task start_capture_test(bit [3:0] epoch, output bit reached);
      longint shifts_before;
      int unsigned waited;
      layout_now = spread_layout(epoch, ModeStream, 1'b0, 16, 0);
      new_streams(layout_now, 2);
      shifts_before = tile_shifts[0];
      send_sync();
      send_config(layout_now);
      send_data(layout_now, streams, frames_for(layout_now, num_cores, streams), 4);
      waited = 0;
      while (tile_shifts[0] < shifts_before + ChainLength && waited < 40000) begin
        @(posedge vif.clk);
        waited++;
      end
      while (vif.scan_en[0] && waited < 40000) begin
        @(posedge vif.clk);
        waited++;
      end
      reached = !vif.scan_en[0] && tile_shifts[0] == shifts_before + ChainLength;
    endtask

    // The whole test, checked bit for bit, and both tiles restored. Each tile captures twice,
    // and the model has checked the first capture, whose response the second pattern unloads.
    task clean_capture_test(bit [3:0] epoch, bit [3:0] stop_epoch, string what);
      int unsigned captures[MaxCores];
      int unsigned tile_before[MaxCores];
      for (int c = 0; c < num_cores; c++) begin
        captures[c] = model.core[c].captures_checked;
        tile_before[c] = tile_captures[c];
      end
      layout_now = spread_layout(epoch, ModeStream, 1'b0, 16, 0);
      new_streams(layout_now, 2);
      send_sync();
      send_config(layout_now);
      send_data(layout_now, streams, frames_for(layout_now, num_cores, streams), 4);
      stop_all(stop_epoch);
      wait_egress_idle(100000);
      wait_cycles(600);
      for (int c = 0; c < num_cores; c++) begin
        require(model.core[c].captures_checked >= captures[c] + 1 &&
                tile_captures[c] == tile_before[c] + 2,
                $sformatf("%s: core %0d made %0d captures in the new test and the model checked %0d, 2 and 1 expected",
                          what, c, tile_captures[c] - tile_before[c],
                          model.core[c].captures_checked - captures[c]));
        if (vif.iso_req[c] || vif.iso_ack[c] || vif.drain_req[c] || vif.scan_en[c]) begin
          check_fail($sformatf("%s: core %0d tile not restored after the new test", what, c));
        end
      end
    endtask

    // One reset alone (the bus reset, or the tile-control reset) at every cycle offset from
    // the fall of scan enable before a capture of core 0 to the end of the settle time after
    // its OCC acknowledge, each followed by a new test on both tiles. The span is measured on
    // a capture without a reset, as the cycles to the first shift after it, plus a margin for
    // the phase of the OCC clock.
    task test_capture_reset_sweep(bit tile_ctl);
      bit [3:0] epoch;
      bit reached;
      int unsigned span;
      int unsigned cycles;
      int unsigned met_request;
      int unsigned met_ack;
      int unsigned met_settle;
      int unsigned occ_falls_before;
      string what;
      ready_percent = 100;
      valid_percent = 100;
      measure_pclk();
      start_link();
      epoch = 4'd1;

      // the reference capture window
      start_capture_test(epoch, reached);
      require(reached, "the reference test never reached its first capture");
      cycles = 0;
      while (!vif.occ_ack[0] && cycles < 2000) begin
        @(posedge vif.clk);
        cycles++;
      end
      while (!vif.shift[0] && cycles < 2000) begin
        @(posedge vif.clk);
        cycles++;
      end
      span = cycles + 4;
      $display("capture window of core 0: first shift after the capture %0d cycles after scan enable fell, sweep over offsets 0 to %0d",
               cycles, span);
      stop_all(4'd2);
      wait_egress_idle(100000);
      wait_cycles(600);
      epoch = 4'd3;

      met_request = 0;
      met_ack = 0;
      met_settle = 0;
      for (int offset = 0; offset <= int'(span); offset++) begin
        what = $sformatf("%s reset at offset %0d", tile_ctl ? "tile-control" : "bus", offset);
        start_capture_test(epoch, reached);
        if (!reached) begin
          check_fail($sformatf("%s: the test never reached its first capture", what));
          break;
        end
        wait_cycles(offset);
        #(real'(random_range(100, 2400)) / 1000.0);
        if (vif.occ_req[0] && !vif.occ_ack[0]) met_request++;
        if (vif.occ_ack[0]) met_ack++;
        if (!vif.occ_req[0] && !vif.occ_ack[0] && !vif.scan_en[0]) met_settle++;
        if (tile_ctl) begin
          for (int c = 0; c < num_cores; c++) model.core[c].blind = 1'b1;
          vif.tile_ctl_rst_n = 1'b0;
          wait_cycles(random_range(3, 8));
          #(real'(random_range(100, 2400)) / 1000.0);
          vif.tile_ctl_rst_n = 1'b1;

          // both tests lose the permit and end with an error until a layout turns them off
          wait_cycles(20);
          for (int c = 0; c < num_cores; c++) begin
            model.core[c].fail = 1'b1;
            model.core[c].in_error = 1'b1;
          end
          wait_egress_idle(100000);
          for (int c = 0; c < num_cores; c++) expect_core_status(c, {what, ", the fail flag"});
          stop_all((epoch % 7) + 1);
          epoch = (epoch % 7) + 1;
          wait_egress_idle(100000);
          wait_cycles(800);
        end else begin
          bus_reset_fall();
          wait_cycles(random_range(3, 8));
          bus_reset_release();
          wait_cycles(800);
        end
        resync_cores();
        clean_capture_test((epoch % 7) + 1, ((epoch + 1) % 7) + 1, what);
        epoch = ((epoch + 2) % 7) + 1;
      end
      $display("%0d offsets: the reset met the OCC request waiting %0d times, the OCC acknowledge high %0d times, scan enable low with no capture %0d times",
               span + 1, met_request, met_ack, met_settle);
      require(met_request > 0 && met_ack > 0 && met_settle > 0,
              "the sweep did not meet every phase of the capture handshake");
      finish_model();
      check_registers();
    endtask

    // response backpressure, capture and acknowledge timing across a tile-control reset

    bit stall_on;

    // long stretches with the egress not ready, so the nodes stop taking responses
    task stall_egress();
      stall_on = 1'b1;
      fork
        while (stall_on) begin
          ready_percent = 0;
          wait_cycles(random_range(150, 400));
          ready_percent = 100;
          wait_cycles(random_range(10, 60));
        end
      join_none
    endtask

    task stall_stop();
      stall_on = 1'b0;
      wait_cycles(500);
      ready_percent = 100;
    endtask

    // widest stream and compare fields, every response checked while the egress stalls
    task test_egress_stall_responses();
      ready_percent = 100;
      valid_percent = 100;
      start_link();
      layout_now = widest_layout(4'd1, ModeStream, 0, 0);
      new_streams(layout_now, 3);
      send_config(layout_now);
      wait_tx_idle();
      stall_egress();
      send_data(layout_now, streams, frames_for(layout_now, num_cores, streams), 4);
      wait_egress_idle(400000);
      stall_stop();

      layout_now = widest_layout(4'd2, ModeCompare, 5, 1);
      new_streams(layout_now, 3);
      send_config(layout_now);
      wait_tx_idle();
      stall_egress();
      send_data(layout_now, streams, frames_for(layout_now, num_cores, streams), 4);
      wait_egress_idle(400000);
      stall_stop();

      // one core alone, so the queued beats carry nothing but its field
      for (int c = 0; c < num_cores; c++) begin
        layout_now = empty_layout(4'(3 + c), 1);
        if (c % 2 == 0) begin
          set_field(layout_now, c, ModeStream, 1'b1, 0, 64);
        end else begin
          set_field(layout_now, c, ModeCompare, 1'b1, 0, 240);
        end
        layout_now.frame_words = (c % 2 == 0) ? 2 : 8;
        new_streams(layout_now, 3);
        send_config(layout_now);
        wait_tx_idle();
        stall_egress();
        send_data(layout_now, streams, frames_for(layout_now, num_cores, streams), 4);
        wait_egress_idle(400000);
        stall_stop();
      end

      stop_all(4'(3 + num_cores));
      finish_model();
      check_registers();
      for (int c = 0; c < num_cores; c++) begin
        expect_captures(c, 4);
        expect_restored(c);
      end
    endtask

    // tile-control reset on a clock edge, low for the given number of cycles
    task tile_ctl_reset_on_edge(int unsigned low_cycles);
      @(posedge vif.clk);
      #0.1;
      vif.tile_ctl_rst_n = 1'b0;
      wait_cycles(low_cycles);
      #0.1;
      vif.tile_ctl_rst_n = 1'b1;
    endtask

    // An LBIST run waits on a capture that the OCC does not answer when the tile-control reset
    // comes. The controller must answer the held request with an error right after its reset,
    // so the run ends there and no later capture reaches the tile.
    task test_tile_ctl_reset_lbist_capture();
      lbist_case_t one;
      bit [31:0] status;
      bit busy_seen;
      int unsigned captures;
      int unsigned waited;
      int unsigned irq_delay;
      ready_percent = 100;
      start_link();
      one.seed = 48'h3C5A_91E2_7B04;
      one.patterns = 40;
      one.mask = '1;
      lbist_load(0, one, 64'h0);
      apb_write(core_reg(0, CoreSettle), 32'd15);
      apb_write(RegIrqEn, 32'h0000_0100);
      tile_knobs[0].occ_dead = 1'b1;
      apb_write(core_reg(0, CoreLbistCtrl), 32'h1);

      waited = 0;
      while (!vif.occ_req[0] && waited < 20000) begin
        @(posedge vif.clk);
        waited++;
      end
      require(vif.occ_req[0], "no capture of the LBIST run reached the tile");
      wait_cycles(20);
      require(vif.occ_req[0] && !vif.irq, "capture not held before the reset");
      captures = tile_captures[0];

      tile_ctl_reset_on_edge(6);
      irq_delay = 0;
      while (!vif.irq && irq_delay < 200) begin
        @(posedge vif.clk);
        irq_delay++;
      end
      // A run that went on would need two settles of 15 cycles and 32 shifts before its next
      // capture, so a done within 32 cycles can only come from the held capture.
      if (irq_delay > 32) begin
        check_fail($sformatf("LBIST done seen %0d cycles after the tile-control reset, at most 32",
                             irq_delay));
      end
      tile_knobs[0].occ_dead = 1'b0;
      for (int cycle = 0; cycle < 3000; cycle++) begin
        @(posedge vif.clk);
        if (vif.occ_req[0] || vif.scan_en[0]) begin
          check_fail("scan or capture reached the tile after the run lost its permit");
          break;
        end
      end
      lbist_wait_done(0, status, busy_seen);
      lbist_model_done(0, 1'b0);
      require(!status[StatusLbistPass] && !status[StatusLbistBusy],
              $sformatf("CORE_STATUS(0) %h after the run ended in a capture error", status));
      require(tile_captures[0] == captures, "a capture reached the tile after the reset");
      wait_tile_restored(0);
      apb_write(RegIrqEn, 32'h0);
      apb_write(core_reg(0, CoreSettle), 32'd2);

      // traffic right after, on resynchronized tiles
      resync_cores();
      stream_smoke(4'd1);
      finish_model();
      check_registers();
      for (int c = 0; c < num_cores; c++) expect_captures(c, 2);
    endtask

    // The isolation acknowledges are held high across a tile-control reset taken while the
    // release of isolation waits for them. The wait starts in the first cycle out of reset,
    // because the synchronized acknowledges read high until they refill. Core 0 drops its
    // acknowledge so that the wait lasts exactly the timeout N, core 1 so that it lasts N + 1,
    // and only core 1 may report a restore timeout.
    task test_tile_ctl_reset_ack_timeout();
      localparam int unsigned IsoTimeout = 1024;
      bit [31:0] status;
      int unsigned waited;
      ready_percent = 100;
      start_link();
      layout_now = spread_layout(4'd1, ModeStream, 1'b0, 16, 0);
      new_streams(layout_now, 2);
      send_config(layout_now);
      send_data(layout_now, streams, frames_for(layout_now, num_cores, streams), 8);
      waited = 0;
      while (!(vif.iso_ack[0] && vif.iso_ack[1]) && waited < 20000) begin
        @(posedge vif.clk);
        waited++;
      end
      require(vif.iso_ack[0] && vif.iso_ack[1], "tiles never isolated");
      tile_knobs[0].iso_hold = 1'b1;
      tile_knobs[1].iso_hold = 1'b1;
      stop_all(4'd2);
      finish_model();

      waited = 0;
      while ((vif.iso_req[0] || vif.iso_req[1]) && waited < 20000) begin
        @(posedge vif.clk);
        waited++;
      end
      require(!vif.iso_req[0] && !vif.iso_req[1] && vif.iso_ack[0] && vif.iso_ack[1],
              "isolation release not waiting on the held acknowledges");
      require(waited < 200, "isolation release started long before the reset");

      tile_ctl_reset_on_edge(6);
      // the domain leaves reset on the second edge, its first cycle is the first of the wait
      wait_cycles(2);
      fork
        begin
          wait_cycles(IsoTimeout - 2);
          #0.1;
          tile_knobs[0].iso_hold = 1'b0;
        end
        begin
          wait_cycles(IsoTimeout - 1);
          #0.1;
          tile_knobs[1].iso_hold = 1'b0;
        end
      join
      wait_cycles(40);

      // core 0 waited exactly the timeout and reports nothing
      model.core[1].restore_timeout = 1'b1;
      expect_core_status(0, "a wait of exactly the isolation timeout");
      expect_core_status(1, "a wait one cycle past the isolation timeout");
      for (int c = 0; c < num_cores; c++) wait_tile_restored(c);

      // traffic right after the reset
      resync_cores();
      stream_smoke(4'd3);
      finish_model();
      check_registers();
      for (int c = 0; c < num_cores; c++) expect_captures(c, 2);
    endtask

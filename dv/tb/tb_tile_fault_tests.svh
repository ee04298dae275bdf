    // Core 0's isolation acknowledge drops under the permit in the middle of the shift words
    // of a pattern. Its test ends with an error and the fail flag, with no shift or capture
    // after the drop, the stream goes on, and every bit of the other cores is checked.
    task test_iso_ack_drop_shift();
      int unsigned waited;
      int unsigned length;
      int unsigned captures_before;
      longint shifts_before;
      ready_percent = 85;
      start_link();
      layout_now = spread_layout(4'd1, ModeCompare, 1'b1, 24, 8);
      new_streams(layout_now, 4);
      send_config(layout_now);
      send_data(layout_now, streams, frames_for(layout_now, num_cores, streams), 6);

      // a shift pulse well inside a pattern, so scan enable stays wanted through the drop
      waited = 0;
      while (!(vif.shift[0] && tile_shifts[0] >= ChainLength &&
               tile_shifts[0] % ChainLength >= 8 && tile_shifts[0] % ChainLength <= 20) &&
             waited < 200000) begin
        @(posedge vif.clk);
        waited++;
      end
      require(vif.shift[0], "core 0 never reached the middle of its second pattern");
      model.core[0].blind = 1'b1;
      #(real'(random_range(100, 2400)) / 1000.0);
      length = random_range(4, 12);
      iso_ack_drop[0] = 1'b1;
      wait_cycles(length);
      #(real'(random_range(100, 2400)) / 1000.0);
      iso_ack_drop[0] = 1'b0;
      wait_cycles(20);
      model.core[0].fail = 1'b1;
      model.core[0].in_error = 1'b1;
      captures_before = tile_captures[0];
      shifts_before = tile_shifts[0];

      wait_egress_idle(200000);
      expect_core_status(0, "the fail flag after the drop");
      stop_all(4'd2);
      finish_model();
      check_registers();
      $display("core 0: isolation acknowledge dropped for %0d cycles after %0d shifts", length,
               shifts_before);
      require(tile_captures[0] == captures_before, "core 0 captured after the drop");
      require(tile_shifts[0] == shifts_before, "core 0 shifted after the drop");
      for (int c = 1; c < num_cores; c++) expect_captures(c, 4);
      for (int c = 0; c < num_cores; c++) expect_restored(c);
    endtask

    // The last core's isolation acknowledge rises while its controller is idle and stays
    // high. A join of that core is refused within the isolation timeout, its field passes
    // unchanged, the stream goes on, and the stray acknowledge sets STRAY_ACK. Once the
    // acknowledge has fallen, a new join is granted.
    task test_iso_ack_stuck_join();
      layout_t next;
      layout_t spread;
      int unsigned last;
      bit [RegAddrW-1:0] status_address;
      last = num_cores - 1;
      status_address = RegCoreBase + RegAddrW'(last * 'h100) + CoreStatus;
      ready_percent = 90;
      start_link();
      layout_now = spread_layout(4'd1, ModeStream, 1'b1, 24, 0);
      layout_now.field[last].mode = ModeOff;
      new_streams(layout_now, 2);
      send_config(layout_now);
      send_data(layout_now, streams, 10, 5);
      wait_tx_idle();
      tile_knobs[last].iso_hold = 1'b1;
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
      wait_egress_idle(100000);
      wait_cycles(100);
      model.core[last].stray_ack = 1'b1;
      check_registers("after the stray acknowledge");
      require(model.core[last].refused, "the join was not refused");
      require(!vif.drain_req[last] && !vif.iso_req[last] && !vif.scan_en[last],
              "the refused tile was asked to drain or isolate");

      // the acknowledge falls, and a join after a layout without the core is granted
      tile_knobs[last].iso_hold = 1'b0;
      model.refuse_join[last] = 1'b0;
      layout_now = next;
      layout_now.epoch = 4'd3;
      layout_now.field[last].mode = ModeOff;
      send_config(layout_now);
      send_data(layout_now, streams, 4, 2);
      wait_egress_idle();
      wait_cycles(100);
      apb_write(status_address, StatusSticky | 32'h1);
      next.epoch = 4'd4;
      streams[last] = new(ModeStream, 1'b1);
      streams[last].add_patterns(2);
      send_config(next);
      send_data(next, streams, frames_for(next, num_cores, streams), 5);
      stop_all(4'd5);
      finish_model();
      check_registers();
      expect_captures(last, 1);
      for (int c = 0; c < num_cores; c++) expect_restored(c);
    endtask

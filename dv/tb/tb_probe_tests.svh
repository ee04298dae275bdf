    // random epochs back to back with register traffic, long egress stalls, error packets,
    // extreme layouts and single-domain resets, all checked against the model

    bit probe_stall_on;
    bit probe_regs_on;
    bit probe_regs_running;
    bit probe_tap_on;
    bit probe_tap_running;
    bit probe_launch_ask;
    bit probe_launch_done;
    bit [31:0] probe_launch_packet[$];
    int unsigned probe_max_stall;
    int unsigned probe_reg_checks;
    int unsigned probe_tap_checks;
    int unsigned probe_launches;
    int unsigned probe_stalls;
    int unsigned probe_refused_writes;
    int unsigned probe_injected[8];
    int unsigned probe_resets[4];
    int unsigned probe_extremes[4];
    int unsigned probe_quiet_checks;
    bit [31:0] probe_irq_en;

    localparam int unsigned InjectCrc = 0;
    localparam int unsigned InjectLength = 1;
    localparam int unsigned InjectEpoch = 2;
    localparam int unsigned InjectType = 3;
    localparam int unsigned InjectConfig = 4;
    localparam int unsigned InjectEmpty = 5;
    localparam int unsigned InjectStaleBehind = 6;
    localparam int unsigned InjectWidth = 7;

    bit probe_trace;

    // Scan enable cycles before the first shift of a run and before each capture request of
    // core 0, against the smallest CORE_SETTLE(0) value in force over that stretch. The value
    // a write brings is counted from the start of its access, so the bound is never too high.
    int unsigned probe_settle_value = 2;
    int unsigned probe_settle_short;

    task probe_trace_registers();
      bit [31:0] data[6];
      apb_read(RegErr, data[0]);
      apb_read(RegEpoch, data[1]);
      apb_read(RegStaleCount, data[2]);
      apb_read(RegCrcCount, data[3]);
      apb_read(core_reg(0, CoreStatus), data[4]);
      apb_read(core_reg(num_cores - 1, CoreStatus), data[5]);
      $display("  ERR %h (model %h) EPOCH %h (model %h) STALE_CNT %0d (%0d) CRC_CNT %0d (%0d) CORE_STATUS %h %h",
               data[0], model.err_register(), data[1], model.epoch_register(), data[2],
               model.stale_count, data[3], model.crc_count, data[4], data[5]);
    endtask

    task probe_capture_monitor();
      longint cycle;
      int unsigned last_checked;
      realtime trace_from;
      realtime trace_to;
      int unsigned trace_ns;
      int unsigned low;
      int unsigned high;
      int unsigned low_min;
      int unsigned high_min;
      bit last_request;
      bit last_enable;
      bit shifted;
      low = 0;
      high = 0;
      low_min = probe_settle_value;
      high_min = probe_settle_value;
      last_request = 1'b0;
      last_enable = 1'b0;
      shifted = 1'b0;
      probe_settle_short = 0;
      cycle = 0;
      last_checked = 0;
      trace_from = $value$plusargs("trace_from=%d", trace_ns) ? trace_ns * 1.0 : 0.0;
      trace_to = $value$plusargs("trace_to=%d", trace_ns) ? trace_ns * 1.0 : 0.0;
      forever begin
        @(posedge vif.clk);
        if (probe_trace && words_checked != last_checked && $realtime >= trace_from &&
            $realtime <= trace_to) begin
          $display("%0t: egress %0d checked, next %s", $realtime, words_checked,
                   model.entries.size() > 0 ? model.entries[0].what : "none");
        end
        last_checked = words_checked;
        if (probe_trace && (cycle % 200) == 0 && model.entries.size() > 0) begin
          $display("%0t: egress %0d checked, next expected %s, %0d expected", $realtime,
                   words_checked, model.entries[0].what, model.entries.size());
        end
        if (probe_trace && (cycle % 20000) == 0) begin
          $display("%0t: queue %0d holding %0b expected %0d busy %0b in %0b/%0b out %0b/%0b ready %0d",
                   $realtime, tx_queue.size(), tx_holding, model.entries.size(), rx_busy,
                   vif.in_valid, vif.in_ready, vif.out_valid, vif.out_ready, ready_percent);
          if (cycle == 20000 && !probe_regs_running) probe_trace_registers();
          for (int c = 0; c < num_cores; c++) begin
            $display("  core %0d: scan_en %b shift %b occ %b/%b drain %b/%b iso %b/%b rst %b, words %0d shifts %0d/%0d",
                     c, vif.scan_en[c], vif.shift[c], vif.occ_req[c], vif.occ_ack[c],
                     vif.drain_req[c], vif.drain_ack[c], vif.iso_req[c], vif.iso_ack[c],
                     vif.tile_rst_req[c], model.core[c].words.size(), tile_shifts[c],
                     model.core[c].shifts_done);
          end
        end
        if (vif.scan_en[0] && !last_enable) begin
          high_min = probe_settle_value;
          shifted = 1'b0;
        end
        if (!vif.scan_en[0] && last_enable) low_min = probe_settle_value;
        if (probe_settle_value < low_min) low_min = probe_settle_value;
        if (probe_settle_value < high_min) high_min = probe_settle_value;
        if (vif.occ_req[0] && !last_request) begin
          if (probe_trace) begin
            $display("%0t: core 0 capture request after %0d cycles of scan enable low, settle at least %0d",
                     $realtime, low, low_min);
          end
          // the random start state may show a request before the power-up reset
          if (low < low_min && reset_rise_at > 0) probe_settle_short++;
        end
        if (vif.shift[0] && vif.scan_en[0] && !shifted) begin
          if (probe_trace) begin
            $display("%0t: core 0 first shift after %0d cycles of scan enable high, settle at least %0d",
                     $realtime, high, high_min);
          end
          if (high < high_min && reset_rise_at > 0) probe_settle_short++;
          shifted = 1'b1;
        end
        cycle++;
        last_request = vif.occ_req[0];
        last_enable = vif.scan_en[0];
        low = vif.scan_en[0] ? 0 : low + 1;
        high = vif.scan_en[0] ? high + 1 : 0;
      end
    endtask

    // egress ready in random bursts, with stretches of no ready at all
    task probe_stall_start();
      probe_stall_on = 1'b1;
      fork
        while (probe_stall_on) begin
          ready_percent = random_range(30, 100);
          for (int i = random_range(50, 600); i > 0 && probe_stall_on; i--) @(posedge vif.clk);
          if (probe_stall_on && ($urandom % 2)) begin
            ready_percent = 0;
            probe_stalls++;
            for (int i = random_range(100, probe_max_stall); i > 0 && probe_stall_on; i--) begin
              @(posedge vif.clk);
            end
          end
          if (!probe_stall_on) ready_percent = 90;
        end
      join_none
    endtask

    task probe_stall_stop();
      probe_stall_on = 1'b0;
      ready_percent = 90;
      wait_cycles(2);
      ready_percent = 90;
    endtask

    // APB traffic beside the stream: IRQ_EN, CORE_SETTLE(0), refused LBIST writes, LAUNCH
    task probe_register_traffic();
      bit [31:0] data;
      bit [31:0] value;
      bit error;
      int unsigned core;
      probe_regs_running = 1'b1;
      while (probe_regs_on) begin
        if (probe_launch_ask) begin
          probe_launch();
          continue;
        end
        case ($urandom % 5)
          0: begin
            value = 32'(random_range(0, 255)) & 32'hFF;
            apb_write(RegIrqEn, value);
            probe_irq_en = value;
            apb_expect(RegIrqEn, probe_irq_en, 32'hFFFF_FFFF, "IRQ_EN beside traffic");
          end
          1: begin
            value = 32'(random_range(2, 8));
            // +settle_fixed keeps the draws but writes the reset value, to tell the settle race
            // apart from other causes of a failure
            if ($test$plusargs("settle_fixed")) value = 2;
            if (value < probe_settle_value) probe_settle_value = value;
            apb_write(core_reg(0, CoreSettle), value);
            probe_settle_value = value;
            if (probe_trace) $display("%0t: CORE_SETTLE(0) written %0d, %0d words checked", apb_end_at, value, words_checked);
          if (probe_trace) $display("%0t: words checked %0d", $realtime, words_checked);
            apb_expect(core_reg(0, CoreSettle), value, 32'hF, "CORE_SETTLE(0) beside traffic");
          end
          2: apb_expect(RegId, 32'hC0E5_0100 | num_cores, 32'hFFFF_FFFF, "ID beside traffic");
          3: begin
            // a run register of a core that the stream owns is refused
            // only with the egress caught up, so no layout change is still on its way
            core = $urandom % num_cores;
            apb_read(core_reg(core, CoreStatus), data);
            if (data[10:9] == 2'd1 && model.core_on[core] && !model.pending.valid &&
                model.entries.size() < 8 && !rx_busy) begin
              apb_write(core_reg(core, CoreLbistSeedLo), $urandom, 1'b1);
              model.core[core].write_refused = 1'b1;
              apb_expect(core_reg(core, CoreStatus), 32'h1 << StatusWriteRefused,
                         32'h1 << StatusWriteRefused, "WRITE_REFUSED after a refused run write");
              apb_write(core_reg(core, CoreStatus), 32'h1 << StatusWriteRefused);
              probe_refused_writes++;
            end
          end
          default: apb_expect(RegWidth, (current_width == 8) ? 0 : (current_width == 16) ? 1 : 2,
                              32'h3, "WIDTH beside traffic");
        endcase
        probe_reg_checks++;
        wait_cycles(random_range(0, 40));
      end
      probe_regs_running = 1'b0;
    endtask

    task probe_regs_start();
      probe_regs_on = 1'b1;
      fork
        probe_register_traffic();
      join_none
      wait_cycles(1);
    endtask

    task probe_regs_pause();
      probe_regs_on = 1'b0;
      while (probe_regs_running) @(posedge vif.clk);
    endtask

    // TAP traffic beside the stream, on the settle time of the last core
    task probe_tap_traffic();
      bit [63:0] out;
      bit [5:0] status;
      bit [31:0] rdata;
      bit [31:0] value;
      probe_tap_running = 1'b1;
      while (probe_tap_on) begin
        value = 32'(random_range(2, 9));
        tap_dr(TapAccessBits, tap_request(1'b1, core_reg(num_cores - 1, CoreSettle), value), out);
        tap_result(status, rdata);
        if (status[TapError] || status[TapDropped] || status[TapIgnored]) begin
          check_fail($sformatf("TAP write of CORE_SETTLE beside traffic: status %b", status));
        end
        tap_dr(TapAccessBits, tap_request(1'b0, core_reg(num_cores - 1, CoreSettle), 32'h0), out);
        tap_result(status, rdata);
        if (status[TapError] || status[TapDropped] || status[TapIgnored] || rdata[3:0] != value) begin
          check_fail($sformatf("TAP read of CORE_SETTLE beside traffic: status %b data %h, expected %h",
                               status, rdata, value));
        end
        probe_tap_checks++;
      end
      probe_tap_running = 1'b0;
    endtask

    task probe_tap_start();
      probe_tap_on = 1'b1;
      fork
        probe_tap_traffic();
      join_none
      wait_cycles(1);
    endtask

    task probe_tap_pause();
      probe_tap_on = 1'b0;
      while (probe_tap_running) @(posedge vif.clk);
    endtask

    // The launched CONFIG enters at some packet boundary of the DATA packets in flight. The
    // test keeps every CONFIG out of the stream until the launch is decided, so every such
    // boundary gives the same sets, and the model takes the packet at its next boundary.
    task probe_launch();
      bit [31:0] expected;
      bit [31:0] status;
      int unsigned polls;
      apb_write(RegLaunch, LaunchStart, 1'b0);
      while (model.state != InHeader) @(negedge vif.clk);
      expected = model.launch(probe_launch_packet);
      polls = 0;
      do begin
        apb_read(RegLaunchStatus, status);
        polls++;
      end while (status[0] && polls < 400);
      if (status[0]) check_fail("LAUNCH still outstanding beside traffic");
      else if (status[3:0] != expected[3:0]) begin
        check_fail($sformatf("LAUNCH_STATUS %h beside traffic, model %h", status, expected));
      end
      probe_launches++;
      probe_launch_ask = 1'b0;
      probe_launch_done = 1'b1;
    endtask

    bit probe_all_epochs;

    // stream epochs 1 to 7 in turn, or 0 to 7 with +all_epochs
    function bit [3:0] probe_next_epoch(bit [3:0] epoch);
      if (probe_all_epochs) return 4'((epoch + 4'd1) % 8);
      return (epoch % 7) + 1;
    endfunction

    // layout of one epoch: ordinary, smallest, largest frame or all cores off
    function layout_t probe_layout(bit [3:0] epoch, int unsigned flavor, output int unsigned kind);
      layout_t layout;
      int unsigned offset;
      int unsigned size;
      bit any;
      int unsigned roll;
      roll = $urandom % 100;
      kind = (roll < 12) ? 1 : (roll < 22) ? 2 : (roll < 27 && flavor != 1) ? 3 : 0;
      layout = empty_layout(epoch, 1);
      case (kind)
        1: begin
          // one-word frame, the narrowest fields, one of them inside one byte lane
          if (flavor == 1) begin
            set_field(layout, 0, ModeCompare, $urandom % 2, 8 * random_range(0, 1), 24);
          end else begin
            set_field(layout, 0, ModeStream, $urandom % 2, 8 * random_range(0, 1), 8);
            if (num_cores > 1 && ($urandom % 2)) begin
              set_field(layout, num_cores - 1, ModeStream, $urandom % 2, 16 + random_range(0, 8), 8);
            end
          end
          layout.frame_words = 1;
        end
        2: begin
          // the widest fields, the last one ending at the last bit of a long frame
          layout.frame_words = (($urandom % 3) == 0) ? MaxFrameWords :
                               random_range(8 * num_cores + 16, 8 * num_cores + 96);
          for (int c = 0; c < num_cores; c++) begin
            if (c % 2 == 0 && flavor != 1) size = 64;
            else size = 240;
            if (c == num_cores - 1) offset = 32 * layout.frame_words - size;
            else offset = 8 * random_range(0, 16) + 256 * c;
            set_field(layout, c, (size == 64) ? ModeStream : ModeCompare, $urandom % 2, offset, size);
          end
        end
        3: begin
          layout.frame_words = random_range(1, 4);
        end
        default: begin
          offset = random_range(0, 40);
          any = 1'b0;
          for (int c = 0; c < num_cores; c++) begin
            if (($urandom % 5) == 0 && !(c == num_cores - 1 && !any)) continue;
            any = 1'b1;
            if (flavor != 1 && ($urandom % 2)) begin
              size = 8 * random_range(1, 8);
              set_field(layout, c, ModeStream, $urandom % 2, offset, size);
            end else begin
              size = 24 * random_range(1, 10);
              set_field(layout, c, ModeCompare, $urandom % 2, offset, size);
            end
            offset += size + random_range(0, 24);
          end
          layout.frame_words = (offset + 31) / 32 + random_range(0, 3);
        end
      endcase
      return layout;
    endfunction

    // a DATA packet of the given epoch and length that no core takes
    task probe_filler(bit [3:0] epoch, int unsigned frame_words, int unsigned frames);
      bit [31:0] payload[$];
      bit [31:0] words[$];
      for (int i = 0; i < frame_words * frames; i++) payload.push_back($urandom);
      data_packet(words, epoch, frame_words, payload);
      send_words(words);
    endtask

    // a header of no packet type, then the SYNC that ends the search
    task probe_unknown_type();
      bit [31:0] words[$];
      bit [31:0] header;
      bit [2:0] kind;
      do kind = 3'($urandom); while (kind == TypeConfig || kind == TypeData || kind == 3'd7);
      header = {kind, 29'($urandom)};
      words.push_back(with_check(header));
      words.push_back($urandom);
      send_words(words);
      send_sync();
    endtask

    // WIDTH written while the packet is partly through the ingress: the rest of the packet
    // keeps the old width and the next packet takes the new one
    task probe_split_width(bit [31:0] packet[$]);
      bit [31:0] head[$];
      bit [31:0] tail[$];
      int unsigned cut;
      int unsigned width;
      cut = random_range(1, packet.size() - 1);
      if (probe_trace) $display("%0t: WIDTH written after word %0d of %0d", $realtime, cut, packet.size());
      foreach (packet[i]) begin
        if (i < cut) head.push_back(packet[i]);
        else tail.push_back(packet[i]);
      end
      probe_regs_pause();
      send_words(head);
      wait_tx_idle();
      width = (current_width == 8) ? 32 : (current_width == 16) ? 8 : 16;
      apb_write(RegWidth, (width == 8) ? 0 : (width == 16) ? 1 : 2);
      wait_cycles(random_range(0, 20));
      send_words(tail);
      current_width = width;
      probe_injected[InjectWidth]++;
      probe_regs_start();
    endtask

    // diagnosis log and count of every compare core against the model, then a clear
    task probe_check_diag(string what);
      bit [31:0] data;
      bit [31:0] entry_a;
      bit [31:0] entry_b;
      diag_entry_t entry;
      for (int c = 0; c < num_cores; c++) begin
        apb_read(core_reg(c, CoreDiagCount), data);
        if (data[15:0] != model.core[c].diag_count || data[18:16] != model.core[c].diag_log.size()) begin
          check_fail($sformatf("%s: core %0d DIAG_COUNT %h, model count %0d entries %0d", what, c,
                               data, model.core[c].diag_count, model.core[c].diag_log.size()));
        end
        for (int n = 0; n < model.core[c].diag_log.size(); n++) begin
          apb_read(core_reg(c, CoreDiagEntryA + RegAddrW'(8 * n)), entry_a);
          apb_read(core_reg(c, CoreDiagEntryB + RegAddrW'(8 * n)), entry_b);
          entry = model.core[c].diag_log[n];
          if (entry_a[15:0] != entry.pattern || entry_a[20:16] != entry.shift ||
              entry_b[7:0] != entry.compacted || entry_b[15:8] != entry.mismatch) begin
            check_fail($sformatf("%s: core %0d entry %0d: pattern %0d shift %0d compacted %h mismatch %h, model %0d %0d %h %h",
                                 what, c, n, entry_a[15:0], entry_a[20:16], entry_b[7:0],
                                 entry_b[15:8], entry.pattern, entry.shift, entry.compacted,
                                 entry.mismatch));
          end
        end
        apb_write(core_reg(c, CoreDiagCtrl), 32'h1);
        model.core[c].diag_clear();
      end
    endtask

    // every register, chain and log against the model with the stream quiet
    task probe_quiet_check(string what);
      probe_stall_stop();
      probe_regs_pause();
      wait_egress_idle(400000);
      check_chains_now(what);
      check_loss_registers(what);
      check_registers();
      probe_check_diag(what);
      probe_quiet_checks++;
    endtask

    // one reset of a single domain at a random point of the traffic
    task probe_reset_event(ref bit [3:0] epoch, output int unsigned which);
      bit [31:0] data;
      bit error;
      int unsigned only;
      which = $urandom % 4;
      // +reset_only=N keeps the draw but gives reset kind N every time
      if ($value$plusargs("reset_only=%d", only) && only < 4) which = only;
      probe_resets[which]++;
      $display("%0t: %s reset", $realtime, which == 0 ? "APB" : which == 1 ? "TAP" :
               which == 2 ? "bus" : "tile-control");
      case (which)
        0: begin
          // presetn_i alone, the stream must not notice, and the next transfer is served
          probe_regs_pause();
          #(real'(random_range(100, 7000)) / 1000.0);
          vif.presetn = 1'b0;
          vif.psel <= 1'b0;
          vif.penable <= 1'b0;
          repeat (random_range(1, 6)) @(posedge vif.pclk);
          #(real'(random_range(100, 7000)) / 1000.0);
          vif.presetn = 1'b1;
          apb_access(1'b1, RegIrqEn, 32'h5A, data, error);
          if (error) check_fail("IRQ_EN write in the first cycle after an APB reset refused");
          apb_expect(RegIrqEn, 32'h5A, 32'hFF, "IRQ_EN after an APB reset");
          probe_irq_en = 32'h5A;
          probe_regs_start();
        end
        1: begin
          probe_tap_pause();
          probe_regs_pause();
          irq_enable_now = probe_irq_en;
          tap_trst_pulse($urandom % 2);
          probe_irq_en = irq_enable_now;
          probe_tap_start();
          probe_regs_start();
        end
        2: begin
          probe_regs_pause();
          probe_tap_pause();
          probe_stall_stop();
          bus_reset_pulse(random_range(3, 20));
          apb_after_reset();
          probe_irq_en = '0;
          wait_cycles(600);
          resync_cores();
          for (int c = 0; c < num_cores; c++) streams[c] = null;
          send_sync();
          probe_tap_start();
          probe_regs_start();
          probe_stall_start();
        end
        default: begin
          // every core in a test loses its permit, so its responses are open from here
          probe_stall_stop();
          for (int c = 0; c < num_cores; c++) model.core[c].blind = 1'b1;
          tile_ctl_reset_pulse(random_range(3, 12));
          for (int c = 0; c < num_cores; c++) begin
            if (vif.scan_en[c] || vif.shift[c]) check_fail($sformatf("core %0d scan enable after a tile-control reset", c));
          end
          for (int c = 0; c < num_cores; c++) begin
            model.core[c].in_error = 1'b1;
            model.core[c].fail = 1'b1;
          end
          probe_regs_pause();
          wait_egress_idle(400000);
          epoch = probe_next_epoch(epoch);
          stop_all(epoch);
          wait_egress_idle(400000);
          wait_cycles(800);
          for (int c = 0; c < num_cores; c++) expect_restored(c);
          resync_cores();
          // the log may hold failing cycles the model no longer predicts
          for (int c = 0; c < num_cores; c++) begin
            apb_write(core_reg(c, CoreDiagCtrl), 32'h1);
            model.core[c].diag_clear();
          end
          for (int c = 0; c < num_cores; c++) streams[c] = null;
          probe_regs_start();
          probe_stall_start();
        end
      endcase
    endtask

    // flavor 0: register and TAP traffic, launches and errors. 1: compare and diagnosis
    // under long stalls. 2: the same traffic with single-domain resets.
    task test_probe(int unsigned flavor);
      layout_t next;
      layout_t launched;
      int unsigned epochs;
      int unsigned inject;
      int unsigned kind;
      int unsigned packets;
      int unsigned frames;
      int unsigned count;
      int unsigned roll;
      int unsigned words;
      int unsigned words_max;
      int unsigned per_frame;
      int unsigned bad_length;
      int unsigned packets_before;
      int unsigned frames_before;
      int unsigned applies_before;
      bit [3:0] epoch;
      bit [2:0] launch_epoch;
      bit [3:0] other;
      bit use_launch;
      bit ended;
      bit reset_done;
      int unsigned which;
      bit [31:0] payload[$];
      bit [31:0] packet[$];
      if (!$value$plusargs("epochs=%d", epochs)) epochs = 12;
      if (!$value$plusargs("inject=%d", inject)) inject = 12;
      if (!$value$plusargs("max_stall=%d", probe_max_stall)) probe_max_stall = (flavor == 1) ? 4000 : 1500;
      probe_reg_checks = 0;
      probe_tap_checks = 0;
      probe_launches = 0;
      probe_stalls = 0;
      probe_refused_writes = 0;
      probe_quiet_checks = 0;
      foreach (probe_injected[i]) probe_injected[i] = 0;
      foreach (probe_resets[i]) probe_resets[i] = 0;
      foreach (probe_extremes[i]) probe_extremes[i] = 0;
      if (flavor == 1) for (int c = 0; c < num_cores; c++) tile_knobs[c].xheavy = $urandom % 2;
      probe_all_epochs = $test$plusargs("all_epochs");
      if (!$value$plusargs("words_max=%d", words_max)) words_max = 140;

      // with +slow_tiles the fabric drains and the power controller isolates slowly
      if ($test$plusargs("slow_tiles")) begin
        for (int c = 0; c < num_cores; c++) begin
          tile_knobs[c].drain_max = random_range(12, 600);
          tile_knobs[c].iso_max = random_range(10, 60);
          tile_knobs[c].reset_max = random_range(8, 40);
        end
      end
      probe_trace = $test$plusargs("trace");
      fork
        probe_capture_monitor();
      join_none
      measure_pclk();
      valid_percent = 90;
      start_link();
      tap_done_count = 0;
      tap_leave_reset();
      tap_ir(TapRegAccess);
      epoch = 4'd0;
      launch_epoch = 3'd0;
      layout_now = empty_layout(4'd0, 1);
      layout_now.valid = 1'b0;
      for (int c = 0; c < num_cores; c++) streams[c] = null;
      probe_regs_start();
      if (flavor != 1) probe_tap_start();
      probe_stall_start();

      for (int e = 0; e < epochs; e++) begin
        epoch = probe_next_epoch(epoch);
        valid_percent = random_range(50, 100);
        next = probe_layout(epoch, flavor, kind);
        probe_extremes[kind]++;
        use_launch = (flavor == 0) && kind != 3 && ($urandom % 3 == 0) && model.active.valid;
        if (use_launch) begin
          launch_epoch = (launch_epoch % 7) + 1;
          next.epoch = {1'b1, launch_epoch};
        end
        for (int c = 0; c < num_cores; c++) begin
          if (next.field[c].mode == ModeOff) continue;
          if (streams[c] == null || !model.core_on[c] || layout_now.field[c].mode != next.field[c].mode ||
              layout_now.field[c].reload != next.field[c].reload) begin
            streams[c] = new(next.field[c].mode, next.field[c].reload);
          end
          streams[c].words.delete();
          if (flavor == 1) streams[c].compare_mask_percent = random_range(0, 100);
          per_frame = next.field[c].width / word_bits(next.field[c].mode);
          words = (kind == 2) ? per_frame * random_range(2, 4) :
                  random_range((words_max < 30) ? words_max : 30, words_max);
          streams[c].add_words(words);
        end
        $display("%0t: epoch %0d %h kind %0d frame %0d words%s", $realtime, e, next.epoch, kind,
                 next.frame_words, use_launch ? " launched" : "");

        if ($urandom % 3 == 0) begin
          probe_regs_pause();
          set_width((($urandom % 3) == 0) ? 8 : (($urandom % 2) == 0) ? 16 : 32);
          probe_regs_start();
        end

        // the new layout, by the stream or by a LAUNCH beside DATA of the old one
        if (use_launch) begin
          // The ingress decides the launch against the layouts it has seen, which may trail the
          // words the tester has handed over, so the last layout must have left the egress.
          while (tx_queue.size() > 0 || tx_holding || model.pending.valid ||
                 model.entries.size() > 0 || rx_busy) begin
            @(posedge vif.clk);
          end
          probe_regs_pause();
          stage_layout(next);
          probe_launch_packet.delete();
          config_packet(probe_launch_packet, next, num_cores);
          probe_launch_done = 1'b0;
          probe_launch_ask = 1'b1;
          probe_regs_start();
          while (!probe_launch_done) begin
            if (tx_queue.size() < 40) begin
              probe_filler(layout_now.epoch, layout_now.frame_words, random_range(0, 3));
            end
            wait_cycles(8);
          end
        end else begin
          if (($urandom % 100) < inject) begin
            probe_injected[InjectConfig]++;
            if ($urandom % 2) send_config(next, 1'b1);
            else send_config_broken(next);
          end
          send_config(next);
          if (($urandom % 100) < inject && layout_now.valid) begin
            // a stale packet right behind the new configuration
            probe_injected[InjectStaleBehind]++;
            other = ((epoch + 4'd2) % 7) + 1;
            probe_filler(other, random_range(1, 6), random_range(1, 3));
          end
        end

        // the epoch's DATA packets with error packets between them
        ended = 1'b0;
        reset_done = 1'b0;
        packets = 0;
        frames = (kind == 3) ? 0 : frames_for(next, num_cores, streams);
        if (kind == 3) send_empty_data(next.epoch, next.frame_words);
        while (frames > 0 && !ended) begin
          count = random_range(1, (kind == 2) ? 2 : 8);
          if (count > frames) count = frames;
          roll = $urandom % 100;
          if (packets > 0 && roll < inject) begin
            if (probe_trace) $display("%0t: error packet next, queue %0d", $realtime, tx_queue.size());
            case ($urandom % 5)
              0: begin
                probe_injected[InjectLength]++;
                if (probe_trace) $display("%0t: error packet: length", $realtime);
                // one word off, inside the 1 to 512 words that the header can carry
                bad_length = (next.frame_words > 1 && ($urandom % 2)) ? next.frame_words - 1 :
                             next.frame_words + 1;
                if (bad_length > MaxFrameWords) bad_length = MaxFrameWords - 1;
                probe_filler(next.epoch, bad_length, random_range(1, 2));
              end
              1: begin
                probe_injected[InjectEpoch]++;
                if (probe_trace) $display("%0t: error packet: unknown epoch", $realtime);
                other = ((epoch + 4'd3) % 7) + 1;
                probe_filler(($urandom % 2) ? other : {1'b1, 3'(launch_epoch + 3'd4)},
                             next.frame_words, random_range(1, 2));
              end
              2: begin
                probe_injected[InjectEmpty]++;
                if (probe_trace) $display("%0t: error packet: empty", $realtime);
                send_empty_data(next.epoch, next.frame_words);
              end
              3: begin
                probe_injected[InjectWidth]++;
                if (probe_trace) $display("%0t: error packet: width change between packets", $realtime);
                probe_regs_pause();
                set_width((current_width == 8) ? 32 : (current_width == 16) ? 8 : 16);
                probe_regs_start();
              end
              default: begin
                // the stream's layout is retired at the SYNC, so the epoch ends here
                probe_injected[InjectType]++;
                if (probe_trace) $display("%0t: error packet: unknown type", $realtime);
                probe_unknown_type();
                ended = 1'b1;
              end
            endcase
          end
          if (ended) break;
          // the tester runs ahead of the ingress by a few packets only, so register traffic
          // meets the DATA packets
          while (tx_queue.size() > 96) @(posedge vif.clk);
          payload.delete();
          packet.delete();
          pack_frames(payload, next, num_cores, count, streams);
          roll = $urandom % 100;
          data_packet(packet, next.epoch, next.frame_words, payload,
                      (roll < inject) ? int'($urandom % count) : -1);
          if (roll < inject) probe_injected[InjectCrc]++;
          if (probe_trace) begin
            $display("%0t: DATA %h, %0d frames of %0d words, width %0d, bad crc %0b, queue %0d",
                     $realtime, next.epoch, count, next.frame_words, current_width, roll < inject,
                     tx_queue.size());
          end
          if (($urandom % 100) < inject) probe_split_width(packet);
          else send_words(packet);
          frames -= count;
          packets++;
          if (flavor == 2 && !reset_done && ($urandom % 6) == 0) begin
            wait_cycles(random_range(0, 400));
            probe_reset_event(epoch, which);
            reset_done = 1'b1;
            if (which >= 2) ended = 1'b1;
          end
        end
        for (int c = 0; c < num_cores; c++) begin
          if (streams[c] != null) streams[c].words.delete();
        end
        layout_now = next;
        if (reset_done || ended) begin
          // cores whose test the reset or the loss interrupted start new streams
          for (int c = 0; c < num_cores; c++) begin
            if (!model.core_on[c]) streams[c] = null;
          end
        end
        if (e % 4 == 3) begin
          probe_quiet_check($sformatf("after epoch %0d", e));
          probe_regs_start();
          probe_stall_start();
        end
      end

      probe_stall_stop();
      probe_regs_pause();
      probe_tap_pause();
      wait_egress_idle(400000);
      check_chains_now("before the cores leave");
      epoch = probe_next_epoch(epoch);
      set_width(32);
      stop_all(epoch);
      finish_model();
      check_registers();
      check_loss_registers("end");
      probe_check_diag("end");
      if (probe_trace) begin
        $display("%0t: end: model EPOCH %h ERR %h, %0d applies, synced %0b, stop epoch %h",
                 $realtime, model.epoch_register(), model.err_register(), model.applies,
                 model.synced, epoch);
      end
      for (int c = 0; c < num_cores; c++) begin
        if (!vif.iso_req[c] && !vif.iso_ack[c] && !vif.drain_req[c] && !vif.scan_en[c]) continue;
        $display("%0t: core %0d at the end: scan_en %b drain %b/%b iso %b/%b rst %b/%0d, %0d tile resets",
                 $realtime, c, vif.scan_en[c], vif.drain_req[c], vif.drain_ack[c], vif.iso_req[c],
                 vif.iso_ack[c], vif.tile_rst_req[c], model.core_on[c], tile_resets[c]);
      end
      for (int c = 0; c < num_cores; c++) expect_restored(c);
      $display("%s: %0d epochs, kinds %0d %0d %0d %0d, %0d applies, %0d stalls, %0d register and %0d TAP checks, %0d launches, %0d refused run writes, %0d quiet checks",
               test_name, epochs, probe_extremes[0], probe_extremes[1], probe_extremes[2],
               probe_extremes[3], model.applies, probe_stalls, probe_reg_checks, probe_tap_checks,
               probe_launches, probe_refused_writes, probe_quiet_checks);
      $display("%s: injected crc %0d length %0d epoch %0d type %0d config %0d empty %0d stale-behind %0d width %0d, resets apb %0d tap %0d bus %0d tile-control %0d, %0d stale",
               test_name, probe_injected[0], probe_injected[1], probe_injected[2],
               probe_injected[3], probe_injected[4], probe_injected[5], probe_injected[6],
               probe_injected[7], probe_resets[0], probe_resets[1], probe_resets[2],
               probe_resets[3], model.stale_count);
      require(model.applies >= epochs / 2, "too few layouts applied");
      require(probe_reg_checks > 0, "no register access beside the traffic");
      if (flavor == 0) require(probe_tap_checks > 0, "no TAP access beside the traffic");
      if (flavor == 2) require(probe_resets[0] + probe_resets[1] + probe_resets[2] + probe_resets[3] > 0,
                               "no reset was given");
    endtask

    // CORE_SETTLE of core 0 written again and again while its patterns shift and capture
    task test_probe_settle_race();
      bit [31:0] value;
      bit done;
      int unsigned writes;
      probe_trace = $test$plusargs("trace");
      fork
        probe_capture_monitor();
      join_none
      ready_percent = 90;
      start_link();
      layout_now = spread_layout(4'd1, ModeStream, 1'b0, 32, 0);
      new_streams(layout_now, 12);
      send_config(layout_now);
      send_data(layout_now, streams, frames_for(layout_now, num_cores, streams), 4);
      done = 1'b0;
      writes = 0;
      fork
        begin
          wait_egress_idle(400000);
          done = 1'b1;
        end
        while (!done) begin
          value = 32'(random_range(2, 15));
          if (value < probe_settle_value) probe_settle_value = value;
          apb_write(core_reg(0, CoreSettle), value);
          probe_settle_value = value;
          if (probe_trace) $display("%0t: CORE_SETTLE(0) written %0d", apb_end_at, value);
          if (probe_trace) $display("%0t: words checked %0d", $realtime, words_checked);
          writes++;
          wait_cycles(random_range(0, 60));
        end
      join
      probe_settle_value = 2;
      apb_write(core_reg(0, CoreSettle), 32'd2);
      stop_all(4'd2);
      finish_model();
      check_registers();
      $display("%s: %0d settle writes, %0d settle stretches shorter than every value in force",
               test_name, writes, probe_settle_short);
      if (probe_settle_short > 0) begin
        check_fail($sformatf("%0d scan enable stretches of core 0 shorter than CORE_SETTLE",
                             probe_settle_short));
      end
      for (int c = 0; c < num_cores; c++) expect_captures(c, 10);
    endtask

    // CORE_SETTLE(0) lowered from 15 to 2 while scan enable is already high and counting
    task test_probe_settle_lower();
      bit done;
      int unsigned writes;
      probe_trace = $test$plusargs("trace");
      fork
        probe_capture_monitor();
      join_none
      ready_percent = 90;
      start_link();
      layout_now = spread_layout(4'd1, ModeStream, 1'b0, 32, 0);
      new_streams(layout_now, 8);
      probe_settle_value = 15;
      apb_write(core_reg(0, CoreSettle), 32'd15);
      send_config(layout_now);
      send_data(layout_now, streams, frames_for(layout_now, num_cores, streams), 4);
      done = 1'b0;
      writes = 0;
      fork
        begin
          wait_egress_idle(100000);
          done = 1'b1;
        end
        while (!done) begin
          @(posedge vif.clk);
          if (!vif.occ_req[0]) continue;
          wait_cycles(random_range(0, 40));
          probe_settle_value = 2;
          apb_write(core_reg(0, CoreSettle), 32'd2);
          writes++;
          while (!done && !vif.shift[0]) @(posedge vif.clk);
          apb_write(core_reg(0, CoreSettle), 32'd15);
          probe_settle_value = 15;
        end
      join
      probe_settle_value = 2;
      apb_write(core_reg(0, CoreSettle), 32'd2);
      stop_all(4'd2);
      finish_model();
      check_registers();
      $display("%s: %0d settle writes while scan enable was high", test_name, writes);
      require(writes > 4, "too few writes while scan enable was high");
      for (int c = 0; c < num_cores; c++) expect_captures(c, 6);
    endtask

    // WIDTH written while a DATA packet is partly through the ingress, for every pair of
    // widths and cut points from the header alone to the last word, with and without stalls
    task test_probe_width_split();
      bit [31:0] payload[$];
      bit [31:0] packet[$];
      bit [31:0] head[$];
      bit [31:0] tail[$];
      int unsigned widths[3];
      int unsigned cuts[$];
      int unsigned to;
      int unsigned splits;
      widths = '{8, 16, 32};
      probe_trace = $test$plusargs("trace");
      ready_percent = 80;
      start_link();
      layout_now = spread_layout(4'd1, ModeStream, 1'b1, 32, 8);
      layout_now.field[num_cores-1].mode = ModeCompare;
      layout_now.field[num_cores-1].width = 48;
      layout_now.frame_words = (layout_now.field[num_cores-1].offset + 48 + 31) / 32;
      new_streams(layout_now, 6);
      send_config(layout_now);
      send_data(layout_now, streams, 2, 2);
      splits = 0;
      for (int from = 0; from < 3; from++) begin
        for (int step = 1; step < 3; step++) begin
          to = widths[(from + step) % 3];
          cuts.delete();
          cuts.push_back(1);
          cuts.push_back(2);
          cuts.push_back(layout_now.frame_words + 1);
          cuts.push_back(layout_now.frame_words + 2);
          cuts.push_back(2 * (layout_now.frame_words + 1));
          foreach (cuts[k]) for (int bad = -1; bad < 2; bad++) begin
            if (current_width != widths[from]) set_width(widths[from]);
            payload.delete();
            packet.delete();
            head.delete();
            tail.delete();
            pack_frames(payload, layout_now, num_cores, 2, streams);
            data_packet(packet, layout_now.epoch, layout_now.frame_words, payload, bad);
            foreach (packet[i]) begin
              if (i < cuts[k]) head.push_back(packet[i]);
              else tail.push_back(packet[i]);
            end
            if (k % 2) ready_percent = 0;
            send_words(head);
            wait_tx_idle();
            if (probe_trace) $display("%0t: WIDTH %0d to %0d after word %0d of %0d, bad frame %0d",
                                      $realtime, current_width, to, cuts[k], packet.size(), bad);
            apb_write(RegWidth, (to == 8) ? 0 : (to == 16) ? 1 : 2);
            wait_cycles(random_range(0, 20));
            send_words(tail);
            current_width = to;
            send_data(layout_now, streams, 2, 1);
            wait_cycles(random_range(0, 200));
            ready_percent = 80;
            wait_egress_idle(50000);
            splits++;
          end
        end
      end
      set_width(32);
      stop_all(4'd2);
      finish_model();
      check_registers();
      $display("%s: %0d packets with a width write inside", test_name, splits);
    endtask

    // WIDTH written once the tester has handed over the head of a packet while the egress
    // barely moves, so the words before it still wait inside the block
    task test_probe_width_backlog();
      bit [31:0] payload[$];
      bit [31:0] packet[$];
      bit [31:0] head[$];
      bit [31:0] tail[$];
      int unsigned to;
      int unsigned cut;
      int unsigned rounds;
      if (!$value$plusargs("rounds=%d", rounds)) rounds = 12;
      probe_trace = $test$plusargs("trace");
      ready_percent = 80;
      start_link();
      layout_now = spread_layout(4'd1, ModeStream, 1'b0, 32, 0);
      new_streams(layout_now, 8);
      send_config(layout_now);
      send_data(layout_now, streams, 2, 2);
      wait_egress_idle();
      for (int round = 0; round < rounds; round++) begin
        ready_percent = ((round / 2) % 2) ? 0 : 5;
        send_data(layout_now, streams, random_range(4, 40), random_range(1, 8));
        payload.delete();
        packet.delete();
        head.delete();
        tail.delete();
        pack_frames(payload, layout_now, num_cores, 3, streams);
        data_packet(packet, layout_now.epoch, layout_now.frame_words, payload);
        // every other round cuts the packet right behind its header
        cut = (round % 2) ? 1 : random_range(1, packet.size() - 1);
        foreach (packet[i]) begin
          if (i < cut) head.push_back(packet[i]);
          else tail.push_back(packet[i]);
        end
        send_words(head);
        // let the egress take a few words at a time until the head is in, so the block stays full
        while (tx_queue.size() > 0 || tx_holding) begin
          wait_cycles(100);
          if (ready_percent == 0 && (tx_queue.size() > 0 || tx_holding)) begin
            ready_percent = 100;
            wait_cycles(2);
            ready_percent = 0;
          end
        end
        wait_cycles(2);
        do to = (($urandom % 3) == 0) ? 8 : (($urandom % 2) == 0) ? 16 : 32; while (to == current_width);
        if (probe_trace) begin
          $display("%0t: WIDTH %0d to %0d after word %0d of %0d, %0d egress words still expected",
                   $realtime, current_width, to, cut, packet.size(), model.entries.size());
        end
        apb_write(RegWidth, (to == 8) ? 0 : (to == 16) ? 1 : 2);
        send_words(tail);
        current_width = to;
        send_data(layout_now, streams, 2, 1);
        ready_percent = 80;
        wait_egress_idle(100000);
        if (model.entries.size() > 0) begin
          $display("%0t: round %0d: next expected %s, %0d expected, in_ready %b", $realtime,
                   round, model.entries[0].what, model.entries.size(), vif.in_ready);
          probe_trace_registers();
        end
      end
      set_width(32);
      stop_all(4'd2);
      finish_model();
      check_registers();
    endtask

    // WIDTH written right behind the header of a DATA packet, with the egress stalled so
    // that the packets before it still wait in the block (+from=W +to=W +stall=0|1)
    task test_probe_width_header();
      bit [31:0] payload[$];
      bit [31:0] packet[$];
      bit [31:0] head[$];
      bit [31:0] tail[$];
      int unsigned from;
      int unsigned to;
      int unsigned stall;
      if (!$value$plusargs("from=%d", from)) from = 32;
      if (!$value$plusargs("to=%d", to)) to = 8;
      if (!$value$plusargs("stall=%d", stall)) stall = 1;
      ready_percent = 80;
      start_link();
      layout_now = spread_layout(4'd1, ModeStream, 1'b0, 32, 0);
      new_streams(layout_now, 4);
      send_config(layout_now);
      send_data(layout_now, streams, 2, 2);
      if (from != 32) set_width(from);
      wait_egress_idle();

      // a few packets that stay inside the block while the egress is stalled
      if (stall != 0) ready_percent = 0;
      send_data(layout_now, streams, (stall != 0) ? 30 : 8, 2);
      pack_frames(payload, layout_now, num_cores, 2, streams);
      data_packet(packet, layout_now.epoch, layout_now.frame_words, payload);
      foreach (packet[i]) begin
        if (i < 1) head.push_back(packet[i]);
        else tail.push_back(packet[i]);
      end
      send_words(head);

      // the egress takes two words at a time until the header is in, so the block stays full
      while (tx_queue.size() > 0 || tx_holding) begin
        wait_cycles(100);
        if (stall != 0 && (tx_queue.size() > 0 || tx_holding)) begin
          ready_percent = 100;
          wait_cycles(2);
          ready_percent = 0;
        end
      end
      wait_cycles(2);
      $display("%0t: WIDTH %0d to %0d after the header, %0d egress words still expected",
               $realtime, current_width, to, model.entries.size());
      apb_write(RegWidth, (to == 8) ? 0 : (to == 16) ? 1 : 2);
      send_words(tail);
      current_width = to;
      send_data(layout_now, streams, 4, 2);
      ready_percent = 80;
      wait_egress_idle(20000);
      set_width(32);
      stop_all(4'd2);
      finish_model();
      check_registers();
    endtask

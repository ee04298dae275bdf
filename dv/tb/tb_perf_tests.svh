    // marks carried by the tester's transfers, seen at the ingress port
    localparam bit [7:0] MarkPayload = 8'h01;
    localparam bit [7:0] MarkCrc = 8'h04;
    localparam bit [7:0] MarkWindowStart = 8'h08;
    localparam bit [7:0] MarkWindowEnd = 8'h10;
    localparam bit [7:0] MarkOldEnd = 8'h20;
    localparam bit [7:0] MarkNewStart = 8'h40;

    // marks that belong to one lane transfer of a word only
    localparam bit [7:0] MarkFirstOnly = MarkWindowStart | MarkNewStart;
    localparam bit [7:0] MarkLastOnly = MarkWindowEnd | MarkOldEnd;

    localparam int unsigned CaptureAllowance = 16;
    localparam int unsigned GapLimit = 32;

    // one entry per clk_i cycle: egress transfer, in_valid, in_ready, mark
    bit [10:0] port_trace[$];
    bit port_recording = 1'b0;
    bit port_sampler_running = 1'b0;
    int unsigned marked_transfers = 0;

    // cores that no layout names, watched every cycle
    bit [MaxCores-1:0] excluded_cores = '0;
    int unsigned excluded_events = 0;
    int unsigned iso_drops_in_scan = 0;

    task sample_ports();
      bit [MaxCores-1:0] iso_before;
      bit [MaxCores-1:0] scan_before;
      int unsigned reset_cycles;
      iso_before = '0;
      scan_before = '0;
      reset_cycles = 0;
      forever begin
        @(posedge vif.clk);
        if (port_recording) begin
          port_trace.push_back({vif.out_valid && vif.out_ready, vif.in_valid, vif.in_ready,
                                vif.in_mark});
        end

        // values from before the first reset are not judged
        if (!vif.tile_ctl_rst_n && reset_cycles < 3) reset_cycles++;
        if (reset_cycles < 3 || !vif.tile_ctl_rst_n) begin
          iso_before = '0;
          scan_before = '0;
          continue;
        end
        for (int c = 0; c < num_cores; c++) begin
          if (excluded_cores[c] && (vif.scan_en[c] || vif.shift[c] || vif.occ_req[c] ||
                                    vif.drain_req[c] || vif.iso_req[c])) begin
            if (excluded_events == 0) begin
              check_fail($sformatf("excluded tile %0d sees scan_en %0b shift %0b occ_req %0b drain_req %0b iso_req %0b",
                                   c, vif.scan_en[c], vif.shift[c], vif.occ_req[c],
                                   vif.drain_req[c], vif.iso_req[c]));
            end
            excluded_events++;
          end
          if (iso_before[c] && !vif.iso_req[c] && (scan_before[c] || vif.scan_en[c])) begin
            check_fail($sformatf("tile %0d isolation request fell with scan enable high", c));
            iso_drops_in_scan++;
          end
        end
        iso_before = vif.iso_req;
        scan_before = vif.scan_en;
      end
    endtask

    function void start_sampler();
      if (port_sampler_running) return;
      port_sampler_running = 1'b1;
      fork
        sample_ports();
      join_none
    endfunction

    task record_ports();
      wait_egress_idle();
      port_trace.delete();
      marked_transfers = 0;
      port_recording = 1'b1;
    endtask

    task stop_recording();
      wait_egress_idle();
      wait_cycles(4);
      port_recording = 1'b0;
    endtask

    // words cut into lane transfers, each with its mark
    function void send_marked(bit [31:0] words[$], bit [7:0] marks[$]);
      transfer_t transfer;
      int unsigned parts;
      bit [31:0] lane_mask;
      parts = 32 / current_width;
      lane_mask = (current_width == 32) ? 32'hFFFF_FFFF : ((32'd1 << current_width) - 1);
      foreach (words[i]) begin
        for (int part = 0; part < parts; part++) begin
          transfer.width = current_width;
          transfer.lanes = ((words[i] >> (part * current_width)) & lane_mask) |
                           ($urandom & ~lane_mask);
          transfer.mark = marks[i] & ~(MarkFirstOnly | MarkLastOnly);
          if (part == 0) transfer.mark |= marks[i] & MarkFirstOnly;
          if (part == parts - 1) transfer.mark |= marks[i] & MarkLastOnly;
          tx_queue.push_back(transfer);
          marked_transfers++;
        end
      end
    endfunction

    // one DATA packet with marks on its header, payload and CRC words
    function void send_marked_data(layout_t layout, int unsigned frames,
                                   bit [7:0] first_mark, bit [7:0] last_mark);
      bit [31:0] payload[$];
      bit [31:0] words[$];
      bit [7:0] marks[$];
      pack_frames(payload, layout, num_cores, frames, streams);
      data_packet(words, layout.epoch, layout.frame_words, payload);
      marks.push_back(first_mark & MarkWindowStart);
      for (int f = 0; f < frames; f++) begin
        for (int w = 0; w < layout.frame_words; w++) begin
          marks.push_back(MarkPayload);
          if (f == 0 && w == 0) marks[marks.size()-1] |= first_mark & MarkNewStart;
          if (f == frames - 1 && w == layout.frame_words - 1) begin
            marks[marks.size()-1] |= last_mark & MarkOldEnd;
          end
        end
        marks.push_back(MarkCrc);
      end
      marks[marks.size()-1] |= last_mark & MarkWindowEnd;
      send_marked(words, marks);
    endfunction

    task send_marked_config(layout_t layout);
      bit [31:0] words[$];
      bit [7:0] marks[$];
      config_packet(words, layout, num_cores);
      foreach (words[i]) marks.push_back(8'h00);
      send_marked(words, marks);
    endtask

    function bit traced_transfer(int unsigned index);
      return port_trace[index][9] && port_trace[index][8];
    endfunction

    function int find_mark(bit [7:0] mark, int unsigned from);
      for (int unsigned i = from; i < port_trace.size(); i++) begin
        if (traced_transfer(i) && (port_trace[i][7:0] & mark) != 0) return i;
      end
      return -1;
    endfunction

    // every queued transfer must have been seen, or the trace cannot be trusted
    function bit trace_complete();
      int unsigned seen;
      seen = 0;
      foreach (port_trace[i]) if (traced_transfer(i)) seen++;
      if (seen != marked_transfers) begin
        check_fail($sformatf("port trace holds %0d ingress transfers, %0d were sent", seen,
                             marked_transfers));
        return 1'b0;
      end
      return 1'b1;
    endfunction

    // the intended 16-tile compare layout: 168-bit fields back to back, 84-word frames
    function layout_t intended_layout(bit [3:0] epoch, bit reload);
      layout_t layout;
      layout = spread_layout(epoch, ModeCompare, reload, 168, 0);
      return layout;
    endfunction

    task wait_permits(layout_t layout, int unsigned limit = 5000);
      int unsigned waited;
      bit ready;
      waited = 0;
      do begin
        ready = 1'b1;
        for (int c = 0; c < num_cores; c++) begin
          if (layout.field[c].mode != ModeOff && !vif.iso_ack[c]) ready = 1'b0;
        end
        if (!ready) wait_cycles(1);
        waited++;
      end while (!ready && waited < limit);
      require(ready, "tiles of the layout were not isolated in time");
      wait_cycles(20);
    endtask

    // payload share at the ingress over a compare run with every tile active
    task test_payload_share(bit reload);
      int unsigned patterns;
      int unsigned per_packet;
      int unsigned frames;
      int unsigned sent;
      int unsigned count;
      int first;
      int last;
      int unsigned per_frame;
      int unsigned length;
      int unsigned bin_count;
      int unsigned cycles;
      int unsigned payload;
      int unsigned stalls;
      int unsigned excluded;
      int unsigned gaps;
      int unsigned frames_seen;
      int unsigned worst;
      int unsigned bin;
      int unsigned stall_bin[];
      real share;

      if (!$value$plusargs("patterns=%d", patterns)) patterns = 200;
      ready_percent = 100;
      valid_percent = 100;
      start_sampler();
      start_link();
      layout_now = intended_layout(4'd1, reload);
      new_streams(layout_now, patterns + 1);
      frames = frames_for(layout_now, num_cores, streams);
      send_config(layout_now);
      wait_tx_idle();
      wait_permits(layout_now);

      // the whole set queued at once, so the tester has a word valid in every cycle
      record_ports();
      per_packet = 255;
      sent = 0;
      while (sent < frames) begin
        count = (frames - sent > per_packet) ? per_packet : frames - sent;
        send_marked_data(layout_now, count, (sent == 0) ? MarkWindowStart : 8'h00,
                         (sent + count == frames) ? MarkWindowEnd : 8'h00);
        sent += count;
      end
      stop_recording();
      if (!trace_complete()) return;

      first = find_mark(MarkWindowStart, 0);
      last = find_mark(MarkWindowEnd, (first < 0) ? 0 : first);
      if (first < 0 || last < 0) begin
        check_fail("payload window marks not seen at the ingress");
        return;
      end

      // stall cycles binned by the pattern of the frame in flight
      per_frame = layout_now.field[0].width / word_bits(ModeCompare);
      length = pattern_words(ModeCompare, reload);
      bin_count = (frames * per_frame + length - 1) / length + 1;
      stall_bin = new[bin_count];
      foreach (stall_bin[i]) stall_bin[i] = 0;
      cycles = last - first + 1;
      payload = 0;
      stalls = 0;
      gaps = 0;
      frames_seen = 0;
      for (int i = first; i <= last; i++) begin
        if (!port_trace[i][9]) gaps++;
        if (traced_transfer(i) && port_trace[i][0]) payload++;
        if (port_trace[i][9] && !port_trace[i][8]) begin
          stalls++;
          bin = (frames_seen * per_frame) / length;
          if (bin >= bin_count) bin = bin_count - 1;
          stall_bin[bin]++;
        end
        if (traced_transfer(i) && port_trace[i][2]) frames_seen++;
      end
      excluded = 0;
      worst = 0;
      foreach (stall_bin[i]) begin
        excluded += (stall_bin[i] > CaptureAllowance) ? CaptureAllowance : stall_bin[i];
        if (stall_bin[i] > worst) worst = stall_bin[i];
      end
      share = 100.0 * real'(payload) / real'(cycles - excluded);
      $display("%s: %0d patterns, mask reload %0b, %0d frames of %0d words", test_name, patterns,
               reload, frames, layout_now.frame_words);
      $display("%s: %0d ingress cycles, %0d payload cycles, %0d stall cycles (at most %0d in one pattern), %0d excluded",
               test_name, cycles, payload, stalls, worst, excluded);
      $display("%s: payload share %0.3f %% (target at least 97 %%)", test_name, share);
      if (gaps != 0) check_fail($sformatf("the tester left %0d idle cycles in the window", gaps));
      if (frames_seen != frames) check_fail($sformatf("%0d frames seen, %0d sent", frames_seen, frames));
      if (100 * longint'(payload) < 97 * (longint'(cycles) - longint'(excluded))) begin
        check_fail($sformatf("payload share %0.3f %% below 97 %%", share));
      end

      stop_all(4'd2);
      finish_model();
      check_registers();
      for (int c = 0; c < num_cores; c++) expect_captures(c, patterns);
    endtask

    // layouts for the reconfiguration gap, dense, with the absent cores left out
    function layout_t gap_layout(bit [3:0] epoch, bit [MaxCores-1:0] absent);
      layout_t layout;
      int unsigned offset;
      int unsigned size;
      layout = empty_layout(epoch, 1);
      offset = 3;
      for (int c = 0; c < num_cores; c++) begin
        size = (c % 2 == 0) ? 16 : 24;
        if (absent[c]) continue;
        set_field(layout, c, (c % 2 == 0) ? ModeStream : ModeCompare, 1'b1, offset, size);
        offset += size + ((c % 4 == 1) ? 5 : 0);
      end
      layout.frame_words = (offset + 31) / 32;
      return layout;
    endfunction

    function bit [3:0] next_epoch(bit [3:0] epoch);
      return (epoch % 7) + 1;
    endfunction

    // a layout runs, the next CONFIG goes ahead of its last packet, and the next layout follows
    task gap_step(ref layout_t layout, input layout_t next, input int joining);
      int unsigned frames;
      frames = (200 * current_width / 32 + layout.frame_words) / (layout.frame_words + 1) + 1;
      send_marked_data(layout, 3, MarkNewStart, 8'h00);
      send_marked_config(next);
      send_marked_data(layout, frames, 8'h00, MarkOldEnd);
      if (joining >= 0) streams[joining] = new(next.field[joining].mode, 1'b1);
      layout = next;
    endtask

    task test_reconfig_gap();
      bit [MaxCores-1:0] absent;
      bit [3:0] epoch;
      int unsigned widths[3];
      int gap_cycles[$];
      bit gap_join[$];
      int unsigned gap_node[$];
      int unsigned gap_width[$];
      int old_end;
      int new_start;
      int unsigned leaving;
      int unsigned max_join;
      int unsigned max_leave;
      int unsigned over;
      ready_percent = 100;
      valid_percent = 100;
      widths[0] = 8;
      widths[1] = 16;
      widths[2] = 32;
      start_sampler();
      start_link();
      epoch = 4'd1;
      absent = '0;
      absent[0] = 1'b1;
      absent[1] = 1'b1;
      layout_now = gap_layout(epoch, absent);
      for (int c = 0; c < num_cores; c++) begin
        streams[c] = new((c % 2 == 0) ? ModeStream : ModeCompare, 1'b1);
      end
      send_config(layout_now);
      send_data(layout_now, streams, 4, 4);
      over = 0;
      foreach (widths[w]) begin
        set_width(widths[w]);
        record_ports();

        // node c joins, then node c + 2 leaves, so a core rejoins four changes after it left
        for (int c = 0; c < num_cores; c++) begin
          absent[c] = 1'b0;
          epoch = next_epoch(epoch);
          gap_step(layout_now, gap_layout(epoch, absent), c);
          gap_join.push_back(1'b1);
          gap_node.push_back(c);
          gap_width.push_back(widths[w]);
          leaving = (c + 2) % num_cores;
          absent[leaving] = 1'b1;
          epoch = next_epoch(epoch);
          gap_step(layout_now, gap_layout(epoch, absent), -1);
          gap_join.push_back(1'b0);
          gap_node.push_back(leaving);
          gap_width.push_back(widths[w]);
        end
        send_marked_data(layout_now, 3, MarkNewStart, 8'h00);
        stop_recording();
        if (!trace_complete()) return;

        // pair each old-layout end with the next new-layout start
        old_end = find_mark(MarkOldEnd, 0);
        while (old_end >= 0) begin
          new_start = find_mark(MarkNewStart, old_end);
          if (new_start < 0) begin
            check_fail("a new layout's first payload word was never seen");
            break;
          end
          gap_cycles.push_back(new_start - old_end);
          old_end = find_mark(MarkOldEnd, new_start);
        end
      end

      if (gap_cycles.size() != gap_join.size()) begin
        check_fail($sformatf("%0d layout changes measured, %0d made", gap_cycles.size(),
                             gap_join.size()));
      end
      foreach (widths[w]) begin
        max_join = 0;
        max_leave = 0;
        foreach (gap_cycles[i]) begin
          if (i >= gap_join.size() || gap_width[i] != widths[w]) continue;
          if (gap_join[i] && gap_cycles[i] > max_join) max_join = gap_cycles[i];
          if (!gap_join[i] && gap_cycles[i] > max_leave) max_leave = gap_cycles[i];
          if (gap_cycles[i] > GapLimit) begin
            if (over < 8) begin
              $display("%s: width %0d node %0d %s: gap %0d cycles", test_name, widths[w],
                       gap_node[i], gap_join[i] ? "joins" : "leaves", gap_cycles[i]);
            end
            over++;
          end
        end
        $display("%s: width %0d, largest gap %0d cycles with a core joining, %0d with a core leaving (limit %0d)",
                 test_name, widths[w], max_join, max_leave, GapLimit);
      end
      if (over > 0) check_fail($sformatf("%0d layout changes over %0d cycles", over, GapLimit));

      set_width(32);
      stop_all(next_epoch(epoch));
      finish_model();
      check_registers();
      $display("%s: %0d layout changes, %0d egress words checked, %0d errors", test_name,
               gap_cycles.size(), words_checked, error_count);
      require(model.joins >= 3 * num_cores, $sformatf("%0d joins", model.joins));
      for (int c = 0; c < num_cores; c++) expect_restored(c);
    endtask

    // widest legal fields of each mode at several offsets, one word per cycle in steady state
    function layout_t widest_layout(bit [3:0] epoch, mode_e mode, int unsigned base,
                                    int unsigned gap);
      layout_t layout;
      int unsigned offset;
      int unsigned size;
      size = (mode == ModeCompare) ? 240 : 64;
      layout = empty_layout(epoch, 1);
      offset = base;
      for (int c = 0; c < num_cores; c++) begin
        set_field(layout, c, mode, 1'b1, offset, size);
        offset += size + gap;
      end
      layout.frame_words = (offset + 31) / 32;
      return layout;
    endfunction

    task test_full_rate_widest();
      layout_t layouts[6];
      int unsigned frames[6];
      int unsigned taken[$];
      int unsigned sent[$];
      int unsigned header;
      int unsigned steady;
      int unsigned lost_in;
      int unsigned lost_out;
      int unsigned latency_min;
      int unsigned latency_max;
      int unsigned total_words;
      int unsigned total_lost;
      ready_percent = 100;
      valid_percent = 100;
      layouts[0] = widest_layout(4'd1, ModeStream, 0, 0);
      layouts[1] = widest_layout(4'd2, ModeStream, 5, 3);
      layouts[2] = widest_layout(4'd3, ModeStream, 29, 13);
      layouts[3] = widest_layout(4'd4, ModeCompare, 0, 0);
      layouts[4] = widest_layout(4'd5, ModeCompare, 7, 1);
      layouts[5] = widest_layout(4'd6, ModeCompare, 31, 17);
      foreach (frames[i]) frames[i] = (i < 3) ? 24 : 14;
      start_sampler();
      start_link();
      new_streams(layouts[0], 1);
      send_config(layouts[0]);
      wait_tx_idle();
      wait_permits(layouts[0]);
      total_words = 0;
      total_lost = 0;
      foreach (layouts[i]) begin
        if (i == 3) begin
          for (int c = 0; c < num_cores; c++) streams[c] = new(ModeCompare, 1'b1);
        end
        for (int c = 0; c < num_cores; c++) streams[c].add_patterns(3);
        record_ports();
        if (i > 0) send_marked_config(layouts[i]);
        send_marked_data(layouts[i], frames[i], MarkWindowStart, MarkWindowEnd);
        stop_recording();
        if (!trace_complete()) return;
        for (int c = 0; c < num_cores; c++) streams[c].words.delete();

        // every word leaves the egress, so ingress word n is egress word n
        taken.delete();
        sent.delete();
        header = 0;
        foreach (port_trace[t]) begin
          if (traced_transfer(t)) begin
            if ((port_trace[t][7:0] & MarkWindowStart) != 0) header = taken.size();
            taken.push_back(t);
          end
          if (port_trace[t][10]) sent.push_back(t);
        end
        if (sent.size() != taken.size() || taken.size() < header + 400) begin
          check_fail($sformatf("layout %0d: %0d words in, %0d out, header at %0d", i, taken.size(),
                               sent.size(), header));
          continue;
        end

        // steady state: from 200 words after the header to the packet's last word
        steady = taken.size() - 1 - (header + 200);
        lost_in = 0;
        lost_out = 0;
        latency_min = sent[header+200] - taken[header+200];
        latency_max = latency_min;
        for (int unsigned n = header + 200; n + 1 < taken.size(); n++) begin
          lost_in += taken[n+1] - taken[n] - 1;
          lost_out += sent[n+1] - sent[n] - 1;
          if (sent[n] - taken[n] < latency_min) latency_min = sent[n] - taken[n];
          if (sent[n] - taken[n] > latency_max) latency_max = sent[n] - taken[n];
        end
        total_words += steady;
        total_lost += lost_in + lost_out;
        $display("%s: %s fields of %0d bits at offset %0d, frame %0d words: %0d steady words, %0d ingress and %0d egress cycles lost, latency %0d to %0d cycles (header %0d)",
                 test_name, layouts[i].field[0].mode.name(), layouts[i].field[0].width,
                 layouts[i].field[0].offset, layouts[i].frame_words, steady, lost_in, lost_out,
                 latency_min, latency_max, sent[header] - taken[header]);
        if (lost_in != 0 || lost_out != 0) begin
          check_fail($sformatf("layout %0d below one word per cycle (%0d ingress, %0d egress cycles lost)",
                               i, lost_in, lost_out));
        end
      end
      $display("%s: %0d steady words in all, %0d cycles lost", test_name, total_words, total_lost);
      stop_all(4'd7);
      finish_model();
      check_registers();
      for (int c = 0; c < num_cores; c++) expect_captures(c, 4);
    endtask

    // the test ends with every core off and a DATA packet of no frames
    task test_end_empty_data();
      int unsigned resets_before[MaxCores];
      int unsigned waited;
      bit restored;
      ready_percent = 80;
      start_sampler();
      start_link();
      layout_now = spread_layout(4'd1, ModeStream, 1'b1, 32, 0);
      for (int c = 1; c < num_cores; c += 2) begin
        layout_now.field[c].mode = ModeCompare;
        layout_now.field[c].width = 48;
      end
      for (int c = 1; c < num_cores; c++) begin
        layout_now.field[c].offset = layout_now.field[c-1].offset + layout_now.field[c-1].width;
      end
      layout_now.frame_words = (layout_now.field[num_cores-1].offset +
                                layout_now.field[num_cores-1].width + 31) / 32;
      new_streams(layout_now, 2);
      send_config(layout_now);
      send_data(layout_now, streams, frames_for(layout_now, num_cores, streams), 6);
      wait_egress_idle();
      for (int c = 0; c < num_cores; c++) resets_before[c] = tile_resets[c];

      // CONFIG with no record, then a DATA header with a frame count of zero
      send_config(empty_layout(4'd2, 3));
      send_empty_data(4'd2, 3);
      wait_egress_idle();
      waited = 0;
      do begin
        restored = 1'b1;
        for (int c = 0; c < num_cores; c++) begin
          if (vif.iso_req[c] || vif.iso_ack[c] || vif.drain_req[c] || vif.scan_en[c] ||
              tile_resets[c] == resets_before[c]) begin
            restored = 1'b0;
          end
        end
        wait_cycles(1);
        waited++;
      end while (!restored && waited < 5000);
      $display("%s: tiles restored %0d cycles after the empty DATA packet left the egress",
               test_name, waited);
      for (int c = 0; c < num_cores; c++) begin
        expect_restored(c);
        require(tile_resets[c] == resets_before[c] + 1,
                $sformatf("tile %0d: %0d tile resets after the test, one expected", c,
                          tile_resets[c] - resets_before[c]));
      end
      finish_model();
      check_registers();
      require(model.active.valid && model.active.epoch == 4'd2 && !model.pending.valid,
              "the empty DATA packet did not apply the empty layout");
      for (int c = 0; c < num_cores; c++) expect_captures(c, 2);
    endtask

    // width changes while two excluded tiles keep running their own traffic
    task test_width_change_excluded();
      layout_t next;
      longint shifts_before[MaxCores];
      int unsigned isolations_before[MaxCores];
      ready_percent = 85;
      valid_percent = 90;
      excluded_cores = '0;
      excluded_cores[3] = 1'b1;
      excluded_cores[num_cores-4] = 1'b1;
      start_sampler();
      start_link();
      for (int c = 0; c < num_cores; c++) begin
        shifts_before[c] = tile_shifts[c];
        isolations_before[c] = tile_isolations[c];
      end
      layout_now = spread_layout(4'd1, ModeStream, 1'b1, 24, 5);
      for (int c = 1; c < num_cores; c += 3) begin
        layout_now.field[c].mode = ModeCompare;
      end
      for (int c = 0; c < num_cores; c++) begin
        if (excluded_cores[c]) layout_now.field[c].mode = ModeOff;
      end
      new_streams(layout_now, 3);
      send_config(layout_now);
      send_data(layout_now, streams, 20, 5);
      set_width(8);
      send_data(layout_now, streams, 20, 4);
      set_width(16);
      send_data(layout_now, streams, 20, 3);

      // a layout change at 16 bits, the excluded tiles stay out
      next = layout_now;
      next.epoch = 4'd2;
      next.field[num_cores-1].mode = ModeOff;
      send_config(next);
      send_data(next, streams, 20, 5);
      layout_now = next;
      set_width(32);
      send_data(layout_now, streams, frames_for(layout_now, num_cores, streams), 6);
      set_width(8);
      stop_all(4'd3);
      finish_model();
      check_registers();
      for (int c = 0; c < num_cores; c++) begin
        if (!excluded_cores[c]) begin
          expect_captures(c, 2);
          continue;
        end
        require(tile_shifts[c] == shifts_before[c] && tile_isolations[c] == isolations_before[c],
                $sformatf("excluded tile %0d shifted or was isolated", c));
      end
      $display("%s: excluded tiles saw %0d scan or handshake events, %0d isolation drops with scan enable high",
               test_name, excluded_events, iso_drops_in_scan);
    endtask

    // stale DATA packets right behind and right ahead of new CONFIG packets, 16 tiles
    task test_stale_config_16();
      layout_t old_layout;
      layout_t next;
      bit [31:0] words[$];
      bit [31:0] payload[$];
      int unsigned stale_sent;
      ready_percent = 90;
      stale_sent = 0;
      start_link();
      layout_now = spread_layout(4'd1, ModeCompare, 1'b1, 48, 0);
      new_streams(layout_now, 3);
      send_config(layout_now);
      send_data(layout_now, streams, 12, 4);

      // CONFIG E2, a packet of an epoch no set holds, then DATA E2
      next = spread_layout(4'd2, ModeCompare, 1'b1, 48, 8);
      send_config(next);
      payload.delete();
      words.delete();
      for (int i = 0; i < 3 * next.frame_words; i++) payload.push_back($urandom);
      data_packet(words, 4'd6, next.frame_words, payload);
      send_words(words);
      stale_sent++;
      send_data(next, streams, 12, 4);
      old_layout = layout_now;
      layout_now = next;

      // old-epoch DATA right ahead of CONFIG E3 and right behind it
      next = spread_layout(4'd3, ModeCompare, 1'b1, 24, 0);
      payload.delete();
      words.delete();
      for (int i = 0; i < 2 * old_layout.frame_words; i++) payload.push_back($urandom);
      data_packet(words, old_layout.epoch, old_layout.frame_words, payload);
      send_words(words);
      stale_sent++;
      send_config(next);
      words.delete();
      data_packet(words, old_layout.epoch, old_layout.frame_words, payload);
      send_words(words);
      stale_sent++;

      // the pending epoch with the wrong frame length, then the active epoch still applies
      payload.delete();
      words.delete();
      for (int i = 0; i < 2 * (next.frame_words + 2); i++) payload.push_back($urandom);
      data_packet(words, 4'd3, next.frame_words + 2, payload);
      send_words(words);
      stale_sent++;
      send_data(layout_now, streams, 6, 3);
      send_data(next, streams, 20, 5);
      layout_now = next;

      // a stale packet between two CONFIG packets, the later one stays pending
      send_config(spread_layout(4'd4, ModeCompare, 1'b1, 72, 0));
      payload.delete();
      words.delete();
      for (int i = 0; i < next.frame_words; i++) payload.push_back($urandom);
      data_packet(words, 4'd4, next.frame_words, payload);
      send_words(words);
      stale_sent++;
      next = spread_layout(4'd5, ModeCompare, 1'b1, 24, 24);
      send_config(next);
      send_data(next, streams, 40, 8);
      stop_all(4'd6);
      finish_model();
      check_registers();
      $display("%s: %0d stale packets sent, model counted %0d", test_name, stale_sent,
               model.stale_count);
      require(model.stale_count == stale_sent,
              $sformatf("model counted %0d stale packets, %0d sent", model.stale_count, stale_sent));
      for (int c = 0; c < num_cores; c++) expect_captures(c, 2);
    endtask

    // logic bist and the first-fail log

    bit drain_watch_on;
    bit drain_seen[MaxCores];

    function bit [RegAddrW-1:0] core_reg(int unsigned core, bit [RegAddrW-1:0] offset);
      return RegCoreBase + RegAddrW'(core * 'h100) + offset;
    endfunction

    function int unsigned status_owner(bit [31:0] status);
      return status[StatusOwnerLow+:2];
    endfunction

    task watch_drain();
      drain_watch_on = 1'b1;
      for (int c = 0; c < MaxCores; c++) drain_seen[c] = 1'b0;
      fork
        while (drain_watch_on) begin
          @(posedge vif.clk);
          for (int c = 0; c < MaxCores; c++) if (vif.drain_req[c]) drain_seen[c] = 1'b1;
        end
      join_none
    endtask

    function bit lbist_cases_from_args(output lbist_case_t cases[$]);
      string path;
      bit xheavy;
      if (!$value$plusargs("lbist_cases=%s", path)) begin
        check_fail("no logic BIST cases given (+lbist_cases=FILE)");
        return 1'b0;
      end
      if (!read_lbist_cases(path, cases, xheavy)) return 1'b0;
      for (int c = 0; c < MaxCores; c++) tile_knobs[c].xheavy = xheavy;
      return 1'b1;
    endfunction

    task lbist_load(int unsigned core, lbist_case_t one, bit [63:0] expected);
      apb_write(core_reg(core, CoreLbistSeedLo), one.seed[31:0]);
      apb_write(core_reg(core, CoreLbistSeedHi), 32'(one.seed[47:32]));
      apb_write(core_reg(core, CoreLbistPatterns), 32'(one.patterns));
      apb_write(core_reg(core, CoreLbistExpectedLo), expected[31:0]);
      apb_write(core_reg(core, CoreLbistExpectedHi), expected[63:32]);
      for (int k = 0; k < NumChains / 32; k++) begin
        apb_write(core_reg(core, CoreLbistMask + RegAddrW'(4 * k)), one.mask[32*k+:32]);
      end
      apb_expect(core_reg(core, CoreLbistSeedHi), 32'(one.seed[47:32]), 32'hFFFF_FFFF, "LBIST_SEED_HI");
      apb_expect(core_reg(core, CoreLbistPatterns), 32'(one.patterns), 32'hFFFF_FFFF,
                 "LBIST_PATTERNS");
      apb_expect(core_reg(core, CoreLbistMask + 13'h004), one.mask[63:32], 32'hFFFF_FFFF,
                 "LBIST_MASK(1)");
    endtask

    // polls CORE_STATUS until the done bit, noting whether the run was seen busy under Lbist
    task lbist_wait_done(int unsigned core, output bit [31:0] status, output bit busy_seen);
      int unsigned polls;
      busy_seen = 1'b0;
      polls = 0;
      do begin
        apb_read(core_reg(core, CoreStatus), status);
        if (status[StatusLbistBusy]) begin
          busy_seen = 1'b1;
          if (status_owner(status) != 2) begin
            check_fail($sformatf("core %0d: LBIST busy with owner %0d", core, status_owner(status)));
          end
        end
        polls++;
      end while (!status[StatusLbistDone] && polls < 400);
      if (!status[StatusLbistDone]) check_fail($sformatf("core %0d: LBIST done never set", core));
    endtask

    // the outcome of a run as the pattern tool's signature decides it
    function void lbist_model_done(int unsigned core, bit pass);
      model.core[core].lbist_done = 1'b1;
      model.core[core].lbist_pass = pass;
      model.core[core].lbist_busy = 1'b0;
    endfunction

    task wait_tile_restored(int unsigned core, int unsigned limit = 5000);
      int unsigned count;
      count = 0;
      while ((vif.iso_req[core] || vif.iso_ack[core] || vif.drain_req[core] || vif.scan_en[core]) &&
             count < limit) begin
        @(posedge vif.clk);
        count++;
      end
      expect_restored(core);
    endtask

    task lbist_check_signature(int unsigned core, bit [63:0] expected, string what);
      bit [31:0] low;
      bit [31:0] high;
      apb_read(core_reg(core, CoreLbistSignatureLo), low);
      apb_read(core_reg(core, CoreLbistSignatureHi), high);
      if ({high, low} != expected) begin
        check_fail($sformatf("core %0d %s: LBIST_SIGNATURE %h, expected %h", core, what,
                             {high, low}, expected));
      end
    endtask

    // the model folds the tile's own captures into a signature of its own
    task lbist_check_model(int unsigned core, lbist_case_t one);
      bit [63:0] signature;
      signature = model.core[core].lbist_run(one.seed, one.patterns, one.mask);
      if (signature != one.signature) begin
        check_fail($sformatf("core %0d seed %h: model signature %h, pattern tool %h", core,
                             one.seed, signature, one.signature));
      end
    endtask

    // one run from START to the restored tile, with every result checked
    task lbist_run_checked(int unsigned core, lbist_case_t one, bit [63:0] expected,
                           bit refused_write = 1'b0);
      bit [31:0] status;
      bit [31:0] data;
      bit busy_seen;
      bit expect_pass;
      int unsigned resets;
      int unsigned isolations;
      int unsigned captures;
      expect_pass = (expected == one.signature);
      lbist_load(core, one, expected);
      apb_write(RegIrqEn, 32'h0000_0100);
      resets = tile_resets[core];
      isolations = tile_isolations[core];
      captures = tile_captures[core];
      watch_drain();
      apb_write(core_reg(core, CoreLbistCtrl), 32'h1);
      lbist_model_start(core);

      // the run inputs cannot change while the core is not idle
      if (refused_write) begin
        apb_read(core_reg(core, CoreStatus), status);
        require(status[StatusLbistBusy], "run already over before the refused write");
        apb_write(core_reg(core, CoreLbistSeedLo), ~one.seed[31:0], 1'b1);
        apb_write(core_reg(core, CoreLbistMask), 32'h0, 1'b1);
        apb_read(core_reg(core, CoreStatus), status);
        require(status[StatusWriteRefused], "write_refused not set by a refused write");
        model.core[core].write_refused = 1'b1;
      end

      lbist_wait_done(core, status, busy_seen);
      lbist_model_done(core, expect_pass);
      require(busy_seen, $sformatf("core %0d: LBIST never seen busy", core));
      if (status[StatusLbistPass] != expect_pass || status[StatusLbistRefused] ||
          status[StatusLbistBusy]) begin
        check_fail($sformatf("core %0d seed %h: CORE_STATUS %h after done, pass expected %0b", core,
                             one.seed, status, expect_pass));
      end
      lbist_check_signature(core, one.signature, $sformatf("seed %h patterns %0d", one.seed,
                                                           one.patterns));
      apb_expect(RegErr, model.err_register(), 32'hFFFF_FFFF, "ERR lbist summary after done");
      wait_cycles(4);
      if (vif.irq !== 1'b1) check_fail($sformatf("core %0d: irq_o low after LBIST done", core));

      wait_tile_restored(core);
      drain_watch_on = 1'b0;
      apb_read(core_reg(core, CoreStatus), status);
      if (status_owner(status) != 0) begin
        check_fail($sformatf("core %0d: owner %0d after the run", core, status_owner(status)));
      end
      require(drain_seen[core], $sformatf("core %0d: no drain request for LBIST", core));
      require(tile_isolations[core] == isolations + 1,
              $sformatf("core %0d: %0d isolations for one run", core, tile_isolations[core] - isolations));
      require(tile_resets[core] == resets + 1,
              $sformatf("core %0d: %0d tile resets for one run", core, tile_resets[core] - resets));
      require(tile_captures[core] == captures + one.patterns,
              $sformatf("core %0d: %0d captures for %0d patterns", core,
                        tile_captures[core] - captures, one.patterns));
      lbist_check_model(core, one);

      if (refused_write) begin
        apb_expect(core_reg(core, CoreLbistSeedLo), one.seed[31:0], 32'hFFFF_FFFF,
                   "LBIST_SEED_LO after a refused write");
        apb_write(core_reg(core, CoreStatus), 32'(1) << StatusWriteRefused);
      end

      // done and its interrupt clear together
      apb_write(core_reg(core, CoreStatus), 32'(1) << StatusLbistDone);
      apb_read(core_reg(core, CoreStatus), data);
      require(!data[StatusLbistDone] && !data[StatusWriteRefused] && data[StatusLbistPass] == expect_pass,
              $sformatf("core %0d: CORE_STATUS %h after clearing done", core, data));
      expect_core_status(core, "after clearing done");
      apb_expect(RegErr, model.err_register(), 32'hFFFF_FFFF, "ERR lbist summary after clear");
      wait_cycles(4);
      if (vif.irq !== 1'b0) check_fail($sformatf("core %0d: irq_o high after clearing done", core));
      apb_write(RegIrqEn, 32'h0);
    endtask

    task stream_smoke(bit [3:0] epoch);
      layout_now = spread_layout(epoch, ModeStream, 1'b0, 16, 0);
      new_streams(layout_now, 2);
      send_config(layout_now);
      send_data(layout_now, streams, frames_for(layout_now, num_cores, streams), 8);
      stop_all(epoch + 4'd1);
    endtask

    // several seeds and pattern counts, alternating cores, then stream tests on the same tiles
    task test_lbist_signature();
      lbist_case_t cases[$];
      lbist_case_t wrong;
      if (!lbist_cases_from_args(cases)) return;
      ready_percent = 80;
      start_link();
      foreach (cases[i]) lbist_run_checked(i % num_cores, cases[i], cases[i].signature, i == 0);
      wrong = cases[0];
      lbist_run_checked(num_cores - 1, wrong, wrong.signature ^ 64'h8000_0000_0000_0001);
      stream_smoke(4'd1);
      finish_model();
      check_registers();
      for (int c = 0; c < num_cores; c++) expect_captures(c, 2);
      require(model.core[0].lbist_runs >= 1, "no run checked by the model");
    endtask

    // lbist on core 0 while the last core runs stream traffic, every other tile left alone
    task test_lbist_mixed();
      lbist_case_t cases[$];
      bit [31:0] status;
      bit busy_seen;
      longint stream_shifts;
      int unsigned stream_core;
      if (!lbist_cases_from_args(cases)) return;
      stream_core = num_cores - 1;
      ready_percent = 75;
      start_link();
      layout_now = empty_layout(4'd1, 2);
      set_field(layout_now, stream_core, ModeStream, 1'b1, 8, 32);
      new_streams(layout_now, 8);
      lbist_load(0, cases[0], cases[0].signature);
      watch_drain();
      send_config(layout_now);
      send_data(layout_now, streams, frames_for(layout_now, num_cores, streams), 4);
      while (tile_shifts[stream_core] < 40) @(posedge vif.clk);
      stream_shifts = tile_shifts[stream_core];
      require(tx_queue.size() > 0, "stream already sent when LBIST started");
      apb_write(core_reg(0, CoreLbistCtrl), 32'h1);
      lbist_wait_done(0, status, busy_seen);
      lbist_model_done(0, 1'b1);
      require(busy_seen, "LBIST never seen busy");
      require(status[StatusLbistPass] && !status[StatusLbistRefused],
              $sformatf("CORE_STATUS(0) %h after done", status));
      lbist_check_signature(0, cases[0].signature, "beside stream traffic");
      require(tile_shifts[stream_core] > stream_shifts + 32,
              "the stream core did not shift during the run");
      wait_tile_restored(0);
      lbist_check_model(0, cases[0]);
      stop_all(4'd2);
      finish_model();
      drain_watch_on = 1'b0;
      check_registers();
      expect_captures(stream_core, 4);
      expect_restored(stream_core);
      require(tile_captures[0] == cases[0].patterns, "LBIST captures of core 0");
      for (int c = 1; c < stream_core; c++) begin
        require(!drain_seen[c] && tile_isolations[c] == 0 && tile_shifts[c] == 0 &&
                tile_captures[c] == 0, $sformatf("inference tile %0d was touched", c));
      end
    endtask

    // START and a stream CONFIG naming core 0 with the CONFIG's last word swept across the
    // START write one bus cycle at a time, so the two claims meet in both orders
    task test_owner_race();
      lbist_case_t cases[$];
      bit [31:0] words[$];
      bit [31:0] crc_word[$];
      bit [31:0] status;
      bit [31:0] data;
      bit busy_seen;
      bit lbist_won;
      bit [3:0] epoch;
      int unsigned lbist_wins;
      int unsigned stream_wins;
      int unsigned flips;
      int unsigned resets;
      int unsigned polls;
      bit last_won;
      if (!lbist_cases_from_args(cases)) return;
      ready_percent = 100;
      valid_percent = 100;
      start_link();
      lbist_wins = 0;
      stream_wins = 0;
      flips = 0;
      epoch = 4'd0;
      for (int delay = 0; delay < 32; delay++) begin
        epoch = (epoch % 7) + 1;
        layout_now = empty_layout(epoch, 2);
        set_field(layout_now, 0, ModeStream, 1'b0, 0, 32);
        new_streams(layout_now, 1);
        lbist_load(0, cases[0], cases[0].signature);
        words.delete();
        config_packet(words, layout_now, num_cores);
        crc_word.delete();
        crc_word.push_back(words.pop_back());
        send_words(words);
        wait_tx_idle();
        fork
          apb_write(core_reg(0, CoreLbistCtrl), 32'h1);
          begin
            wait_cycles(delay);
            send_words(crc_word);
          end
        join
        wait_tx_idle();
        wait_cycles(60);
        apb_read(core_reg(0, CoreStatus), status);
        lbist_won = status[StatusLbistBusy] || status[StatusLbistDone];
        if (lbist_won == status[StatusLbistRefused]) begin
          check_fail($sformatf("race delay %0d: CORE_STATUS %h, exactly one of accepted and refused expected",
                               delay, status));
        end
        if (delay > 0 && lbist_won != last_won) flips++;
        last_won = lbist_won;

        if (lbist_won) begin
          // the pending layout takes the core once the run is over, with no tile reset between
          lbist_wins++;
          resets = tile_resets[0];
          lbist_wait_done(0, status, busy_seen);
          lbist_model_done(0, 1'b1);
          require(status[StatusLbistPass], $sformatf("race delay %0d: LBIST without pass", delay));
          lbist_check_signature(0, cases[0].signature, $sformatf("race delay %0d", delay));
          apb_expect(RegErr, model.err_register(), 32'hFFFF_FFFF, "ERR after an accepted race start");
          lbist_check_model(0, cases[0]);
          polls = 0;
          do begin
            apb_read(core_reg(0, CoreStatus), status);
            polls++;
          end while (status_owner(status) != 1 && polls < 100);
          if (status_owner(status) != 1 || !status[0] || status[1]) begin
            check_fail($sformatf("race delay %0d: CORE_STATUS %h after the run, owner stream, fail and not refused expected",
                                 delay, status));
          end
          model.core[0].fail = 1'b1;
        end else begin
          stream_wins++;
          if (status_owner(status) != 1) begin
            check_fail($sformatf("race delay %0d: owner %0d after a refused start", delay,
                                 status_owner(status)));
          end
          model.core[0].lbist_refused = 1'b1;
          apb_expect(RegErr, model.err_register(), 32'hFFFF_FFFF, "ERR after a refused race start");
        end

        // the layout is applied with the winner known, so the model predicts the field
        send_data(layout_now, streams, frames_for(layout_now, num_cores, streams), 4);
        wait_egress_idle();
        if (lbist_won) require(tile_resets[0] == resets, "tile reset between the run and the stream test");
        epoch = (epoch % 7) + 1;
        stop_all(epoch);
        wait_egress_idle();
        wait_tile_restored(0);
        apb_write(core_reg(0, CoreStatus), 32'h0000_0831);
        model.core[0].fail = 1'b0;
        wait_cycles(10);
        expect_core_status(0, $sformatf("race delay %0d, after the race", delay));
      end
      $display("owner race: LBIST won %0d, stream won %0d, %0d changes of winner", lbist_wins,
               stream_wins, flips);
      require(lbist_wins > 0 && stream_wins > 0, "the sweep did not reach both orders");
      finish_model();
      check_registers();
    endtask

    // compare sets with wrong expected values, the log read back against the model and the file
    task test_diag_log();
      pattern_set_t sets[MaxCores];
      diag_entry_t file_log[MaxCores][$];
      diag_entry_t entry;
      string path;
      bit present[MaxCores];
      bit [31:0] data;
      bit [31:0] entry_a;
      bit [31:0] entry_b;
      int unsigned offset;
      int unsigned per_pattern;
      int unsigned file_count[MaxCores];
      int unsigned entries;
      int unsigned index;
      bit any;
      any = 1'b0;
      offset = 0;
      layout_now = empty_layout(4'd1, 1);
      for (int c = 0; c < num_cores; c++) begin
        present[c] = $value$plusargs($sformatf("diag%0d=%%s", c), path);
        if (present[c]) present[c] = read_pattern_set(path, sets[c]);
        if (!present[c]) continue;
        if (sets[c].mode != ModeCompare) begin
          check_fail($sformatf("diag set %s is not in compare mode", path));
          present[c] = 1'b0;
          continue;
        end
        any = 1'b1;
        set_field(layout_now, c, ModeCompare, sets[c].reload, offset, 72);
        offset += 80;

        // every shift word whose expected mismatch is set fails, in stream order
        per_pattern = pattern_words(ModeCompare, sets[c].reload);
        file_count[c] = 0;
        foreach (sets[c].out_word[i]) begin
          if (sets[c].out_word[i][15:8] == 0) continue;
          index = i % per_pattern - mask_words(ModeCompare, sets[c].reload) - 6;
          entry.pattern = i / per_pattern;
          entry.shift = index;
          entry.compacted = sets[c].out_word[i][7:0];
          entry.mismatch = sets[c].out_word[i][15:8];
          if (file_log[c].size() < DiagEntries) file_log[c].push_back(entry);
          file_count[c]++;
        end
      end
      if (!any) begin
        check_fail("no diagnosis set given (+diagN=FILE)");
        return;
      end
      layout_now.frame_words = (offset + 31) / 32;
      ready_percent = 85;
      start_link();
      for (int c = 0; c < num_cores; c++) begin
        streams[c] = new(present[c] ? ModeCompare : ModeStream, present[c] ? sets[c].reload : 1'b0);

        // filler words behind a shorter set are fully compare-masked, so they never fail
        streams[c].compare_mask_percent = 100;
        streams[c].mask_one_percent = 100;
        if (present[c]) foreach (sets[c].in_word[i]) streams[c].words.push_back(sets[c].in_word[i]);
      end
      send_config(layout_now);
      send_data(layout_now, streams, frames_for(layout_now, num_cores, streams), 6);
      stop_all(4'd2);
      finish_model();
      check_registers();

      for (int c = 0; c < num_cores; c++) begin
        if (!present[c]) continue;
        require(file_count[c] > 0, $sformatf("core %0d: the diagnosis set has no wrong word", c));
        if (model.core[c].diag_count != file_count[c]) begin
          check_fail($sformatf("core %0d: model counts %0d failing cycles, file %0d", c,
                               model.core[c].diag_count, file_count[c]));
        end
        entries = (file_count[c] < DiagEntries) ? file_count[c] : DiagEntries;
        apb_read(core_reg(c, CoreDiagCount), data);
        if (data[15:0] != model.core[c].diag_count || data[18:16] != model.core[c].diag_log.size()) begin
          check_fail($sformatf("core %0d: DIAG_COUNT %h, model count %0d entries %0d", c, data,
                               model.core[c].diag_count, model.core[c].diag_log.size()));
        end
        for (int n = 0; n < DiagEntries; n++) begin
          apb_read(core_reg(c, CoreDiagEntryA + RegAddrW'(8 * n)), entry_a);
          apb_read(core_reg(c, CoreDiagEntryB + RegAddrW'(8 * n)), entry_b);
          if (n >= entries) begin
            if (entry_a != 0 || entry_b != 0) begin
              check_fail($sformatf("core %0d: empty entry %0d reads %h %h", c, n, entry_a, entry_b));
            end
            continue;
          end
          entry = model.core[c].diag_log[n];
          if (entry_a[15:0] != entry.pattern || entry_a[20:16] != entry.shift ||
              entry_b[7:0] != entry.compacted || entry_b[15:8] != entry.mismatch) begin
            check_fail($sformatf("core %0d entry %0d: pattern %0d shift %0d compacted %h mismatch %h, model %0d %0d %h %h",
                                 c, n, entry_a[15:0], entry_a[20:16], entry_b[7:0], entry_b[15:8],
                                 entry.pattern, entry.shift, entry.compacted, entry.mismatch));
          end
          if (entry != file_log[c][n]) begin
            check_fail($sformatf("core %0d entry %0d: model %0d %0d %h %h, file %0d %0d %h %h", c, n,
                                 entry.pattern, entry.shift, entry.compacted, entry.mismatch,
                                 file_log[c][n].pattern, file_log[c][n].shift,
                                 file_log[c][n].compacted, file_log[c][n].mismatch));
          end
        end
        $display("core %0d: %0d failing cycles, %0d entries compared with the model and the file", c,
                 file_count[c], entries);

        // clear empties the log and the count, the fail flag stays
        apb_write(core_reg(c, CoreDiagCtrl), 32'h1);
        model.core[c].diag_clear();
        apb_expect(core_reg(c, CoreDiagCount), 32'h0, 32'h0007_FFFF, "DIAG_COUNT after clear");
        apb_expect(core_reg(c, CoreDiagEntryA), 32'h0, 32'hFFFF_FFFF, "DIAG_ENTRY_A(0) after clear");
        apb_expect(core_reg(c, CoreDiagEntryB), 32'h0, 32'hFFFF_FFFF, "DIAG_ENTRY_B(0) after clear");
        expect_core_status(c, "after a log clear");
      end
    endtask

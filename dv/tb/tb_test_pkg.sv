package tb_test_pkg;

  timeunit 1ns;
  timeprecision 1ps;

  import cpn_model_pkg::*;
  import cpn_tb_pkg::*;

  class tb_test;
    virtual tb_if vif;
    int unsigned num_cores;
    string test_name;
    layout_t layout_now;
    core_stream streams[MaxCores];

    // timing of the last APB access and the last bus reset
    realtime apb_setup_at;
    realtime apb_start_at;
    realtime apb_end_at;
    int unsigned apb_waits;
    bit apb_done;
    realtime reset_fall_at = -1;
    realtime reset_enter_at = -1;
    realtime reset_rise_at = -1;

    function new(virtual tb_if vif, int unsigned num_cores, string test_name);
      this.vif = vif;
      this.num_cores = num_cores;
      this.test_name = test_name;
    endfunction

    function void send_words(bit [31:0] words[$]);
      transfer_t transfer;
      bit [31:0] upper;
      foreach (words[i]) begin
        for (int part = 0; part < 32 / current_width; part++) begin
          upper = $urandom;
          transfer.width = current_width;
          if (current_width == 32) transfer.lanes = words[i];
          else begin
            transfer.lanes = (words[i] >> (part * current_width)) & ((32'd1 << current_width) - 1);
            transfer.lanes |= upper & ~((32'd1 << current_width) - 1);
          end
          tx_queue.push_back(transfer);
        end
      end
    endfunction

    function void send_lanes(bit [31:0] lanes);
      transfer_t transfer;
      transfer.width = current_width;
      transfer.lanes = lanes;
      tx_queue.push_back(transfer);
    endfunction

    // apb master
    task apb_access(input bit write, input bit [RegAddrW-1:0] address,
                    input bit [31:0] wdata, output bit [31:0] rdata, output bit error);
      int unsigned waits;
      @(posedge vif.pclk);
      apb_setup_at = $realtime;
      vif.psel <= 1'b1;
      vif.penable <= 1'b0;
      vif.pwrite <= write;
      vif.paddr <= address;
      vif.pwdata <= wdata;
      @(posedge vif.pclk);
      apb_start_at = $realtime;
      vif.penable <= 1'b1;
      waits = 0;
      do begin
        @(posedge vif.pclk);
        waits++;
      end while (!vif.pready && waits < 400);
      if (!vif.pready) check_fail($sformatf("APB access to %h never completed", address));
      apb_waits = waits;
      apb_done = vif.pready;
      apb_end_at = $realtime;
      rdata = vif.prdata;
      error = vif.pslverr;
      vif.psel <= 1'b0;
      vif.penable <= 1'b0;
      apb_judge($sformatf("APB %s of %h", write ? "write" : "read", address), error, 1'b1);
    endtask

    task apb_write(input bit [RegAddrW-1:0] address, input bit [31:0] data,
                   input bit expect_error = 1'b0);
      bit [31:0] rdata;
      bit error;
      apb_access(1'b1, address, data, rdata, error);
      if (!error) model_write(address, data);
      if (error != expect_error) begin
        check_fail($sformatf("APB write %h to %h: PSLVERR %0b, expected %0b", data, address,
                             error, expect_error));
      end
    endtask

    task apb_read(input bit [RegAddrW-1:0] address, output bit [31:0] data,
                  input bit expect_error = 1'b0);
      bit error;
      apb_access(1'b0, address, 32'h0, data, error);
      if (error != expect_error) begin
        check_fail($sformatf("APB read of %h: PSLVERR %0b, expected %0b", address, error,
                             expect_error));
      end
    endtask

    task apb_expect(input bit [RegAddrW-1:0] address, input bit [31:0] expected,
                    input bit [31:0] care, input string what);
      bit [31:0] data;
      apb_read(address, data);
      if ((data & care) != (expected & care)) begin
        check_fail($sformatf("%s: read %h, expected %h (care %h)", what, data, expected, care));
      end
    endtask

    // common steps
    task wait_cycles(int unsigned count);
      repeat (count) @(posedge vif.clk);
    endtask

    task wait_tx_idle();
      while (tx_queue.size() > 0 || tx_holding) @(posedge vif.clk);
      wait_cycles(2);
    endtask

    task wait_egress_idle(int unsigned limit = 20000);
      int unsigned count;
      count = 0;
      wait_tx_idle();
      while ((model.entries.size() > 0 || rx_busy) && count < limit) begin
        @(posedge vif.clk);
        count++;
      end
      if (model.entries.size() > 0 || rx_busy) begin
        check_fail($sformatf("%0d expected egress words never came", model.entries.size()));
      end
    endtask

    task set_width(int unsigned width);
      wait_tx_idle();
      apb_write(RegWidth, (width == 8) ? 0 : (width == 16) ? 1 : 2);
      wait_cycles(4);
      current_width = width;
    endtask

    task send_sync();
      bit [31:0] words[$];
      words.push_back(SyncCode);
      send_words(words);
    endtask

    task send_config(layout_t layout, bit bad_crc = 1'b0);
      bit [31:0] words[$];
      config_packet(words, layout, num_cores, bad_crc);
      send_words(words);
    endtask

    // frames for every active core, cut into packets of at most frames_per_packet
    task send_data(layout_t layout, ref core_stream streams[MaxCores],
                   input int unsigned frames, input int unsigned frames_per_packet = 4,
                   input int bad_frame = -1);
      bit [31:0] payload[$];
      bit [31:0] words[$];
      int unsigned count;
      int unsigned sent;
      sent = 0;
      do begin
        count = (frames - sent > frames_per_packet) ? frames_per_packet : frames - sent;
        payload.delete();
        words.delete();
        pack_frames(payload, layout, num_cores, count, streams);
        data_packet(words, layout.epoch, layout.frame_words, payload,
                    (bad_frame >= int'(sent) && bad_frame < int'(sent + count)) ?
                    bad_frame - int'(sent) : -1);
        send_words(words);
        sent += count;
      end while (sent < frames);
    endtask

    task send_empty_data(bit [3:0] epoch, int unsigned frame_words);
      bit [31:0] words[$];
      words.push_back(data_header(epoch, frame_words, 0));
      send_words(words);
    endtask

    task reset_all();
      @(negedge vif.clk);
      vif.rst_n = 1'b0;
      vif.tile_ctl_rst_n = 1'b0;
      vif.presetn = 1'b0;
      vif.trst_n = 1'b0;
      reset_fall_at = $realtime;
      wait_cycles(3);
      reset_enter_at = $realtime;
      wait_cycles(5);
      @(negedge vif.clk);
      vif.tile_ctl_rst_n = 1'b1;
      vif.rst_n = 1'b1;
      reset_rise_at = $realtime;
      @(negedge vif.pclk);
      vif.presetn = 1'b1;
      vif.trst_n = 1'b1;
      current_width = 32;
      wait_cycles(8);
      // the next access starts on the first pclk_i edge past the window of bus reset handling
      @(negedge vif.pclk);
      while ($realtime + 1.5 * model.access.pclk_period < model.access.apb_served_from()) begin
        @(negedge vif.pclk);
      end
    endtask

    function bit is_core_status(bit [RegAddrW-1:0] address, output int unsigned core);
      core = (int'(address) - int'(RegCoreBase)) / 'h100;
      return address >= RegCoreBase && address[7:0] == CoreStatus[7:0] && core < num_cores;
    endfunction

    // a performed write to a W1C register clears the same bits in the model
    function void model_write(bit [RegAddrW-1:0] address, bit [31:0] data);
      int unsigned core;
      if (address == RegErr) model.clear_err(data);
      else if (address == RegTimeoutScale) model.timeout_scale = data[1:0];
      else if (address >= RegDrainTimeout && address <= RegOccTimeout && address[1:0] == 2'b00) begin
        if (model.timeout_write((address - RegDrainTimeout) / 4, data)) begin
          check_fail($sformatf("a count of %0d written to %h was taken", data[15:0], address));
        end
      end else if (is_core_status(address, core)) model.core[core].clear_status(data);
    endfunction

    task check_timeouts(string what);
      apb_expect(RegTimeoutScale, 32'(model.timeout_scale), 32'hFFFF_FFFF, {what, ": TIMEOUT_SCALE"});
      for (int slot = 0; slot < TimeoutSlots; slot++) begin
        apb_expect(RegDrainTimeout + RegAddrW'(4 * slot), 32'(model.timeout_count[slot]),
                   32'hFFFF_FFFF, $sformatf("%s: timeout register %0d", what, slot));
      end
    endtask

    task expect_core_status(int unsigned core, string what);
      settle_tiles();
      apb_expect(RegCoreBase + RegAddrW'(core * 'h100) + CoreStatus, model.status_register(core),
                 32'hFFFF_FFFF, $sformatf("%s: CORE_STATUS(%0d)", what, core));
    endtask

    // every request low, and every acknowledge low that the test does not hold high itself
    function bit tile_quiet(int unsigned core);
      return !vif.drain_req[core] && !vif.iso_req[core] && !vif.tile_rst_req[core] &&
             !vif.occ_req[core] && (!vif.drain_ack[core] || tile_knobs[core].drain_hold) &&
             (!vif.iso_ack[core] || tile_knobs[core].iso_hold) &&
             (!tile_rst_ack_now[core] || tile_knobs[core].reset_hold) &&
             (!vif.occ_ack[core] || tile_knobs[core].occ_hold);
    endfunction

    // A restore or a join may still run when the traffic has ended. The status is read
    // only once each tile is where the model has it: quiet when idle, isolated when granted.
    task settle_tiles(int unsigned limit = 20000);
      bit [31:0] status;
      int unsigned waited;
      bit settled;
      waited = 0;
      do begin
        settled = 1'b1;
        for (int c = 0; c < num_cores; c++) begin
          status = model.status_register(c);
          case (status[StatusPhaseLsb+:2])
            2'(PhaseIdle): if (!tile_quiet(c)) settled = 1'b0;
            2'(PhaseTest): begin
              if (status[StatusGrantedBit] && !(vif.iso_req[c] && vif.iso_ack[c])) begin
                settled = 1'b0;
              end
            end
            default: begin
            end
          endcase
        end
        if (!settled) @(posedge vif.clk);
        waited++;
      end while (!settled && waited < limit);
      wait_cycles(6);
    endtask

    task check_registers(string what = "registers");
      bit [31:0] errors;
      settle_tiles();
      apb_expect(RegErr, model.err_register(), 32'hFFFF_FFFF, {what, ": ERR"});
      apb_expect(RegStaleCount, model.stale_count, 32'hFFFF_FFFF, {what, ": STALE_CNT"});
      apb_expect(RegCrcCount, model.crc_count, 32'hFFFF_FFFF, {what, ": CRC_CNT"});
      apb_expect(RegEpoch, model.epoch_register(), 32'hFFFF_FFFF, {what, ": EPOCH"});
      check_timeouts(what);
      for (int c = 0; c < num_cores; c++) expect_core_status(c, what);
      apb_write(RegIrqEn, (32'd1 << ErrBits) - 1);
      wait_cycles(8);
      errors = model.err_register();
      if (vif.irq !== (errors[ErrBits-1:0] != 0)) begin
        check_fail($sformatf("%s: irq_o %b with ERR %h and every IRQ_EN bit set", what, vif.irq,
                             errors));
      end
      apb_write(RegIrqEn, 32'h0);
    endtask

    // every core's remaining words, then the tile event logs
    task finish_model();
      wait_egress_idle();
      wait_cycles(600);
      model.finish();
      for (int c = 0; c < num_cores; c++) begin
        if (!model.core[c].in_error && tile_shifts[c] != model.core[c].shifts_done) begin
          check_fail($sformatf("core %0d: tile shifted %0d times, model %0d", c, tile_shifts[c],
                               model.core[c].shifts_done));
        end
      end
    endtask

    function void require(bit condition, string what);
      if (!condition) check_fail($sformatf("coverage of the test: %s", what));
    endfunction

    function int unsigned total_shift_words();
      int unsigned total;
      total = 0;
      for (int c = 0; c < num_cores; c++) total += model.core[c].shift_words;
      return total;
    endfunction

    task end_test();
      string reason;
      require(words_checked > 0, "no egress word was checked");
      if (error_count == 0) begin
        $display("TEST %s PASS (%0d egress words, %0d payload, %0d crc, %0d shifts checked)",
                 test_name, words_checked, payload_words_checked, crc_words_checked,
                 total_shift_words());
      end else begin
        reason = first_error;
        $display("TEST %s FAIL %s (%0d errors)", test_name, reason, error_count);
        $error("test %s failed", test_name);
      end
      $finish;
    endtask



    function void new_streams(layout_t layout, int unsigned patterns);
      for (int c = 0; c < num_cores; c++) begin
        streams[c] = new(layout.field[c].mode == ModeOff ? ModeStream : layout.field[c].mode,
                         layout.field[c].reload);
        if (layout.field[c].mode != ModeOff) streams[c].add_patterns(patterns);
      end
    endfunction

    // fields of every core side by side from bit 0, with a gap after each
    function layout_t spread_layout(bit [3:0] epoch, mode_e mode, bit reload,
                                              int unsigned width, int unsigned gap);
      layout_t layout;
      int unsigned offset;
      offset = 0;
      layout = empty_layout(epoch, 1);
      for (int c = 0; c < num_cores; c++) begin
        set_field(layout, c, mode, reload, offset, width);
        offset += width + gap;
      end
      layout.frame_words = (offset + 31) / 32;
      return layout;
    endfunction

    task start_link();
      reset_all();
      send_sync();
    endtask

    // turn every core off and apply at once, so the tiles are restored
    task stop_all(bit [3:0] epoch, int unsigned frame_words = 2);
      send_config(empty_layout(epoch, frame_words));
      send_empty_data(epoch, frame_words);
    endtask

    task expect_captures(int unsigned core, int unsigned count);
      require(model.core[core].captures_checked >= count,
              $sformatf("core %0d: %0d captures checked, at least %0d expected", core,
                        model.core[core].captures_checked, count));
    endtask

    task expect_restored(int unsigned core);
      require(!vif.iso_req[core] && !vif.iso_ack[core] && !vif.drain_req[core] && !vif.scan_en[core],
              $sformatf("core %0d tile not restored", core));
    endtask

    // stream mode end to end, with the width changed between packets
    task test_stream_widths();
      ready_percent = 70;
      valid_percent = 85;
      start_link();
      layout_now = spread_layout(4'd1, ModeStream, 1'b1, 64, 8);
      if (num_cores >= 2) layout_now.field[1].width = 40;
      new_streams(layout_now, 4);
      send_config(layout_now);
      send_data(layout_now, streams, 12, 4);
      set_width(16);
      send_data(layout_now, streams, 12, 3);
      set_width(8);
      send_data(layout_now, streams, 12, 5);
      stop_all(4'd2);
      finish_model();
      check_registers();
      for (int c = 0; c < num_cores; c++) begin
        expect_captures(c, 2);
        expect_restored(c);
      end
    endtask

    // compare mode end to end at all three widths, then a fail clear
    task test_compare_widths();
      ready_percent = 60;
      valid_percent = 90;
      start_link();
      layout_now = spread_layout(4'd3, ModeCompare, 1'b1, 72, 16);
      if (num_cores >= 2) layout_now.field[1].width = 48;
      new_streams(layout_now, 3);
      send_config(layout_now);
      set_width(8);
      send_data(layout_now, streams, 16, 4);
      set_width(16);
      send_data(layout_now, streams, 16, 4);
      set_width(32);
      send_data(layout_now, streams, 17, 4);
      stop_all(4'd4);
      finish_model();
      check_registers();
      for (int c = 0; c < num_cores; c++) begin
        expect_captures(c, 2);
        require(model.core[c].mismatch_words > 0, $sformatf("core %0d saw no mismatch", c));
        apb_write(RegCoreBase + RegAddrW'(c * 'h100) + CoreStatus, 32'h1);
        model.core[c].fail = 1'b0;
      end
      wait_cycles(20);
      check_registers();
    endtask

    // fields straddling bus words at 8-bit width
    task test_split_fields();
      ready_percent = 80;
      valid_percent = 90;
      start_link();
      set_width(8);
      layout_now = empty_layout(4'd5, 3);
      set_field(layout_now, 0, ModeStream, 1'b0, 4, 16);
      if (num_cores >= 2) set_field(layout_now, 1, ModeCompare, 1'b0, 24, 24);
      if (num_cores >= 3) set_field(layout_now, 2, ModeStream, 1'b0, 60, 24);
      new_streams(layout_now, 3);
      send_config(layout_now);
      send_data(layout_now, streams, 114, 8);
      stop_all(4'd6);
      finish_model();
      check_registers();
      for (int c = 0; c < num_cores && c < 3; c++) expect_captures(c, 2);
    endtask

    // compare mode with many x sources in the capture function
    task test_xheavy_compare();
      ready_percent = 75;
      for (int c = 0; c < num_cores; c++) tile_knobs[c].xheavy = 1'b1;
      start_link();
      layout_now = spread_layout(4'd2, ModeCompare, 1'b1, 96, 0);
      new_streams(layout_now, 3);
      for (int c = 0; c < num_cores; c++) streams[c].mask_one_percent = 60;
      send_config(layout_now);
      send_data(layout_now, streams, 37, 6);
      stop_all(4'd3);
      finish_model();
      check_registers();
      for (int c = 0; c < num_cores; c++) expect_captures(c, 2);
    endtask

    // bad frame crc, bad config crc, config content and epoch errors, counter clear
    task test_crc_errors();
      layout_t bad;
      ready_percent = 85;
      start_link();
      layout_now = spread_layout(4'd1, ModeStream, 1'b0, 32, 0);
      new_streams(layout_now, 3);
      send_config(layout_now);
      send_data(layout_now, streams, 8, 4);
      send_data(layout_now, streams, 6, 3, 1);
      set_width(16);
      send_data(layout_now, streams, 6, 6, 4);
      set_width(32);

      // rejected configurations change nothing
      bad = layout_now;
      bad.epoch = 4'd2;
      bad.field[0].width = 12;
      send_config(bad);
      bad = layout_now;
      bad.epoch = 4'd2;
      send_config(bad, 1'b1);
      bad.epoch = 4'd9;
      send_config(bad);
      send_config(layout_now);
      send_data(layout_now, streams, 10, 5);
      wait_egress_idle();
      require(inverted_crc_seen == 2, $sformatf("%0d inverted frame CRCs seen", inverted_crc_seen));
      wait_cycles(20);
      check_registers();

      // counters and flags clear
      apb_write(RegCtrl, 32'h1);
      apb_write(RegErr, 32'h7F);
      model.stale_count = 0;
      model.crc_count = 0;
      model.err = '0;
      send_data(layout_now, streams, 6, 3);
      stop_all(4'd5);
      finish_model();
      check_registers();
    endtask

    // header errors and resynchronization, also from the middle of a word
    task test_header_resync();
      bit [31:0] words[$];
      bit [31:0] header;
      bit [31:0] payload[$];
      ready_percent = 80;
      start_link();
      layout_now = spread_layout(4'd1, ModeStream, 1'b1, 24, 8);
      new_streams(layout_now, 3);
      send_config(layout_now);
      send_data(layout_now, streams, 6, 3);

      // bad check code, then a good packet that is discarded with it
      words.delete();
      header = data_header(4'd1, layout_now.frame_words, 1) ^ 32'h0000_0001;
      words.push_back(header);
      send_words(words);
      payload.delete();
      words.delete();
      pack_frames(payload, layout_now, num_cores, 2, streams);
      data_packet(words, 4'd1, layout_now.frame_words, payload);
      send_words(words);
      send_sync();
      send_data(layout_now, streams, 6, 3);

      // unknown type
      words.delete();
      words.push_back(with_check(32'h6000_0000));
      send_words(words);
      send_sync();
      send_data(layout_now, streams, 4, 2);

      // unsynchronized, the source resumes three bytes into a word
      set_width(8);
      words.delete();
      words.push_back(with_check(32'hE000_0000) ^ 32'h0000_00FF);
      send_words(words);
      send_lanes(32'h11);
      send_lanes(32'h22);
      send_lanes(32'h33);
      send_sync();
      send_data(layout_now, streams, 6, 3);

      // synchronized, two stray bytes before a SYNC make a bad header, and the SYNC is found in it
      header = {SyncCode[15:0], 16'h0};
      send_lanes(32'(header_check(header) ^ 8'h01));
      send_lanes(32'h00);
      send_sync();
      send_data(layout_now, streams, 6, 3);

      // the same at 16-bit width, one lane transfer into a word
      set_width(16);
      words.delete();
      words.push_back(with_check(32'h0000_0000) ^ 32'h0000_0001);
      send_words(words);
      send_lanes(32'hBEEF);
      send_sync();
      send_data(layout_now, streams, 8, 4);
      set_width(32);
      stop_all(4'd2);
      finish_model();
      check_registers();
      require(model.err[ErrHeader], "no header error was provoked");
    endtask

    // a stale packet right behind a new configuration, and a layout mismatch
    task test_stale_config();
      layout_t next;
      bit [31:0] words[$];
      bit [31:0] payload[$];
      ready_percent = 90;
      start_link();
      layout_now = spread_layout(4'd1, ModeStream, 1'b1, 32, 0);
      new_streams(layout_now, 4);
      send_data(layout_now, streams, 2, 2);
      send_config(layout_now);
      send_data(layout_now, streams, 8, 4);

      // CONFIG E2, then a packet of an epoch nobody knows, then DATA E2
      next = spread_layout(4'd2, ModeStream, 1'b1, 32, 16);
      send_config(next);
      payload.delete();
      words.delete();
      pack_frames(payload, next, num_cores, 2, streams);
      data_packet(words, 4'd6, next.frame_words, payload);
      send_words(words);
      send_data(next, streams, 8, 4);

      // DATA of the old epoch right behind CONFIG E3, then a length mismatch
      layout_now = next;
      next = spread_layout(4'd3, ModeStream, 1'b1, 16, 8);
      send_config(next);
      payload.delete();
      words.delete();
      pack_frames(payload, layout_now, num_cores, 2, streams);
      data_packet(words, 4'd2, layout_now.frame_words, payload);
      send_words(words);
      payload.delete();
      words.delete();
      for (int i = 0; i < 2 * (next.frame_words + 1); i++) payload.push_back($urandom);
      data_packet(words, 4'd3, next.frame_words + 1, payload);
      send_words(words);
      send_data(next, streams, 12, 4);
      layout_now = next;

      // a stale packet of the old epoch, then two CONFIGs, the second replacing the first
      payload.delete();
      words.delete();
      pack_frames(payload, layout_now, num_cores, 1, streams);
      data_packet(words, 4'd2, layout_now.frame_words, payload);
      send_words(words);
      next = spread_layout(4'd4, ModeStream, 1'b1, 24, 0);
      send_config(spread_layout(4'd5, ModeStream, 1'b1, 8, 0));
      send_config(next);
      send_data(next, streams, 24, 4);
      stop_all(4'd6);
      finish_model();
      check_registers();
      require(model.stale_count == 4, $sformatf("%0d stale packets", model.stale_count));
      for (int c = 0; c < num_cores; c++) expect_captures(c, 2);
    endtask

    // a core joins while its fabric drains slowly, and once more with a drain timeout
    task test_join_slow_drain();
      layout_t next;
      ready_percent = 90;
      tile_knobs[num_cores-1].drain_min = 600;
      tile_knobs[num_cores-1].drain_max = 900;
      start_link();
      layout_now = spread_layout(4'd1, ModeStream, 1'b1, 32, 0);
      layout_now.field[num_cores-1].mode = ModeOff;
      new_streams(layout_now, 3);
      send_config(layout_now);
      send_data(layout_now, streams, 5, 5);

      // width change while the excluded tile runs its own traffic
      set_width(8);
      send_data(layout_now, streams, 5, 5);
      wait_tx_idle();
      next = spread_layout(4'd2, ModeStream, 1'b1, 32, 0);
      streams[num_cores-1] = new(ModeStream, 1'b1);
      streams[num_cores-1].add_patterns(2);
      send_config(next);
      send_data(next, streams, 30, 5);
      stop_all(4'd3);
      finish_model();
      check_registers();
      expect_captures(num_cores - 1, 1);
      expect_restored(num_cores - 1);
    endtask

    task test_join_drain_timeout();
      layout_t next;
      ready_percent = 90;
      tile_knobs[num_cores-1].drain_never = 1'b1;
      start_link();
      layout_now = spread_layout(4'd1, ModeCompare, 1'b1, 24, 0);
      layout_now.field[num_cores-1].mode = ModeOff;
      new_streams(layout_now, 2);
      send_config(layout_now);
      send_data(layout_now, streams, 10, 5);

      // refused: the field passes unchanged for the whole epoch
      next = spread_layout(4'd2, ModeCompare, 1'b1, 24, 0);
      streams[num_cores-1] = new(ModeCompare, 1'b1);
      streams[num_cores-1].add_patterns(2);
      model.refuse_join[num_cores-1] = 1'b1;
      send_config(next);
      send_data(next, streams, 30, 5);
      wait_egress_idle();
      wait_cycles(100);
      // a refused join releases the tile, and a drain that never came holds that release
      model.core[num_cores-1].phase = PhaseRestore;
      check_registers("the refused join");
      model.core[num_cores-1].phase = PhaseIdle;
      require(model.core[num_cores-1].refused, "the join was not refused");

      // the late drain acknowledge completes the handshake, the next join is granted
      tile_knobs[num_cores-1].drain_never = 1'b0;
      model.refuse_join[num_cores-1] = 1'b0;
      wait_cycles(200);
      layout_now = next;
      layout_now.field[num_cores-1].mode = ModeOff;
      layout_now.epoch = 4'd3;
      send_config(layout_now);
      send_data(layout_now, streams, 4, 2);
      wait_tx_idle();
      wait_cycles(100);
      next.epoch = 4'd4;
      streams[num_cores-1] = new(ModeCompare, 1'b1);
      streams[num_cores-1].add_patterns(2);
      send_config(next);
      send_data(next, streams, 100, 5);
      stop_all(4'd5);
      finish_model();
      check_registers();
      expect_captures(num_cores - 1, 1);
      expect_restored(num_cores - 1);
    endtask

    // a core leaves at a pattern boundary, and mid-pattern, then joins again
    task test_leave(bit mid_pattern);
      layout_t next;
      int unsigned extra;
      ready_percent = 70;
      start_link();
      layout_now = empty_layout(4'd1, 4);
      set_field(layout_now, 0, ModeStream, 1'b0, 0, 16);
      set_field(layout_now, num_cores - 1, ModeCompare, 1'b0, 32, 48);
      new_streams(layout_now, 3);
      send_config(layout_now);
      // 38-word patterns in two-word fields end at a frame boundary
      extra = mid_pattern ? 5 : 0;
      streams[num_cores-1].add_patterns(1);
      send_data(layout_now, streams, 57 + extra, 4);
      next = layout_now;
      next.epoch = 4'd2;
      next.field[num_cores-1].mode = ModeOff;
      send_config(next);
      send_data(next, streams, 10, 5);
      wait_tx_idle();
      wait_cycles(300);
      expect_restored(num_cores - 1);

      // rejoin starts a new pattern count
      layout_now = next;
      next = layout_now;
      next.epoch = 4'd3;
      set_field(next, num_cores - 1, ModeStream, 1'b1, 64, 32);
      streams[num_cores-1] = new(ModeStream, 1'b1);
      streams[num_cores-1].add_patterns(2);
      send_config(next);
      send_data(next, streams, 40, 5);
      stop_all(4'd4);
      finish_model();
      check_registers();
      expect_captures(num_cores - 1, mid_pattern ? 3 : 4);
      expect_restored(num_cores - 1);
    endtask

    // one core's OCC never answers, the other core's traffic is checked bit for bit
    task test_occ_dead();
      ready_percent = 90;
      tile_knobs[num_cores-1].occ_dead = 1'b1;
      model.core[num_cores-1].capture_dead = 1'b1;
      start_link();
      layout_now = spread_layout(4'd1, ModeStream, 1'b0, 32, 0);
      layout_now.field[0].mode = ModeCompare;
      layout_now.field[0].width = 48;
      for (int c = 1; c < num_cores; c++) layout_now.field[c].offset += 16;
      layout_now.frame_words = (layout_now.field[num_cores-1].offset + 32 + 31) / 32;
      new_streams(layout_now, 3);
      send_config(layout_now);
      send_data(layout_now, streams, 40, 4);
      wait_egress_idle(200000);
      wait_cycles(100);
      check_registers();
      require(model.core[num_cores-1].occ_timeout, "no capture timeout was predicted");

      // the late acknowledge completes the handshake and the tile is restored
      tile_knobs[num_cores-1].occ_dead = 1'b0;
      stop_all(4'd2);
      finish_model();
      check_registers();
      expect_captures(0, 2);
      expect_restored(num_cores - 1);
    endtask

    // random layouts, widths and backpressure from the seed. With +inject=N a CONFIG packet
    // and each DATA packet get a CRC or header error with N percent, and the model judges them.
    task test_random_layouts();
      layout_t next;
      int unsigned offset;
      int unsigned size;
      int unsigned epochs;
      int unsigned inject;
      int unsigned injected;
      bit [3:0] epoch;
      bit any;
      if (!$value$plusargs("inject=%d", inject)) inject = 0;
      if (!$value$plusargs("epochs=%d", epochs)) epochs = 6;
      injected = 0;
      epoch = 4'd0;
      start_link();
      for (int e = 0; e < epochs; e++) begin
        ready_percent = random_range(30, 100);
        valid_percent = random_range(50, 100);
        epoch = (epoch % 7) + 1;
        next = empty_layout(epoch, 1);
        offset = random_range(0, 40);
        any = 1'b0;
        for (int c = 0; c < num_cores; c++) begin
          if (($urandom % 4) == 0 && !(c == num_cores - 1 && !any)) continue;
          any = 1'b1;
          if ($urandom % 2) begin
            size = 8 * random_range(1, 8);
            set_field(next, c, ModeStream, $urandom % 2, offset, size);
          end else begin
            size = 24 * random_range(1, 6);
            set_field(next, c, ModeCompare, $urandom % 2, offset, size);
          end
          offset += size + random_range(0, 20);
        end
        next.frame_words = (offset + 31) / 32 + random_range(0, 2);
        for (int c = 0; c < num_cores; c++) begin
          if (next.field[c].mode == ModeOff) continue;
          if (e == 0 || streams[c] == null || layout_now.field[c].mode != next.field[c].mode ||
              layout_now.field[c].reload != next.field[c].reload) begin
            streams[c] = new(next.field[c].mode, next.field[c].reload);
          end
          streams[c].add_words(random_range(40, 120));
        end
        set_width((($urandom % 3) == 0) ? 8 : (($urandom % 2) == 0) ? 16 : 32);
        if (inject == 0) begin
          send_config(next);
          send_data(next, streams, frames_for(next, num_cores, streams), random_range(1, 6));
        end else begin
          if (($urandom % 100) < inject) begin
            injected++;
            if ($urandom % 2) send_config(next, 1'b1);
            else send_config_broken(next);
          end else begin
            send_config(next);
          end
          send_data_injected(next, streams, frames_for(next, num_cores, streams),
                             random_range(1, 6), inject, injected);
        end
        for (int c = 0; c < num_cores; c++) begin
          if (streams[c] != null) streams[c].words.delete();
        end
        layout_now = next;
      end
      set_width(32);
      if (inject > 0) check_chains_now("before the cores leave");
      stop_all((epoch % 7) + 1);
      finish_model();
      check_registers();
      if (inject > 0) begin
        check_loss_registers("end");
        $display("%s: %0d errors injected, %0d stale packets, %0d applies, %0d losses, %0d retired, %0d dropped",
                 test_name, injected, model.stale_count, model.applies, model.losses,
                 model.retirements, model.drops);
        require(injected > 0, "no error was injected");
        require(model.applies > 1, "no layout after the first was applied");
      end
    endtask

    // pattern sets from the pattern tool, checked against the file and the model
    task test_pattern_sets();
      pattern_set_t sets[MaxCores];
      string path;
      bit present[MaxCores];
      int unsigned offset;
      int unsigned size;
      int unsigned cared;
      int unsigned wrong;
      int unsigned bit_index;
      bit any;
      any = 1'b0;
      offset = 0;
      layout_now = empty_layout(4'd1, 1);
      for (int c = 0; c < num_cores; c++) begin
        present[c] = $value$plusargs($sformatf("patterns%0d=%%s", c), path);
        if (!present[c]) continue;
        if (!read_pattern_set(path, sets[c])) present[c] = 1'b0;
        if (!present[c]) continue;
        any = 1'b1;
        size = (sets[c].mode == ModeCompare) ? 72 : 32;
        set_field(layout_now, c, sets[c].mode, sets[c].reload, offset, size);
        offset += size + 8;
      end
      for (int c = 0; c < num_cores; c++) begin
        if (present[c]) tile_knobs[c].xheavy = sets[c].xheavy;
      end
      if (!any) begin
        check_fail("no pattern set given (+patternsN=FILE)");
        return;
      end
      layout_now.frame_words = (offset + 31) / 32;
      keep_actual = 1'b1;
      ready_percent = 80;
      start_link();
      for (int c = 0; c < num_cores; c++) begin
        streams[c] = new(present[c] ? sets[c].mode : ModeStream, present[c] ? sets[c].reload : 1'b0);
        if (present[c]) foreach (sets[c].in_word[i]) streams[c].words.push_back(sets[c].in_word[i]);
      end
      send_config(layout_now);
      send_data(layout_now, streams, frames_for(layout_now, num_cores, streams), 6);
      stop_all(4'd2);
      finish_model();
      check_registers();
      for (int c = 0; c < num_cores; c++) begin
        if (!present[c]) continue;
        size = word_bits(sets[c].mode);
        cared = 0;
        wrong = 0;
        foreach (sets[c].out_word[i]) begin
          for (int b = 0; b < size; b++) begin
            bit_index = i * size + b;
            if (!sets[c].care[i][b]) continue;
            cared++;
            if (bit_index >= actual_out[c].size()) wrong++;
            else if (actual_out[c][bit_index] != sets[c].out_word[i][b]) begin
              if (wrong < 5) begin
                check_fail($sformatf("core %0d pattern word %0d bit %0d: file %0b, egress %0b", c,
                                     i, b, sets[c].out_word[i][b], actual_out[c][bit_index]));
              end
              wrong++;
            end
          end
        end
        $display("core %0d: %0d pattern words, %0d cared out bits compared with the file, %0d wrong",
                 c, sets[c].in_word.size(), cared, wrong);
        require(cared > 0, $sformatf("core %0d: no cared bit compared", c));
        if (wrong > 0) check_fail($sformatf("core %0d: %0d cared bits differ from the file", c, wrong));
      end
    endtask

    // register map: identity, reset values, refused and unmapped accesses
    task test_registers();
      bit [31:0] data;
      start_link();
      apb_expect(RegId, 32'hC0E5_0100 | num_cores, 32'hFFFF_FFFF, "ID");
      apb_expect(RegWidth, 32'h2, 32'hFFFF_FFFF, "WIDTH reset value");
      apb_write(RegWidth, 32'h3, 1'b1);
      apb_expect(RegWidth, 32'h2, 32'hFFFF_FFFF, "WIDTH after a refused write");
      apb_write(RegWidth, 32'h1);
      apb_expect(RegWidth, 32'h1, 32'hFFFF_FFFF, "WIDTH");
      apb_write(RegWidth, 32'h2);
      apb_write(RegId, 32'h1234_5678);
      apb_expect(RegId, 32'hC0E5_0100 | num_cores, 32'hFFFF_FFFF, "ID after a write");
      apb_read(13'h034, data, 1'b1);
      apb_read(13'h3FC, data, 1'b1);
      apb_read(13'h006, data, 1'b1);
      apb_write(13'h0FC, 32'h1, 1'b1);
      apb_read(RegCoreBase + 13'h050, data, 1'b1);
      apb_read(RegCoreBase + RegAddrW'(num_cores * 'h100), data, 1'b1);
      for (int c = 0; c < num_cores; c++) begin
        apb_expect(RegCoreBase + RegAddrW'(c * 'h100) + CoreSettle, 32'h2, 32'hFFFF_FFFF,
                   $sformatf("CORE_SETTLE(%0d) reset value", c));
      end
      apb_write(RegIrqEn, 32'h0000_00A5);
      apb_expect(RegIrqEn, 32'h0000_00A5, 32'hFFFF_FFFF, "IRQ_EN");
      apb_write(RegIrqEn, 32'h0);

      // a little traffic so the scoreboard has words to judge
      layout_now = spread_layout(4'd1, ModeStream, 1'b0, 8, 0);
      new_streams(layout_now, 1);
      send_config(layout_now);
      send_data(layout_now, streams, frames_for(layout_now, num_cores, streams), 8);
      stop_all(4'd2);
      finish_model();
      check_registers();
    endtask

    `include "tb_perf_tests.svh"

    // every core in stream mode at full width
    task test_smoke();
      start_link();
      layout_now = spread_layout(4'd1, ModeStream, 1'b0, 16, 0);
      new_streams(layout_now, 2);
      send_config(layout_now);
      send_data(layout_now, streams, frames_for(layout_now, num_cores, streams), 8);
      stop_all(4'd2);
      finish_model();
      check_registers();
      for (int c = 0; c < num_cores; c++) expect_captures(c, 2);
    endtask

    `include "tb_reset_tests.svh"

    `include "tb_xing_tests.svh"

    `include "tb_lbist_tests.svh"

    `include "tb_launch_tests.svh"

    `include "tb_mutant_tests.svh"

    `include "tb_epoch_tests.svh"
    `include "tb_tile_fault_tests.svh"
    `include "tb_tile_state_tests.svh"
    `include "tb_cover_tests.svh"
    `include "tb_probe_tests.svh"

    `include "tb_net_tests.svh"
    `include "tb_rejoin_tests.svh"
    `include "tb_config_rules_tests.svh"

    task run_test();
      case (test_name)
        "smoke": test_smoke();
        "stream_widths": test_stream_widths();
        "compare_widths": test_compare_widths();
        "split_fields": test_split_fields();
        "xheavy_compare": test_xheavy_compare();
        "crc_errors": test_crc_errors();
        "config_rules": test_config_rules();
        "header_resync": test_header_resync();
        "stale_config": test_stale_config();
        "join_slow_drain": test_join_slow_drain();
        "join_drain_timeout": test_join_drain_timeout();
        "leave_boundary": test_leave(1'b0);
        "leave_mid_pattern": test_leave(1'b1);
        "occ_dead": test_occ_dead();
        "random_layouts": test_random_layouts();
        "pattern_sets": test_pattern_sets();
        "reset_bus": test_reset_bus(1'b0);
        "reset_bus_capture": test_reset_bus(1'b1);
        "reset_apb": test_reset_apb();
        "reset_tile_ctl": test_reset_tile_ctl();
        "reset_bus_mid_cycle": test_reset_bus_mid_cycle();
        "second_test_ring": test_second_test_ring();
        "first_config_reset_epoch": test_first_config_reset_epoch();
        "late_acks": test_late_acks();
        "tile_ctl_reset_mid_test": test_tile_ctl_reset_mid_test();
        "disagree_fault": test_disagree_fault();
        "registers": test_registers();
        "payload_share": test_payload_share(1'b1);
        "payload_share_noreload": test_payload_share(1'b0);
        "reconfig_gap": test_reconfig_gap();
        "full_rate_widest": test_full_rate_widest();
        "end_empty_data": test_end_empty_data();
        "width_change_excluded": test_width_change_excluded();
        "stale_config_16": test_stale_config_16();
        "lbist_signature": test_lbist_signature();
        "lbist_mixed": test_lbist_mixed();
        "lbist_final_drop": test_lbist_final_drop();
        "timeout_drain": test_timeout_join(TimeoutDrain);
        "timeout_iso": test_timeout_join(TimeoutIso);
        "timeout_reset": test_timeout_reset();
        "timeout_occ": test_timeout_occ();
        "timeout_refused_write": test_timeout_refused_write();
        "timeout_write_running": test_timeout_write_running();
        "timeout_params": test_timeout_params();
        "stray_ack_status": test_stray_ack_status();
        "capture_refused_status": test_capture_refused_status();
        "restore_phase_poll": test_restore_phase_poll();
        "fail_clear_error_wait": test_fail_clear_error_wait();
        "owner_race": test_owner_race();
        "diag_log": test_diag_log();
        "egress_stall_responses": test_egress_stall_responses();
        "tile_ctl_reset_lbist_capture": test_tile_ctl_reset_lbist_capture();
        "tile_ctl_reset_ack_timeout": test_tile_ctl_reset_ack_timeout();
        "launch_basic": test_launch_basic();
        "launch_refusals": test_launch_refusals();
        "launch_race": test_launch_race();
        "epoch_lost_replacement": test_epoch_lost_replacement();
        "epoch_active_config": test_epoch_active_config();
        "epoch_lost_wraps_active": test_epoch_lost_wraps_active();
        "epoch_header_sync": test_epoch_header_sync();
        "epoch_launch_loss": test_epoch_launch_loss();
        "epoch_launch_race_loss": test_epoch_launch_race_loss();
        "epoch_dropped_join": test_epoch_dropped_join();
        "first_access": test_first_access();
        "iso_ack_glitch": test_iso_ack_glitch();
        "drain_timeout_queued": test_drain_timeout_queued();
        "sweep_bus_reset_capture": test_capture_reset_sweep(1'b0);
        "sweep_tile_ctl_reset_capture": test_capture_reset_sweep(1'b1);
        "iso_ack_drop_shift": test_iso_ack_drop_shift();
        "iso_ack_stuck_join": test_iso_ack_stuck_join();
        "sweep_bus_reset_steps": test_reset_step_sweep(1'b0);
        "sweep_tile_ctl_reset_steps": test_reset_step_sweep(1'b1);
        "drain_ack_stuck_join": test_drain_ack_stuck_join();
        "drain_ack_lost_permit": test_drain_ack_lost_permit();
        "tile_rst_ack_stray": test_tile_rst_ack_stray();
        "occ_ack_stray": test_occ_ack_stray();
        "byte_fields": test_byte_fields();
        "launch_backpressure": test_launch_backpressure();
        "join_withdrawn": test_join_withdrawn();
        "quiesce_timeout": test_quiesce_timeout();
        "lbist_tile_refused": test_lbist_tile_refused();
        "probe_traffic": test_probe(0);
        "probe_compare_stall": test_probe(1);
        "probe_resets": test_probe(2);
        "probe_settle_race": test_probe_settle_race();
        "probe_settle_lower": test_probe_settle_lower();
        "probe_width_split": test_probe_width_split();
        "probe_width_backlog": test_probe_width_backlog();
        "probe_width_header": test_probe_width_header();
        "rejoin_stale_permit": test_rejoin_stale_permit(1'b0);
        "rejoin_stale_permit_wide": test_rejoin_stale_permit(1'b1);
        "rejoin_random": test_rejoin_random();
        default: check_fail($sformatf("unknown test %s", test_name));
      endcase
      end_test();
    endtask
  endclass

endpackage

    // configuration staging and launch

    localparam bit [RegAddrW-1:0] RegStageEpoch = 13'h100;
    localparam bit [RegAddrW-1:0] RegStageFrame = 13'h104;
    localparam bit [RegAddrW-1:0] RegLaunch = 13'h108;
    localparam bit [RegAddrW-1:0] RegLaunchStatus = 13'h10C;
    localparam bit [RegAddrW-1:0] RegStageRecord = 13'h140;
    localparam bit [31:0] LaunchStart = 32'h1;
    localparam bit [31:0] LaunchAppend = 32'h2;
    localparam bit [31:0] StatusOutstanding = 32'h1;
    localparam bit [31:0] StatusAccepted = 32'h2;
    localparam bit [31:0] StatusRefused = 32'h4;

    int unsigned launch_checks;

    task launch_expect(input bit [RegAddrW-1:0] address, input bit [31:0] expected,
                       input bit [31:0] care, input string what);
      apb_expect(address, expected, care, what);
      launch_checks++;
    endtask

    task launch_write(input bit [RegAddrW-1:0] address, input bit [31:0] data,
                      input bit expect_error);
      apb_write(address, data, expect_error);
      launch_checks++;
    endtask

    // the staged record of an off core is all zero
    function bit [31:0] stage_record(int unsigned core, layout_t layout);
      if (layout.field[core].mode == ModeOff) return 32'h0;
      return config_record(core, layout.field[core]);
    endfunction

    task stage_layout(layout_t layout);
      apb_write(RegStageEpoch, 32'(layout.epoch[2:0]));
      apb_write(RegStageFrame, 32'(layout.frame_words - 1));
      for (int c = 0; c < num_cores; c++) begin
        apb_write(RegStageRecord + RegAddrW'(4 * c), stage_record(c, layout));
      end
    endtask

    task expect_staged(layout_t layout, string what);
      bit [31:0] record;
      launch_expect(RegStageEpoch, 32'(layout.epoch[2:0]), 32'h7, {what, " STAGE_EPOCH"});
      launch_expect(RegStageFrame, 32'(layout.frame_words - 1), 32'h1FF,
                    {what, " STAGE_FRAME"});
      for (int c = 0; c < num_cores; c++) begin
        record = stage_record(c, layout);
        record[31:27] = c;
        launch_expect(RegStageRecord + RegAddrW'(4 * c), record, 32'hFF3F_FFFF,
                      $sformatf("%s STAGE_RECORD(%0d)", what, c));
      end
    endtask

    // the words the launch unit is expected to build from the staged layout
    function void launch_words(ref bit [31:0] words[$], input layout_t layout, input bit append);
      config_packet(words, layout, num_cores);
      if (append) words.push_back(data_header(layout.epoch, layout.frame_words, 0));
    endfunction

    task wait_launch_done(input string what);
      bit [31:0] status;
      int unsigned polls;
      polls = 0;
      do begin
        apb_read(RegLaunchStatus, status);
        polls++;
      end while (status[0] && polls < 200);
      if (status[0]) check_fail($sformatf("%s: launch still outstanding", what));
      launch_checks++;
    endtask

    // launch from an idle tester, the model takes the launched words in the same place
    task launch_now(layout_t layout, bit append, string what);
      bit [31:0] words[$];
      bit [31:0] expected;
      wait_tx_idle();
      launch_words(words, layout, append);
      launch_write(RegLaunch, LaunchStart | (append ? LaunchAppend : 32'h0), 1'b0);
      expected = model.launch(words);
      wait_launch_done(what);
      launch_expect(RegLaunchStatus, expected, 32'hF, {what, " LAUNCH_STATUS"});
    endtask

    // The empty DATA header applies the layout at node 0 only once every joining core has its
    // permit, which can come after LAUNCH_STATUS has settled.
    task wait_epoch_active(bit [3:0] epoch, string what);
      bit [31:0] value;
      int unsigned polls;
      polls = 0;
      do begin
        apb_read(RegEpoch, value);
        polls++;
      end while (!(value[4] && value[3:0] == epoch) && polls < 200);
      if (!(value[4] && value[3:0] == epoch)) begin
        check_fail($sformatf("%s: EPOCH %h, epoch %h never active", what, value, epoch));
      end
      launch_checks++;
    endtask

    task expect_launch_registers(string what);
      bit [31:0] errors;
      errors = model.err_register();
      launch_expect(RegEpoch, model.epoch_register(), 32'hFFFF_FFFF, {what, " EPOCH"});
      launch_expect(RegErr, errors, 32'hFFFF_FFFF, {what, " ERR"});
    endtask

    task clear_launch_refused();
      apb_write(RegErr, 32'h1 << ErrLaunchRefused);
      model.launch_refused = 1'b0;
    endtask

    // both cores in stream mode, or compare mode on core 0 when asked
    function layout_t launch_layout(bit [3:0] epoch, int unsigned width, bit compare0);
      layout_t layout;
      layout = spread_layout(epoch, ModeStream, 1'b0, width, 8);
      if (compare0) begin
        layout.field[0].mode = ModeCompare;
        layout.field[0].width = 48;
        for (int c = 1; c < num_cores; c++) layout.field[c].offset = 56 + (c - 1) * (width + 8);
        layout.frame_words = (layout.field[num_cores-1].offset + width + 31) / 32;
      end
      return layout;
    endfunction

    task end_launch_test();
      $display("%s: %0d register checks", test_name, launch_checks);
      require(launch_checks > 0, "no register was checked");
      require(model.applies > 0, "no layout was applied");
    endtask

    // stage, launch with the empty DATA packet, run the launched epoch, then replace it
    task test_launch_basic();
      layout_t launched;
      layout_t next;
      int unsigned seen;
      ready_percent = 80;
      valid_percent = 90;
      launch_checks = 0;
      start_link();
      launch_expect(RegLaunchStatus, 32'h0, 32'hF, "LAUNCH_STATUS reset value");
      launched = launch_layout(4'hB, 32, 1'b1);
      stage_layout(launched);
      expect_staged(launched, "staged");

      wait_egress_idle();
      seen = words_checked;
      launch_now(launched, 1'b1, "launch 0xB");
      require(model.active.valid && model.active.epoch == 4'hB, "launched layout not active");
      wait_epoch_active(4'hB, "after launch");
      expect_launch_registers("after launch");
      wait_cycles(200);
      require(words_checked == seen && model.entries.size() == 0,
              "the egress carried a launched word");
      launch_checks++;

      new_streams(launched, 3);
      send_data(launched, streams, frames_for(launched, num_cores, streams), 4);
      wait_egress_idle();
      expect_launch_registers("launched epoch run");

      // a stream layout replaces the launched one
      next = spread_layout(4'd1, ModeStream, 1'b0, 24, 0);
      for (int c = 0; c < num_cores; c++) begin
        if (launched.field[c].mode != next.field[c].mode ||
            launched.field[c].reload != next.field[c].reload) begin
          streams[c] = new(next.field[c].mode, next.field[c].reload);
        end
        streams[c].words.delete();
        streams[c].add_patterns(2);
      end
      send_config(next);
      wait_tx_idle();
      wait_cycles(100);
      expect_launch_registers("stream config pending");
      send_data(next, streams, frames_for(next, num_cores, streams), 4);
      stop_all(4'd2);
      finish_model();
      check_registers();
      expect_launch_registers("end");
      for (int c = 0; c < num_cores; c++) expect_restored(c);
      end_launch_test();
    endtask

    task test_launch_refusals();
      layout_t stream_a;
      layout_t stream_b;
      layout_t launched;
      layout_t later;
      layout_t ignored;
      int unsigned queued;
      bit [31:0] words[$];
      bit [31:0] expected;
      ready_percent = 85;
      valid_percent = 90;
      launch_checks = 0;
      start_link();
      stream_a = spread_layout(4'd1, ModeStream, 1'b0, 32, 0);
      new_streams(stream_a, 2);
      send_config(stream_a);
      send_data(stream_a, streams, frames_for(stream_a, num_cores, streams), 4);

      // a tester CONFIG is pending, the launch is refused and the tester layout applies
      stream_b = spread_layout(4'd2, ModeStream, 1'b0, 16, 16);
      send_config(stream_b);
      launched = launch_layout(4'hD, 24, 1'b0);
      stage_layout(launched);
      launch_now(launched, 1'b1, "launch over a pending CONFIG");
      require(model.launch_refused, "the launch over a pending CONFIG was not refused");
      expect_launch_registers("refused over pending");
      for (int c = 0; c < num_cores; c++) streams[c].add_patterns(2);
      send_data(stream_b, streams, frames_for(stream_b, num_cores, streams), 4);
      wait_egress_idle();
      expect_launch_registers("tester layout applied");
      clear_launch_refused();
      expect_launch_registers("ERR bit 10 cleared");

      // accepted from a clean state, then refused with the active epoch
      launch_now(launched, 1'b1, "launch 0xD");
      for (int c = 0; c < num_cores; c++) streams[c].add_patterns(2);
      send_data(launched, streams, frames_for(launched, num_cores, streams), 4);
      wait_egress_idle();
      expect_launch_registers("launched epoch run");
      launch_now(launched, 1'b1, "launch with the active epoch");
      require(model.launch_refused, "the launch with the active epoch was not refused");
      expect_launch_registers("refused with the active epoch");
      clear_launch_refused();

      // a launch held behind a slow packet, a second LAUNCH and staging writes meanwhile
      later = launch_layout(4'hE, 32, 1'b1);
      stage_layout(later);
      for (int c = 0; c < num_cores; c++) streams[c].add_patterns(3);
      valid_percent = 3;
      send_data(launched, streams, frames_for(launched, num_cores, streams), 64);
      queued = tx_queue.size();
      require(queued >= 60, $sformatf("the slow packet has only %0d words", queued));
      while (tx_queue.size() > queued / 2) wait_cycles(1);
      launch_write(RegLaunch, LaunchStart | LaunchAppend, 1'b0);
      launch_expect(RegLaunchStatus, StatusOutstanding, 32'h1, "outstanding behind a packet");
      launch_write(RegLaunch, LaunchStart | LaunchAppend, 1'b1);
      model.launch_refused = 1'b1;
      ignored = launch_layout(4'h9, 8, 1'b0);
      launch_write(RegStageEpoch, 32'h1, 1'b1);
      launch_write(RegStageFrame, 32'(ignored.frame_words - 1), 1'b1);
      for (int c = 0; c < num_cores; c++) begin
        launch_write(RegStageRecord + RegAddrW'(4 * c), stage_record(c, ignored), 1'b1);
      end
      launch_write(RegLaunch, 32'h0, 1'b1);
      require(tx_queue.size() > 0, "the packet ended before the refused writes were done");
      expect_staged(later, "during the launch");
      launch_expect(RegLaunchStatus, StatusOutstanding, 32'h1, "still outstanding");
      launch_expect(RegErr, 32'h1 << ErrLaunchRefused, 32'h1 << ErrLaunchRefused,
                    "ERR bit 10 after the second LAUNCH");
      wait_tx_idle();
      words.delete();
      launch_words(words, later, 1'b1);
      expected = model.launch(words);
      wait_launch_done("held launch");
      launch_expect(RegLaunchStatus, expected, 32'hF, "held launch LAUNCH_STATUS");
      require(expected == StatusAccepted, "the held launch was not expected to be accepted");
      expect_launch_registers("held launch");
      valid_percent = 90;

      // the held launch used the values it found
      for (int c = 0; c < num_cores; c++) begin
        if (later.field[c].mode != launched.field[c].mode ||
            later.field[c].reload != launched.field[c].reload) begin
          streams[c] = new(later.field[c].mode, later.field[c].reload);
        end
        streams[c].words.delete();
        streams[c].add_patterns(2);
      end
      send_data(later, streams, frames_for(later, num_cores, streams), 4);
      stop_all(4'd3);
      finish_model();
      check_registers();
      expect_launch_registers("end");
      end_launch_test();
    endtask

    // a LAUNCH written inside a stream CONFIG at each offset, and just before one
    task test_launch_race();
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
      launch_checks = 0;
      start_link();
      tester = spread_layout(4'd1, ModeStream, 1'b0, 32, 0);
      new_streams(tester, 2);
      send_config(tester);
      send_data(tester, streams, frames_for(tester, num_cores, streams), 4);
      launched = launch_layout(4'hA, 16, 1'b0);
      stage_layout(launched);
      epoch = 4'd1;

      // the tester stops after offset words of the CONFIG while the LAUNCH is written
      words.delete();
      config_packet(words, tester, num_cores);
      for (int offset = 1; offset < words.size(); offset++) begin
        epoch = (epoch % 7) + 1;
        tester = spread_layout(epoch, ModeStream, 1'b0, (offset % 2) ? 24 : 32, 8);
        words.delete();
        config_packet(words, tester, num_cores);
        head.delete();
        tail.delete();
        foreach (words[i]) begin
          if (i < offset) head.push_back(words[i]);
          else tail.push_back(words[i]);
        end
        send_words(head);
        wait_tx_idle();
        wait_cycles(20);
        launch_write(RegLaunch, LaunchStart | LaunchAppend, 1'b0);
        launch_expect(RegLaunchStatus, StatusOutstanding, 32'h1,
                      $sformatf("offset %0d: outstanding inside the CONFIG", offset));
        send_words(tail);
        wait_tx_idle();
        launched_packet.delete();
        launch_words(launched_packet, launched, 1'b1);
        expected = model.launch(launched_packet);
        wait_launch_done($sformatf("offset %0d", offset));
        launch_expect(RegLaunchStatus, expected, 32'hF,
                      $sformatf("offset %0d: LAUNCH_STATUS", offset));
        require(expected == StatusRefused, "a launch inside a CONFIG was expected to be refused");
        expect_launch_registers($sformatf("offset %0d", offset));
        for (int c = 0; c < num_cores; c++) streams[c].add_patterns(1);
        send_data(tester, streams, frames_for(tester, num_cores, streams), 4);
        wait_egress_idle();
        expect_launch_registers($sformatf("offset %0d: tester layout applied", offset));
        clear_launch_refused();
      end

      // the launch goes first, the stream CONFIG then replaces the launched pending set
      wait_tx_idle();
      wait_cycles(20);
      launched_packet.delete();
      launch_words(launched_packet, launched, 1'b0);
      launch_write(RegLaunch, LaunchStart, 1'b0);
      expected = model.launch(launched_packet);
      epoch = (epoch % 7) + 1;
      tester = spread_layout(epoch, ModeStream, 1'b0, 16, 0);
      send_config(tester);
      wait_launch_done("launch before a CONFIG");
      launch_expect(RegLaunchStatus, expected, 32'hF, "launch before a CONFIG LAUNCH_STATUS");
      require(expected == StatusAccepted, "the launch before a CONFIG was not expected to go first");
      wait_tx_idle();
      wait_cycles(100);
      expect_launch_registers("stream CONFIG over a launched pending set");

      // DATA of the replaced launched epoch is stale, the tester epoch applies
      for (int c = 0; c < num_cores; c++) streams[c].add_patterns(1);
      send_data(launched, streams, 1, 1);
      for (int c = 0; c < num_cores; c++) streams[c].words.delete();
      for (int c = 0; c < num_cores; c++) streams[c].add_patterns(2);
      send_data(tester, streams, frames_for(tester, num_cores, streams), 4);
      stop_all((epoch % 7) + 1);
      finish_model();
      check_registers();
      expect_launch_registers("end");
      end_launch_test();
    endtask

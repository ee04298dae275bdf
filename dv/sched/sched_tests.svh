  // directed and random tests

  function automatic int unsigned other_tile(int unsigned tile);
    return (tile + 1) % NumTiles;
  endfunction

  // stream, write, check and end, for a quick passing run
  function automatic sched_program plain_program(int unsigned tile);
    sched_program program_words;
    program_words = new();
    program_words.stream(good_image(tile, 4'h2, 2, 4).words.size(), place(good_image(tile, 4'h2, 2, 4)));
    program_words.write(16'h0404, 32'h0000_0001, 1'b1);
    program_words.check(16'h0404, 32'h0000_0001, 32'h0000_0001, 1'b1);
    program_words.end_cmd();
    return program_words;
  endfunction

  task automatic passing_run(int unsigned tile);
    sched_prediction prediction;
    load_program(tile, plain_program(tile));
    run_one(tile, prediction);
    expect_result(prediction, ResultPass, ErrNone, "passing run");
  endtask

  task automatic test_smoke();
    setup_defaults();
    passing_run(0);
    passing_run(NumTiles - 1);
  endtask

  task automatic test_registers();
    logic [31:0] data;
    logic [63:0] value;
    logic [11:0] rw[$];
    bit error;
    foreach (idle_pin[t]) idle_pin[t] = 0;
    wait_cycles(4);

    // reset values, and every unmapped address
    for (int addr = 0; addr < 12'h300; addr += 4) reg_expect(12'(addr), "reset value");
    rw = {12'h001, 12'h002, 12'h003, 12'h106, 12'h05C, 12'h080, 12'h0FC, 12'h800, 12'hFFC};
    rw.push_back(tile_reg(NumTiles, TileProg));
    rw.push_back(tile_reg(NumTiles, TileResult));
    foreach (rw[i]) begin
      reg_read(rw[i], data);
      reg_write(rw[i], 32'hFFFF_FFFF);
    end

    // read and write registers
    rw = {RegIrqEnable, RegPrescale, RegGrace, RegTileStride, RegEpochAddr, RegReturnTimeout, RegPollTimeout,
          RegApbTimeout};
    for (int t = 0; t < NumTiles; t++) begin
      rw.push_back(tile_reg(t, TileProg));
      rw.push_back(tile_reg(t, TilePeriod));
    end
    repeat (2) begin
      foreach (rw[i]) begin
        value = rng.next();
        reg_write(rw[i], value[31:0]);
      end
      foreach (rw[i]) reg_expect(rw[i], "read back");
    end

    // read-only and clearing registers keep their values
    rw = {RegId, RegDue, RegRunCount, RegPassCount, RegLogCount, RegHold, RegOverdue, RegIrqStatus, RegStatus,
          RegLogBase, RegLogBase + 12'h4, tile_reg(0, TileResult)};
    foreach (rw[k]) begin
      reg_write(rw[k], 32'hFFFF_FFFF);
      reg_expect(rw[k], "after a write of ones");
    end
    reg_write(RegCtrl, 32'h0000_000F);
    reg_expect(RegCtrl, "CTRL");
    reg_write(RegCtrl, 32'h0000_0000);
    reg_expect(RegCtrl, "CTRL");
    reg_write(tile_reg(0, TileCtrl), 32'hFFFF_FFFF);
    reg_expect(tile_reg(0, TileCtrl), "TILE_CTRL");
    reg_write(tile_reg(0, TileCtrl), 32'h0);

    // run-now requests stay pending while no tile is idle
    reg_write(RegRunNow, 32'hFFFF_FFFF);
    wait_cycles(8);
    reg_expect(RegRunNow, "RUN_NOW");
    reg_expect(RegStatus, "STATUS");

    // then every tile runs once, in order
    for (int t = 0; t < NumTiles; t++) begin
      sched_program program_words;
      program_words = new();
      program_words.end_cmd();
      reg_write(tile_reg(t, TileProg), prog_addr(t));
      load_program(t, program_words);
    end
    reg_write(RegEpochAddr, EpochReg);
    reg_write(RegReturnTimeout, 300);
    foreach (idle_pin[t]) idle_pin[t] = 1;
    wait_runs_done(NumTiles);
    wait_cycles(4);
    reg_expect(RegRunNow, "RUN_NOW");
    reg_expect(RegRunCount, "RUN_CNT");
    reg_expect(RegPassCount, "PASS_CNT");
    reg_expect(RegStatus, "STATUS");
    for (int t = 0; t < NumTiles; t++) reg_expect(tile_reg(t, TileResult), "RESULT");
    reg_read(RegId, data);
    expect_word("ID", data, {16'hC0E6, 8'h01, 8'(NumTiles)});
  endtask

  task automatic test_commands();
    sched_program program_words;
    sched_prediction prediction;
    sched_image second;
    logic [31:0] records[$];
    logic [31:0] payload[$];
    int unsigned tile;
    logic [15:0] stride;
    logic [31:0] offset;
    setup_defaults();
    stride = 16'h0140;
    reg_write(RegTileStride, stride);
    for (int k = 0; k < 3; k++) begin
      tile = k == 0 ? 1 : k == 1 ? NumTiles / 2 : NumTiles - 1;
      offset = tile * stride;
      net.regs[16'h0404 + offset[15:0]] = 32'h0000_0004;
      net.script[16'h0404 + offset[15:0]] = {32'h0000_0001, 32'h0000_0002};
      net.regs[16'h0408] = 32'hA5A5_0000;

      second = new();
      records.delete();
      records.push_back(record_for(0));
      second.config_packet(4'h2, records);
      random_payload(payload, 6);
      second.data_packet(4'h2, 3, payload);
      random_payload(payload, 4);
      second.data_packet(4'h5, 4, payload);

      program_words = new();
      program_words.write(16'h0010, 32'h0000_0020);
      program_words.write(16'h0400, 32'h1234_5678, 1'b1);
      program_words.check(16'h0400, 32'hFFFF_0000, 32'h1234_FFFF, 1'b1);
      program_words.check(16'h0010, 32'hFFFF_FFFF, 32'h0000_0020);
      program_words.poll(16'h0404, 32'h0000_0007, 32'h0000_0004, 1'b1);
      program_words.wait_ticks(2);
      program_words.stream(good_image(tile, 4'h5, 3, 4).words.size(), place(good_image(tile, 4'h5, 3, 4)));
      program_words.stream(second.words.size(), place(second), 1'b1);
      program_words.stream(0, 32'h0000_0000);
      program_words.poll(16'h0408, 32'hFFFF_0000, 32'hA5A5_1234, 1'b0, 1'b1);
      program_words.wait_ticks(0);
      program_words.end_cmd();
      load_program(tile, program_words);
      run_one(tile, prediction);
      expect_result(prediction, ResultPass, ErrNone, "every command");
    end
  endtask

  task automatic test_wait_ticks();
    sched_program program_words;
    sched_prediction prediction;
    int unsigned seen_ticks;
    setup_defaults();
    reg_write(RegPrescale, 63);
    wait_cycles(500);
    for (int k = 0; k < 3; k++) begin
      int unsigned ticks_wanted;
      ticks_wanted = k == 0 ? 1 : k == 1 ? 3 : 7;
      program_words = new();
      program_words.write(16'h0020, 32'h1);
      program_words.wait_ticks(ticks_wanted);
      program_words.write(16'h0024, 32'h2);
      program_words.end_cmd();
      load_program(0, program_words);
      run_one(0, prediction);
      expect_result(prediction, ResultPass, ErrNone, "wait");
      seen_ticks = 0;
      foreach (tick_cycles[i]) if (tick_cycles[i] > run_apb[1].finish && tick_cycles[i] < run_apb[2].start) seen_ticks++;
      checks++;
      if (seen_ticks < ticks_wanted || seen_ticks > ticks_wanted + 1)
        mismatch($sformatf("WAIT %0d: %0d ticks between the writes", ticks_wanted, seen_ticks));
    end

    // PRESCALE written during a WAIT acts at the next tick
    program_words = new();
    program_words.write(16'h0020, 32'h1);
    program_words.wait_ticks(5);
    program_words.write(16'h0024, 32'h2);
    program_words.end_cmd();
    load_program(0, program_words);
    reg_write(RegRunNow, 32'h1);
    while (run_apb.size() < 2 || !in_run) @(negedge vif.clk);
    wait_cycles(100);
    reg_write_between_ticks(RegPrescale, 23);
    wait_runs_done(runs_done + 1);
    wait_cycles(2);
    check_results(0);
    seen_ticks = 0;
    foreach (tick_cycles[i]) if (tick_cycles[i] > run_apb[1].finish && tick_cycles[i] < run_apb[2].start) seen_ticks++;
    checks++;
    // the fetches around the wait can take one more tick of 24 cycles
    if (seen_ticks < 5 || seen_ticks > 7)
      mismatch($sformatf("WAIT 5 with PRESCALE changed: %0d ticks between the writes", seen_ticks));
  endtask

  task automatic test_verdicts();
    sched_program program_words;
    sched_prediction prediction;
    longint unsigned first_start;
    int unsigned last;
    setup_defaults();
    net.regs[16'h0500] = 32'h0000_00F0;

    // check mismatches with each verdict
    for (int k = 0; k < 2; k++) begin
      program_words = new();
      program_words.check(16'h0500, 32'h0000_00FF, 32'h0000_0070, 1'b0, k[0]);
      program_words.end_cmd();
      load_program(k, program_words);
      run_one(k, prediction);
      expect_result(prediction, k ? ResultNotRun : ResultFail, ErrNone, "check verdict");
    end

    // poll timeouts with each verdict, and the poll limit
    reg_write(RegPollTimeout, 120);
    for (int k = 0; k < 2; k++) begin
      program_words = new();
      program_words.write(16'h0504, 32'h0);
      program_words.poll(16'h0500, 32'h0000_000F, 32'h0000_0001, 1'b0, k[0]);
      program_words.end_cmd();
      load_program(2 + k, program_words);
      run_one(2 + k, prediction);
      expect_result(prediction, k ? ResultNotRun : ResultFail, ErrNone, "poll verdict");
      last = run_apb.size() - 1;
      first_start = run_apb[2].start;
      checks++;
      // a read ends at the edge after the cycle with m_pready_i high
      if (run_apb[last].finish + 1 - first_start + 2 < 120)
        mismatch($sformatf("POLL: ended %0d cycles after its first read began, POLL_TIMEOUT is 120",
                           run_apb[last].finish + 1 - first_start));
      if (last > 2 && run_apb[last-1].finish + 1 - first_start > 120 + 2)
        mismatch($sformatf("POLL: read %0d began after the limit (%0d cycles)", last - 2,
                           run_apb[last-1].finish + 1 - first_start));
    end

    // POLL_TIMEOUT 0: exactly one read
    reg_write(RegPollTimeout, 0);
    program_words = new();
    program_words.poll(16'h0500, 32'h0000_000F, 32'h0000_0001);
    program_words.end_cmd();
    load_program(1, program_words);
    run_one(1, prediction);
    expect_result(prediction, ResultFail, ErrNone, "poll with no time");
    expect_true($sformatf("POLL_TIMEOUT 0 makes exactly one read, seen %0d accesses", run_apb.size()), run_apb.size() == 2);
    reg_write(RegPollTimeout, 300);

    // a fifth entry is counted and not kept
    program_words = new();
    program_words.check(16'h0500, 32'h0000_0001, 32'h0000_0001);
    program_words.end_cmd();
    load_program(0, program_words);
    run_one(0, prediction);
    expect_result(prediction, ResultFail, ErrNone, "fifth entry");

    // interrupt follows status and enable
    reg_write(RegIrqEnable, 32'h1);
    wait_cycles(2);
    expect_true("irq_o with FAIL enabled", vif.irq === state.irq());
    reg_write(RegIrqStatus, 32'h1);
    wait_cycles(2);
    expect_true("irq_o after FAIL cleared", vif.irq === 1'b0);
    reg_write(RegIrqEnable, 32'h6);
    wait_cycles(2);
    expect_true("irq_o with NOT_RUN enabled", vif.irq === 1'b1);
    reg_write(RegIrqEnable, 32'h0);
    wait_cycles(2);
    expect_true("irq_o with nothing enabled", vif.irq === 1'b0);
    reg_write(RegCtrl, 32'h0000_0004);
    check_results(0);
    reg_write(RegCtrl, 32'h0000_0008);
    check_results(0);
  endtask

  // one run of a faulty program, then a clean run of the same tile
  task automatic fault_run(int unsigned tile, sched_program program_words, result_e result, error_e error,
                           string what);
    sched_prediction prediction;
    load_program(tile, program_words);
    run_one(tile, prediction);
    expect_result(prediction, result, error, what);
    clear_after(prediction);
    flash.clear_faults();
    net.clear_faults();
    net_slow.delete();
    check_results(tile);
    passing_run(tile);
  endtask

  function automatic sched_program stream_program(sched_image image, logic [31:0] addr, bit retarget = 1'b0);
    sched_program program_words;
    program_words = new();
    program_words.stream(image.words.size(), addr, retarget);
    program_words.end_cmd();
    return program_words;
  endfunction

  task automatic test_flash_errors();
    sched_image image;
    logic [31:0] addr;
    setup_defaults();

    // stored config crc
    image = good_image(1, 4'h3, 3, 4);
    addr = place(image);
    flash.set_flip(addr + 4 * 4, 32'h0000_0008);
    fault_run(1, stream_program(image, addr), ResultError, ErrFlashData, "config crc");

    // a record bit, caught by the config crc
    image = good_image(1, 4'h3, 3, 4);
    addr = place(image);
    flash.set_flip(addr + 4 * 3, 32'h0000_0020);
    fault_run(1, stream_program(image, addr, 1'b1), ResultError, ErrFlashData, "config record");

    // a payload bit of the first of three frames
    image = good_image(1, 4'h3, 3, 4);
    addr = place(image);
    flash.set_flip(addr + 4 * 7, 32'h0001_0000);
    fault_run(1, stream_program(image, addr), ResultError, ErrFlashData, "frame payload");

    // the crc word of the last frame
    image = good_image(1, 4'h3, 3, 4);
    addr = place(image);
    flash.set_flip(addr + 4 * (image.words.size() - 1), 32'h8000_0000);
    fault_run(1, stream_program(image, addr), ResultError, ErrFlashData, "frame crc");

    // data and config header check codes
    image = good_image(1, 4'h3, 3, 4);
    addr = place(image);
    flash.set_flip(addr + 4 * 5, 32'h0000_0001);
    fault_run(1, stream_program(image, addr), ResultError, ErrFlashData, "data header");
    image = good_image(1, 4'h3, 3, 4);
    addr = place(image);
    flash.set_flip(addr + 4 * 1, 32'h0400_0000);
    fault_run(1, stream_program(image, addr), ResultError, ErrFlashData, "config header");
  endtask

  task automatic test_axi_errors();
    sched_image image;
    sched_program program_words;
    logic [31:0] addr;
    setup_defaults();

    // command words
    program_words = plain_program(2);
    flash.set_resp(state.prog[2], AxiRespSlvErr);
    fault_run(2, program_words, ResultError, ErrAxiSlvErr, "first command word");
    program_words = new();
    program_words.wait_ticks(0);
    program_words.write(16'h0400, 32'h5, 1'b1);
    program_words.end_cmd();
    flash.set_resp(state.prog[2] + 8, AxiRespDecErr);
    fault_run(2, program_words, ResultError, ErrAxiDecErr, "write value word");
    program_words = new();
    program_words.check(16'h0400, 32'h1, 32'h1, 1'b1);
    program_words.end_cmd();
    flash.set_resp(state.prog[2] + 8, AxiRespSlvErr);
    fault_run(2, program_words, ResultError, ErrAxiSlvErr, "check expected word");

    // EXOKAY is an okay response
    image = good_image(2, 4'h6, 3, 5);
    addr = place(image);
    program_words = stream_program(image, addr);
    load_program(2, program_words);
    flash.set_resp(state.prog[2], AxiRespExOkay);
    flash.set_resp(addr + 4 * 6, AxiRespExOkay);
    begin
      sched_prediction prediction;
      run_one(2, prediction);
      expect_result(prediction, ResultPass, ErrNone, "EXOKAY responses");
    end
    flash.clear_faults();

    // image words
    image = good_image(2, 4'h6, 3, 5);
    addr = place(image);
    program_words = stream_program(image, addr);
    flash.set_resp(state.prog[2] + 4, AxiRespDecErr);
    fault_run(2, program_words, ResultError, ErrAxiDecErr, "stream address word");
    image = good_image(2, 4'h6, 3, 5);
    addr = place(image);
    flash.set_resp(addr + 4 * 9, AxiRespDecErr);
    fault_run(2, stream_program(image, addr), ResultError, ErrAxiDecErr, "payload word");
    image = good_image(2, 4'h6, 3, 5);
    addr = place(image);
    flash.set_resp(addr, AxiRespSlvErr);
    fault_run(2, stream_program(image, addr), ResultError, ErrAxiSlvErr, "image first word");
  endtask

  task automatic test_format_errors();
    sched_image image;
    sched_program program_words;
    logic [31:0] records[$];
    logic [31:0] payload[$];
    logic [31:0] addr;
    setup_defaults();

    // opcodes and stream address
    program_words = new();
    program_words.wait_ticks(0);
    program_words.raw(32'h7000_0000);
    fault_run(1, program_words, ResultError, ErrFormat, "opcode 7");
    program_words = new();
    program_words.raw(32'hF000_0000);
    fault_run(1, program_words, ResultError, ErrFormat, "opcode 15");
    program_words = new();
    program_words.stream(4, 32'h0008_0002);
    program_words.end_cmd();
    fault_run(1, program_words, ResultError, ErrFormat, "stream address");

    // header type 3
    image = new();
    image.sync();
    image.words.push_back(with_check({3'd3, 29'h0}));
    addr = place(image);
    fault_run(1, stream_program(image, addr), ResultError, ErrFormat, "header type");

    // config with the register source bit, and with two records
    image = good_image(1, 4'h9, 1, 2);
    addr = place(image);
    fault_run(1, stream_program(image, addr), ResultError, ErrFormat, "config source bit");
    image = new();
    records = {record_for(1), record_for(1)};
    image.config_packet(4'h1, records);
    addr = place(image);
    fault_run(1, stream_program(image, addr), ResultError, ErrFormat, "two records");

    // data epoch that no config entered, and one that a third config pushed out
    image = new();
    records = {record_for(1)};
    image.config_packet(4'h1, records);
    random_payload(payload, 4);
    image.data_packet(4'h2, 2, payload);
    addr = place(image);
    fault_run(1, stream_program(image, addr), ResultError, ErrFormat, "data epoch not in the map");
    image = new();
    image.config_packet(4'h1, records);
    image.config_packet(4'h2, records);
    image.config_packet(4'h3, records);
    image.data_packet(4'h1, 2, payload);
    addr = place(image);
    fault_run(1, stream_program(image, addr), ResultError, ErrFormat, "data epoch pushed out");

    // images that end inside a packet
    image = good_image(1, 4'h4, 2, 3);
    addr = place(image);
    program_words = new();
    program_words.stream(3, addr);
    program_words.end_cmd();
    fault_run(1, program_words, ResultError, ErrFormat, "image ends in a config");
    program_words = new();
    program_words.stream(image.words.size() - 4, addr);
    program_words.end_cmd();
    fault_run(1, program_words, ResultError, ErrFormat, "image ends in a frame");
  endtask

  // an image naming another tile, without retarget
  task automatic test_t5();
    sched_image image;
    logic [31:0] addr;
    setup_defaults();
    for (int k = 0; k < 2; k++) begin
      int unsigned tile;
      tile = k == 0 ? 0 : NumTiles - 1;
      image = good_image(other_tile(tile), 4'h2, 2, 4);
      addr = place(image);
      fault_run(tile, stream_program(image, addr), ResultError, ErrFormat, "record of another tile");
      expect_true("T5: no record of another tile leaves in a good config", foreign_records == 0);
    end
  endtask

  task automatic test_command_limit();
    sched_program program_words;
    sched_prediction prediction;
    setup_defaults();
    program_words = new();
    repeat (CommandLimit - 1) program_words.wait_ticks(0);
    program_words.end_cmd();
    load_program(0, program_words);
    run_one(0, prediction);
    expect_result(prediction, ResultPass, ErrNone, "4,095 commands");
    program_words = new();
    repeat (CommandLimit) program_words.wait_ticks(0);
    program_words.end_cmd();
    load_program(0, program_words);
    run_one(0, prediction);
    expect_result(prediction, ResultError, ErrFormat, "4,096 commands");
    clear_after(prediction);
  endtask

  task automatic return_case(int unsigned packet, ret_fault_e fault, error_e error, string what,
                             int unsigned second = 0, int unsigned third = 0);
    sched_image image;
    logic [31:0] addr;
    image = good_image(3 % NumTiles, 4'h1, 2, 4);
    addr = place(image);
    net.faults[packet] = fault;
    if (second != 0) net.faults[second] = fault;
    if (third != 0) net.faults[third] = fault;
    fault_run(3 % NumTiles, stream_program(image, addr), ResultError, error, what);
  endtask

  task automatic test_return_errors();
    longint unsigned last_word;
    longint unsigned next_sync;
    setup_defaults();
    net.delay = 12;

    // image packets are 3 (sync), 4 (config) and 5 (data)
    return_case(5, RetDrop, ErrReturnMissing, "data dropped");
    return_case(4, RetDrop, ErrReturnMissing, "config dropped");
    return_case(3, RetDrop, ErrReturnTimeout, "image dropped", 4, 5);
    return_case(5, RetExtraSync, ErrReturnExtra, "extra sync");
    return_case(5, RetExtraData, ErrReturnExtra, "extra data");
    return_case(5, RetCrc, ErrReturnCrc, "data crc");
    return_case(4, RetCrc, ErrReturnCrc, "config crc");
    return_case(5, RetHeader, ErrReturnCrc, "data header");
    return_case(3, RetHeader, ErrReturnCrc, "sync word");

    // the reset sequence, where a lost marker leaves no word counted
    return_case(2, RetDrop, ErrReturnMissing, "reset data dropped");
    return_case(1, RetDrop, ErrReturnTimeout, "reset config dropped");
    return_case(0, RetDrop, ErrReturnTimeout, "reset sync dropped");
    return_case(1, RetCrc, ErrReturnCrc, "reset config crc");
    return_case(2, RetExtraSync, ErrReturnExtra, "reset extra sync");
    return_case(0, RetDrop, ErrReturnTimeout, "reset sequence dropped", 1, 2);
    return_case(1, RetExtraData, ErrReturnTimeout, "data ahead of the reset config");

    // packets ahead of the marker are not counted
    for (int k = 0; k < 2; k++) begin
      sched_prediction prediction;
      net.faults[k] = k == 0 ? RetExtraData : RetExtraSync;
      load_program(3 % NumTiles, plain_program(3 % NumTiles));
      run_one(3 % NumTiles, prediction);
      expect_result(prediction, ResultPass, ErrNone, k == 0 ? "data ahead of the reset sync" : "sync ahead of the reset config");
      net.clear_faults();
    end
  endtask

  // a return fault seen runs_before the last word of the command was sent
  task automatic test_return_early();
    setup_defaults();
    net.delay = 2;
    return_case(3, RetHeader, ErrReturnCrc, "early sync fault");
  endtask

  task automatic test_return_timing();
    sched_image image;
    logic [31:0] addr;
    sched_prediction prediction;
    longint unsigned last_word;
    setup_defaults();
    reg_write(RegReturnTimeout, 300);
    image = new();
    image.sync();
    addr = place(image);
    net.faults[3] = RetDrop;
    load_program(0, stream_program(image, addr));
    run_one(0, prediction);
    expect_result(prediction, ResultError, ErrReturnTimeout, "sync dropped");
    last_word = run_word_cycle[5];
    checks++;
    if (run_word_cycle[6] - last_word < 300 || run_word_cycle[6] - last_word > 300 + 40)
      mismatch($sformatf("return timeout: the error sequence began %0d cycles after the last word, RETURN_TIMEOUT is 300",
                         run_word_cycle[6] - last_word));
    clear_after(prediction);
    net.clear_faults();
  endtask

  task automatic test_apb_errors();
    sched_program program_words;
    setup_defaults();
    net.slverr[EpochReg] = 1'b1;
    fault_run(0, plain_program(0), ResultError, ErrApb, "epoch read");
    program_words = plain_program(0);
    net.slverr[16'h0404] = 1'b1;
    fault_run(0, program_words, ResultError, ErrApb, "relative write");
    program_words = new();
    program_words.check(16'h0600, 32'h0, 32'h0);
    program_words.end_cmd();
    net.slverr[16'h0600] = 1'b1;
    fault_run(0, program_words, ResultError, ErrApb, "check");
    program_words = new();
    program_words.poll(16'h0600, 32'h1, 32'h1);
    program_words.end_cmd();
    net.slverr[16'h0600] = 1'b1;
    fault_run(0, program_words, ResultError, ErrApb, "poll");
  endtask

  task automatic test_apb_timeout();
    sched_program program_words;
    sched_prediction prediction;
    int unsigned runs_before;
    setup_defaults();
    program_words = new();
    program_words.write(16'h0700, 32'h1);
    program_words.end_cmd();
    net.hang[16'h0700] = 1'b1;
    load_program(1, program_words);
    run_one(1, prediction);
    expect_result(prediction, ResultError, ErrApbTimeout, "write timeout");
    net.clear_faults();
    reg_expect(RegStatus, "STATUS after the timeout");

    // no run while stopped
    load_program(2, plain_program(2));
    runs_before = runs_done;
    reg_write(RegRunNow, 32'h4);
    wait_cycles(300);
    expect_true("no run while stopped", runs_done == runs_before && !vif.busy);
    reg_expect(RegRunNow, "RUN_NOW while stopped");
    reg_write(RegStatus, 32'h2);
    wait_runs_done(runs_before + 1);
    wait_cycles(2);
    check_results(2);
    reg_write(RegHold, 32'h2);

    // the epoch read hangs
    net.hang[EpochReg] = 1'b1;
    reg_write(RegApbTimeout, 7);
    load_program(1, plain_program(1));
    run_one(1, prediction);
    expect_result(prediction, ResultError, ErrApbTimeout, "epoch read timeout");
    clear_after(prediction);
    net.clear_faults();
    passing_run(1);
  endtask

  // an abort once the run has sent some words or made some accesses
  task automatic abort_when(int unsigned words, int unsigned accesses, int unsigned delay);
    while (!in_run) @(negedge vif.clk);
    while (in_run && (run_words.size() < words || run_apb.size() < accesses)) @(negedge vif.clk);
    wait_cycles(delay);
    if (in_run) reg_write(RegCtrl, {31'h0, state.ctrl_enable} | 32'h2);
  endtask

  task automatic abort_run(int unsigned tile, sched_program program_words, int unsigned words, int unsigned accesses,
                           int unsigned delay, result_e result, error_e error, string what);
    sched_prediction prediction;
    int unsigned runs_before;
    reg_write(RegCtrl, {31'h0, state.ctrl_enable} | 32'h8);
    load_program(tile, program_words);
    runs_before = runs_done;
    reg_write(RegRunNow, 32'(1) << tile);
    abort_when(words, accesses, delay);
    wait_runs_done(runs_before + 1);
    resolve_run();
    prediction = last_prediction;
    wait_cycles(2);
    check_results(tile);
    expect_result(prediction, result, error, what);
    clear_after(prediction);
    net.clear_faults();
    net_slow.delete();
    flash.clear_faults();
  endtask

  task automatic test_abort();
    sched_image image;
    sched_program program_words;
    logic [31:0] addr;
    setup_defaults();
    reg_write(RegPollTimeout, 24'hF0_0000);
    reg_write(RegApbTimeout, 200);

    // in a stream, under backpressure
    out_ready_percent = 40;
    image = good_image(0, 4'h1, 8, 24);
    addr = place(image);
    abort_run(0, stream_program(image, addr), 60, 0, 0, ResultError, ErrAbort, "abort in a stream");
    out_ready_percent = 100;

    // with bursts in flight, then a run of another tile that must not see their data
    axi_latency = 40;
    arready_percent = 100;
    rvalid_percent = 100;
    image = good_image(2, 4'h1, 8, 24);
    addr = place(image);
    abort_run(2, stream_program(image, addr), 30, 0, 0, ResultError, ErrAbort, "abort with bursts in flight");
    passing_run(3);
    axi_latency = 4;
    arready_percent = 70;
    rvalid_percent = 80;

    // in a poll that never matches
    program_words = new();
    program_words.poll(16'h0420, 32'h1, 32'h1);
    program_words.end_cmd();
    abort_run(1, program_words, 5, 4, 0, ResultError, ErrAbort, "abort in a poll");

    // in a wait
    program_words = new();
    program_words.write(16'h0424, 32'h3);
    program_words.wait_ticks(500);
    program_words.end_cmd();
    abort_run(2, program_words, 5, 2, 100, ResultError, ErrAbort, "abort in a wait");

    // in the epoch read
    net_slow[EpochReg] = 30;
    abort_run(3, plain_program(3), 0, 0, 8, ResultError, ErrAbort, "abort in the epoch read");

    // in the return wait of a stream
    net.delay = 150;
    image = good_image(0, 4'h1, 1, 4);
    addr = place(image);
    abort_run(0, stream_program(image, addr), 5 + image.words.size(), 1, 20, ResultError, ErrAbort,
              "abort in a return wait");
    net.delay = 6;

    // in the error sequence it is ignored, and the first error stays
    image = good_image(1, 4'h1, 1, 4);
    addr = place(image);
    net.faults[5] = RetDrop;
    net.faults[7] = RetDrop;
    abort_run(1, stream_program(image, addr), 5 + image.words.size() + 3, 0, 40, ResultError, ErrReturnMissing,
              "abort in the error sequence");

    // while idle it is ignored
    reg_write(RegCtrl, {31'h0, state.ctrl_enable} | 32'h2);
    wait_cycles(10);
    passing_run(2);
    `include "sched_abort_error_tests.svh"
  endtask

  task automatic test_epochs();
    sched_image image;
    sched_program program_words;
    sched_prediction prediction;
    logic [31:0] records[$];
    logic [31:0] payload[$];
    logic [31:0] addr;
    logic [31:0] values[$];
    setup_defaults();
    image = new();
    records = {record_for(2 % NumTiles)};
    random_payload(payload, 4);
    image.config_packet(4'h1, records);
    image.data_packet(4'h1, 2, payload);
    image.config_packet(4'h4, records);
    image.data_packet(4'h1, 4, payload);
    image.data_packet(4'h4, 1, payload);
    image.sync();
    image.config_packet(4'h1, records);
    image.data_packet(4'h1, 2, payload);
    image.data_packet(4'h4, 2, payload);
    addr = place(image);
    program_words = new();
    program_words.stream(image.words.size(), addr);
    program_words.stream(image.words.size(), addr, 1'b1);
    program_words.end_cmd();
    load_program(2 % NumTiles, program_words);
    values = {32'h0000_0000, 32'h0000_0013, 32'h0000_1017, 32'h0000_100C, 32'h0000_1E16, 32'h0000_1716,
              32'h0000_0007, 32'h0000_1510, 32'h0000_0027, 32'h0000_1F1F};
    foreach (values[i]) begin
      net.regs[EpochReg] = values[i];
      run_one(2 % NumTiles, prediction);
      expect_result(prediction, ResultPass, ErrNone, $sformatf("epoch value %08h", values[i]));
    end
  endtask

  // a run of the tile whose reset sequence must carry the given epoch
  task automatic stale_epoch_run(int unsigned tile, logic [31:0] value, logic [2:0] first, result_e result,
                                 error_e error, string what);
    sched_prediction prediction;
    net.regs[EpochReg] = value;
    run_one(tile, prediction);
    expect_result(prediction, result, error, what);
    expect_true($sformatf("%s: reset sequence in epoch %0d, seen header %08h", what, first, run_words[1]),
                run_words.size() > 1 && run_words[1][31:25] == {TypeConfig, 1'b0, first});
    clear_after(prediction);
  endtask

  task automatic test_stale_epoch();
    sched_image image;
    sched_image short_image;
    logic [31:0] records[$];
    logic [31:0] payload[$];
    logic [31:0] addr;
    logic [31:0] short_addr;
    int unsigned near;
    int unsigned far;
    setup_defaults();
    near = 0;
    far = NumTiles - 1;

    // two stored configs, so a passing run allocates three epochs
    image = new();
    records = {record_for(0)};
    random_payload(payload, 4);
    image.sync();
    image.config_packet(4'h1, records);
    image.data_packet(4'h1, 2, payload);
    image.config_packet(4'h4, records);
    image.data_packet(4'h4, 4, payload);
    addr = place(image);
    load_program(near, stream_program(image, addr, 1'b1));
    load_program(far, stream_program(image, addr, 1'b1));

    // the same value as the run before, then its first two epochs
    stale_epoch_run(near, 32'h0000_0010, 3'd1, ResultPass, ErrNone, "first run");
    stale_epoch_run(far, 32'h0000_0010, 3'd4, ResultPass, ErrNone, "value of the run before");
    stale_epoch_run(near, 32'h0000_1514, 3'd7, ResultPass, ErrNone, "first two epochs of the run before");

    // an error run, whose error sequence advances past the skip set
    short_image = good_image(far, 4'h1, 2, 4);
    short_addr = place(short_image);
    load_program(far, stream_program(short_image, short_addr));
    net.faults[5] = RetDrop;
    stale_epoch_run(far, 32'h0000_1514, 3'd2, ResultError, ErrReturnMissing, "error run");
    net.clear_faults();
    stale_epoch_run(near, 32'h0000_1312, 3'd7, ResultPass, ErrNone, "after the error run");

    // reset forgets the last epoch
    start_bench();
    setup_defaults();
    stale_epoch_run(near, 32'h0000_0010, 3'd1, ResultPass, ErrNone, "first run after reset");
    stale_epoch_run(far, 32'h0000_0010, 3'd4, ResultPass, ErrNone, "value of the run before, after reset");
  endtask

  task automatic end_programs();
    sched_program program_words;
    program_words = new();
    program_words.end_cmd();
    for (int t = 0; t < NumTiles; t++) load_program(t, program_words);
  endtask

  task automatic test_pick_order();
    logic [63:0] value;
    int unsigned runs_before;
    setup_defaults();
    end_programs();

    // every tile at once, from the reset value of the last pick
    foreach (idle_pin[t]) idle_pin[t] = 0;
    wait_cycles(4);
    runs_before = runs_done;
    reg_write(RegRunNow, 32'hFFFF_FFFF);
    wait_cycles(4);
    @(negedge vif.clk);
    foreach (idle_pin[t]) idle_pin[t] = 1;
    wait_runs_done(runs_before + NumTiles);

    // random subsets and idle inputs
    repeat (12) begin
      foreach (idle_pin[t]) idle_pin[t] = rng.percent(70) ? 1 : 0;
      value = rng.next();
      runs_before = runs_done;
      reg_write(RegRunNow, value[31:0]);
      wait_cycles(20 + rng.below(200));
      foreach (idle_pin[t]) idle_pin[t] = 1;
      wait_cycles(20);
      while (vif.busy || state.mask_of(state.run_now) != 0) @(negedge vif.clk);
    end
    wait_cycles(10);
    reg_expect(RegRunNow, "RUN_NOW");
    reg_expect(RegRunCount, "RUN_CNT");
  endtask

  // mid-tick point, so that the tick estimate cannot be off
  task automatic mid_tick();
    while (cycle - last_tick_cycle != (tick_period + 1) / 2) @(negedge vif.clk);
  endtask

  task automatic test_run_now_due();
    sched_program program_words;
    int unsigned runs_before;
    int unsigned due_tile;
    int unsigned now_tile;
    setup_defaults();
    end_programs();
    foreach (idle_pin[t]) idle_pin[t] = 0;
    wait_cycles(4);

    // a due tile and a run-now tile become eligible in the same cycle
    due_tile = 1;
    now_tile = NumTiles - 1;
    reg_write(tile_reg(due_tile, TilePeriod), 1);
    reg_write(tile_reg(due_tile, TileCtrl), 1);
    reg_write(RegCtrl, 1);
    while (!state.due[due_tile]) @(negedge vif.clk);
    mid_tick();
    reg_write(RegRunNow, 32'(1) << now_tile);
    wait_cycles(4);
    runs_before = runs_done;
    @(negedge vif.clk);
    idle_pin[due_tile] = 1;
    idle_pin[now_tile] = 1;
    wait_runs_done(runs_before + 2);
    expect_true("run-now tile picked runs_before the due tile", last_prediction.result.tile == due_tile);

    // a tile becomes due and another gets a run-now during a long run
    reg_write(tile_reg(due_tile, TileCtrl), 0);
    program_words = new();
    program_words.wait_ticks(6);
    program_words.end_cmd();
    load_program(0, program_words);
    idle_pin[0] = 1;
    reg_write(tile_reg(due_tile, TilePeriod), 2);
    runs_before = runs_done;
    reg_write(RegRunNow, 32'h1);
    while (!vif.busy) @(negedge vif.clk);
    reg_write(tile_reg(due_tile, TileCtrl), 1);
    reg_write(RegRunNow, 32'(1) << now_tile);
    wait_runs_done(runs_before + 3);
    reg_write(RegCtrl, 0);
    reg_write(tile_reg(due_tile, TileCtrl), 0);
    wait_cycles(20);
    reg_expect(RegDue, "DUE");
  endtask

  task automatic test_hold_stopped();
    sched_program program_words;
    sched_prediction prediction;
    int unsigned runs_before;
    setup_defaults();
    end_programs();

    // a held tile keeps its run-now request
    program_words = new();
    program_words.raw(32'h9000_0000);
    load_program(1, program_words);
    run_one(1, prediction);
    expect_result(prediction, ResultError, ErrFormat, "bad opcode");
    end_programs();
    runs_before = runs_done;
    reg_write(RegRunNow, 32'h2);
    wait_cycles(200);
    expect_true("a held tile is not picked", runs_done == runs_before);
    reg_expect(RegRunNow, "RUN_NOW held");
    reg_write(RegHold, 32'h2);
    wait_runs_done(runs_before + 1);

    // run-now writes during the tile's own run are served once after it
    program_words = new();
    program_words.wait_ticks(4);
    program_words.end_cmd();
    load_program(2, program_words);
    runs_before = runs_done;
    reg_write(RegRunNow, 32'h4);
    while (!vif.busy) @(negedge vif.clk);
    reg_write(RegRunNow, 32'h4);
    reg_write(RegRunNow, 32'h4);
    wait_runs_done(runs_before + 2);
    wait_cycles(100);
    expect_true("run-now during the run served once", runs_done == runs_before + 2);

    // clearing ENABLE during a run: no due tile after it, run-now still
    reg_write(tile_reg(3, TilePeriod), 0);
    reg_write(tile_reg(3, TileCtrl), 1);
    idle_pin[3] = 0;
    reg_write(RegCtrl, 1);
    wait_cycles(64);
    runs_before = runs_done;
    reg_write(RegRunNow, 32'h4);
    while (!vif.busy) @(negedge vif.clk);
    reg_write(RegCtrl, 0);
    idle_pin[3] = 1;
    reg_write(RegRunNow, 32'h1);
    wait_runs_done(runs_before + 2);
    wait_cycles(100);
    expect_true("no due tile picked after ENABLE was cleared", runs_done == runs_before + 2);
    reg_write(tile_reg(3, TileCtrl), 0);

    // the idle input of the running tile falls, and the run goes on
    runs_before = runs_done;
    reg_write(RegRunNow, 32'h4);
    while (!in_run) @(negedge vif.clk);
    idle_pin[2] = 0;
    wait_runs_done(runs_before + 1);
    expect_result(last_prediction, ResultPass, ErrNone, "idle fell during the run");
    idle_pin[2] = 1;
  endtask

  task automatic test_overdue();
    setup_defaults();
    end_programs();
    reg_write(RegPrescale, 31);
    wait_cycles(64);
    reg_write(RegGrace, 3);
    idle_pin[1] = 0;
    reg_write(tile_reg(1, TilePeriod), 2);
    reg_write(tile_reg(1, TileCtrl), 1);
    reg_write(RegCtrl, 1);
    repeat (10) begin
      mid_tick();
      reg_expect(RegDue, "DUE");
      reg_expect(RegOverdue, "OVERDUE");
      reg_expect(RegOverdueCount, "OVERDUE_CNT");
      reg_expect(RegIrqStatus, "IRQ_STATUS");
      wait_cycles(4);
    end
    reg_write(RegOverdue, 32'h2);
    reg_write(RegIrqStatus, 32'h8);
    repeat (4) begin
      mid_tick();
      reg_expect(RegOverdue, "OVERDUE after clearing");
      reg_expect(RegOverdueCount, "OVERDUE_CNT after clearing");
      wait_cycles(4);
    end
    idle_pin[1] = 1;
    wait_runs_done(1);
    repeat (8) begin
      mid_tick();
      reg_expect(RegDue, "DUE after the run");
      reg_expect(RegOverdue, "OVERDUE after the run");
      wait_cycles(4);
    end
    reg_write(RegCtrl, 0);
    reg_write(tile_reg(1, TileCtrl), 0);
    reg_expect(RegDue, "DUE after ENABLE cleared");
  endtask

  // a run longer than the grace raises no overdue for its tile
  task automatic test_t4();
    sched_program program_words;
    setup_defaults();
    end_programs();
    reg_write(RegPrescale, 31);
    reg_write(RegGrace, 2);
    program_words = new();
    program_words.wait_ticks(10);
    program_words.end_cmd();
    load_program(0, program_words);
    reg_write(tile_reg(0, TilePeriod), 30);
    reg_write(tile_reg(0, TileCtrl), 1);
    idle_pin[2] = 0;
    reg_write(tile_reg(2, TilePeriod), 1);
    reg_write(tile_reg(2, TileCtrl), 1);
    reg_write(RegCtrl, 1);
    wait_runs_done(1);
    mid_tick();
    reg_expect(RegOverdue, "OVERDUE after the long run");
    reg_expect(RegOverdueCount, "OVERDUE_CNT");
    expect_true("T4: the long run's tile is not overdue", state.overdue[0] == 1'b0);
    expect_true("T4: the tile that was never idle is overdue", state.overdue[2] == 1'b1);
    reg_write(RegCtrl, 0);
    reg_write(tile_reg(0, TileCtrl), 0);
    reg_write(tile_reg(2, TileCtrl), 0);
  endtask

  task automatic test_flash_layout();
    sched_image image;
    sched_program program_words;
    sched_prediction prediction;
    logic [31:0] starts[$];
    setup_defaults();
    starts = {32'h0002_0FF4, 32'h0002_1FFC, 32'h0002_2FE0, 32'h0002_3F84};
    foreach (starts[i]) begin
      image = good_image(i % NumTiles, 4'h3, 6, 9);
      flash.put_words(starts[i], image.words);
      program_words = new();
      program_words.stream(image.words.size(), starts[i]);
      program_words.end_cmd();
      reg_write(tile_reg(i % NumTiles, TileProg), 32'h0003_0FF8 + 32'h1000 * i - 4 * (i % 2));
      load_program(i % NumTiles, program_words);
      arready_percent = 30 + 20 * i;
      rvalid_percent = 40 + 20 * i;
      axi_latency = 2 + 10 * i;
      run_one(i % NumTiles, prediction);
      expect_result(prediction, ResultPass, ErrNone, "odd addresses and 4 KB");
    end

    // the longest frame, and a packet of 255 frames
    begin
      sched_image big;
      logic [31:0] payload[$];
      logic [31:0] records[$];
      big = new();
      records.push_back(record_for(1));
      big.config_packet(4'h6, records, 32'h0000_01FF);
      random_payload(payload, 1024);
      big.data_packet(4'h6, 512, payload);
      random_payload(payload, 255);
      big.data_packet(4'h6, 1, payload);
      load_program(1, stream_program(big, place(big)));
      run_one(1, prediction);
      expect_result(prediction, ResultPass, ErrNone, "longest frame and most frames");
    end

    // a long image under a fast flash keeps several bursts outstanding
    arready_percent = 100;
    rvalid_percent = 100;
    axi_latency = 24;
    image = good_image(0, 4'h3, 20, 30);
    program_words = stream_program(image, place(image));
    load_program(0, program_words);
    run_one(0, prediction);
    expect_result(prediction, ResultPass, ErrNone, "long image");
    expect_true($sformatf("four bursts outstanding at some time, most seen %0d", most_outstanding),
                most_outstanding == MaxOutstanding);
  endtask

  task automatic test_regs_during_run();
    sched_program program_words;
    sched_prediction prediction;
    int unsigned runs_before;
    setup_defaults();
    program_words = new();
    program_words.wait_ticks(6);
    program_words.write(16'h0430, 32'h77, 1'b1);
    program_words.stream(good_image(1, 4'h1, 1, 2).words.size(), place(good_image(1, 4'h1, 1, 2)));
    program_words.end_cmd();
    load_program(1, program_words);
    runs_before = runs_done;
    reg_write(RegRunNow, 32'h2);
    while (run_apb.size() < 1 || !in_run) @(negedge vif.clk);
    wait_cycles(30);
    reg_write(RegTileStride, 16'h0333);
    reg_write(RegEpochAddr, 16'h0044);
    reg_write(RegReturnTimeout, 24'h00_0010);
    reg_write(tile_reg(1, TileProg), 32'h0005_0000);
    wait_runs_done(runs_before + 1);
    wait_cycles(2);
    check_results(1);
    net.regs[16'h0044] = 32'h0000_0015;
    reg_write(RegReturnTimeout, 400);
    load_program(1, program_words);
    run_one(1, prediction);
    expect_result(prediction, ResultPass, ErrNone, "new values at the next run");
  endtask

  // reset in each run phase, then an access and a pick in the first cycle after it
  task automatic test_reset_phases();
    sched_program program_words;
    sched_program first_program;
    sched_image image;
    logic [31:0] addr;
    logic [31:0] data;
    int unsigned runs_before;
    bit error;
    first_program = new();
    first_program.stream(good_image(0, 4'h1, 1, 3).words.size(), 32'h0000_0100);
    first_program.end_cmd();
    flash.put_words(32'h0, first_program.words);
    flash.put_words(32'h0000_0100, good_image(0, 4'h1, 1, 3).words);
    for (int phase = 0; phase < 6; phase++) begin
      setup_defaults();
      reg_write(RegPollTimeout, 24'hF0_0000);
      image = good_image(0, 4'h1, 6, 16);
      addr = place(image);
      program_words = new();
      case (phase)
        3: program_words.poll(16'h0440, 32'h1, 32'h1);
        4: program_words.wait_ticks(300);
        default: program_words.stream(image.words.size(), addr);
      endcase
      program_words.end_cmd();
      load_program(0, program_words);
      if (phase == 0) net_slow[EpochReg] = 20;
      if (phase == 1) net.delay = 80;
      if (phase == 5) begin
        net.faults[3] = RetDrop;
        net.faults[5] = RetDrop;
      end
      runs_before = runs_done;
      reg_write(RegRunNow, 32'h1);
      while (!in_run) @(negedge vif.clk);
      case (phase)
        0: while (!(vif.m_psel && vif.m_penable)) @(negedge vif.clk);
        1: while (run_words.size() < 3) @(negedge vif.clk);
        2: while (run_words.size() < 30) @(negedge vif.clk);
        3: while (run_apb.size() < 3) @(negedge vif.clk);
        4: begin
          while (run_apb.size() < 1) @(negedge vif.clk);
          wait_cycles(200);
        end
        default: while (run_words.size() < 5 + image.words.size() + 2) @(negedge vif.clk);
      endcase
      begin
        logic [31:0] status;
        logic [1:0] phase_expected;
        phase_expected = phase <= 1 ? PhaseStart : phase == 5 ? PhaseCleanup : PhaseProgram;
        reg_read(RegStatus, status);
        expect_word($sformatf("STATUS in run phase %0d", phase), status, {19'h0, 5'd0, 4'h0, phase_expected, 1'b0, 1'b1});
      end
      #0.7;
      vif.rst_n = 1'b0;
      wait_cycles(3 + phase);
      #0.4;
      state.reset();
      net.clear_faults();
      net_slow.delete();
      net.delay = 6;
      runs_done = runs_before;

      // the setup phase of the first access is in the first cycle after reset
      runs_before = runs_done;
      vif.rst_n = 1'b1;
      reg_write(RegRunNow, 32'h1, 1'b1);
      cover_hit($sformatf("reset_in_phase_%0d", phase));
      cover_hit($sformatf("first_access_cycles_%0d", last_access_waits));
      reg_read(RegId, data);
      expect_word("ID after reset", data, {16'hC0E6, 8'h01, 8'(NumTiles)});
      wait_runs_done(runs_before + 1);
      wait_cycles(2);
      check_results(0);
      expect_true($sformatf("the run after a reset in phase %0d passes", phase), last_prediction.result.result == ResultPass);
    end
  endtask

  // random programs, images and faults, one run-now run at a time
  logic [3:0] gen_map[$];

  function automatic sched_image random_image(int unsigned tile, bit retarget);
    sched_image image;
    logic [31:0] records[$];
    logic [31:0] payload[$];
    logic [3:0] epoch;
    int unsigned packets;
    image = new();
    packets = 1 + rng.below(4);
    for (int unsigned k = 0; k < packets; k++) begin
      case (rng.below(5))
        0: image.sync();
        1, 2: begin
          epoch = 4'(rng.below(8));
          records.delete();
          if (rng.percent(85)) records.push_back(record_for(retarget ? rng.below(NumTiles) : tile));
          image.config_packet(epoch, records, 32'(rng.below(512)));
          if (rng.percent(20)) begin
            // reserved header bits are sent as stored
            logic [31:0] covered[$];
            int unsigned at;
            at = image.words.size() - 3 - records.size();
            image.words[at] = with_check({image.words[at][31:20], 12'(rng.below(4096)), 8'h00});
            for (int unsigned i = at; i < image.words.size() - 1; i++) covered.push_back(image.words[i]);
            image.words[image.words.size()-1] = crc32::of(covered);
          end
          gen_map.push_back(epoch);
          if (gen_map.size() > 2) void'(gen_map.pop_front());
        end
        default: begin
          if (gen_map.size() == 0) begin
            image.sync();
            continue;
          end
          epoch = gen_map[rng.below(gen_map.size())];
          begin
            int unsigned frame_words;
            frame_words = rng.percent(30) ? 1 + rng.below(40) : 1 + rng.below(6);
            random_payload(payload, frame_words * rng.below(rng.percent(30) ? 8 : 4));
            image.data_packet(epoch, frame_words, payload);
          end
        end
      endcase
    end
    return image;
  endfunction

  function automatic sched_program random_program(int unsigned tile, ref logic [15:0] touched[$]);
    sched_program program_words;
    sched_image image;
    logic [15:0] addr;
    logic [31:0] offset;
    logic [63:0] value;
    bit relative;
    program_words = new();
    gen_map.delete();
    offset = tile * state.stride;
    repeat (1 + rng.below(6)) begin
      relative = rng.percent(50);
      addr = 16'h0800 + 16'(4 * rng.below(16));
      value = rng.next();
      case (rng.below(10))
        0, 1, 2, 3: begin
          bit retarget;
          retarget = rng.percent(40);
          image = random_image(tile, retarget);
          program_words.stream(image.words.size(), place(image), retarget);
        end
        4: begin
          program_words.write(addr, value[31:0], relative);
          touched.push_back(relative ? addr + offset[15:0] : addr);
        end
        5: begin
          net.regs[relative ? addr + offset[15:0] : addr] = value[31:0];
          program_words.check(addr, value[63:32], rng.percent(85) ? value[31:0] : ~value[31:0], relative,
                              rng.percent(50));
          touched.push_back(relative ? addr + offset[15:0] : addr);
        end
        6: begin
          net.regs[relative ? addr + offset[15:0] : addr] = value[31:0];
          for (int k = rng.below(3); k > 0; k--) net.push_script(relative ? addr + offset[15:0] : addr, ~value[31:0]);
          program_words.poll(addr, value[63:32] | 32'h1, rng.percent(85) ? value[31:0] : ~value[31:0], relative,
                             rng.percent(50));
          touched.push_back(relative ? addr + offset[15:0] : addr);
        end
        7: program_words.wait_ticks(rng.below(3));
        8: program_words.stream(0, 32'h0);
        default: begin
          program_words.write(addr, value[31:0], relative);
          program_words.check(addr, value[63:32], value[31:0], relative);
          touched.push_back(relative ? addr + offset[15:0] : addr);
        end
      endcase
    end
    if (rng.percent(3)) program_words.raw(32'hC000_0000);
    program_words.end_cmd();
    return program_words;
  endfunction

  task automatic random_fault(int unsigned tile, sched_program program_words, logic [15:0] touched[$],
                              output int abort_delay);
    sched_prediction dry;
    abort_point_t none;
    logic [63:0] value;
    int unsigned pick;
    int unsigned words;
    int unsigned commands[$];
    abort_delay = -1;
    value = rng.next();
    none.stage = AbortNone;
    dry = predictor.predict(tile, state.run_config(tile), net.copy(), none);
    words = program_words.words.size();
    case (rng.below(12))
      0: flash.set_flip(state.prog[tile] + 4 * rng.below(words), 32'(1) << rng.below(32));
      1: flash.set_resp(state.prog[tile] + 4 * rng.below(words), rng.percent(50) ? AxiRespSlvErr : AxiRespDecErr);
      2: if (touched.size() > 0) net.slverr[touched[rng.below(touched.size())]] = 1'b1;
      3: abort_delay = 20 + rng.below(500);
      4, 5: begin
        foreach (dry.cmd_last_packet[i]) if (dry.cmd_last_packet[i] > dry.cmd_first_packet[i]) commands.push_back(i);
        if (commands.size() > 0) begin
          pick = commands[rng.below(commands.size())];
          case (rng.below(5))
            0: net.faults[dry.cmd_first_packet[pick] + rng.below(dry.cmd_last_packet[pick] - dry.cmd_first_packet[pick])] = RetDrop;
            1: net.faults[dry.cmd_last_packet[pick] - 1] = RetCrc;
            2: net.faults[dry.cmd_last_packet[pick] - 1] = RetHeader;
            3: net.faults[dry.cmd_last_packet[pick] - 1] = RetExtraSync;
            default: net.faults[dry.cmd_last_packet[pick] - 1] = RetDrop;
          endcase
        end
      end
      6, 8: begin
        // a flipped image word
        foreach (dry.cmd_opcode[i]) if (dry.cmd_opcode[i] == OpStream) commands.push_back(i);
        if (commands.size() > 0) begin
          logic [31:0] at;
          logic [31:0] length;
          at = command_address(dry, state.run_config(tile), commands[rng.below(commands.size())]);
          length = flash.word(at) & 32'h000F_FFFF;
          if (length > 0) flash.set_flip(flash.word(at + 4) + 4 * rng.below(length), 32'(1) << rng.below(32));
        end
      end
      7: if (rng.percent(30) && touched.size() > 0) net.hang[touched[rng.below(touched.size())]] = 1'b1;
      default: ;
    endcase

    // a flipped command word can ask for a very long run, which this test does not want
    dry = predictor.predict(tile, state.run_config(tile), net.copy(), none);
    if (dry.wait_ticks > 64 || dry.stream_words > 4000) begin
      flash.clear_faults();
      net.clear_faults();
    end
  endtask

  task automatic test_random();
    sched_program program_words;
    sched_prediction prediction;
    logic [15:0] touched[$];
    logic [63:0] value;
    int unsigned runs;
    int unsigned tile;
    int unsigned runs_before;
    int abort_delay;
    bit late;
    if (!$value$plusargs("runs=%d", runs)) runs = 40;
    late = $test$plusargs("late");
    setup_defaults();
    reg_write(RegPrescale, 7);
    reg_write(RegApbTimeout, 20 + rng.below(20));
    idle_random = 1'b1;
    for (int t = 0; t < NumTiles; t++) idle_pin[t] = -1;
    repeat (runs) begin
      tile = rng.below(NumTiles);
      value = rng.next();
      reg_write(RegTileStride, rng.percent(30) ? {value[11:0], 4'h0} : {value[7:0], 4'h0});
      reg_write(RegPollTimeout, 150 + rng.below(200));
      reg_write(RegCtrl, 32'h8);
      net.regs[EpochReg] = value[47:32] & 32'h0000_1F1F;
      net.delay = 2 + rng.below(40);
      // Some runs give up on a slow network, and their words return during the runs after them.
      if (late && rng.percent(35)) begin
        net.delay = 250 + rng.below(300);
        reg_write(RegReturnTimeout, 8 + rng.below(40));
      end else if (late) begin
        reg_write(RegReturnTimeout, 1200 + rng.below(800));
      end
      net.gap_percent = rng.below(30);
      net.wait_max = rng.below(4);
      out_ready_percent = 40 + rng.below(61);
      arready_percent = 20 + rng.below(81);
      rvalid_percent = 30 + rng.below(71);
      axi_latency = 1 + rng.below(20);
      touched.delete();
      program_words = random_program(tile, touched);
      load_program(tile, program_words);
      random_fault(tile, program_words, touched, abort_delay);
      $display("[%0d] random run of tile %0d: %0d program words, %0d flips, %0d error beats, %0d return faults, %0d slverr, %0d hangs, abort %0d, return delay %0d, RETURN_TIMEOUT %0d",
               cycle, tile, program_words.words.size(), flash.flips.size(), flash.resps.size(), net.faults.size(),
               net.slverr.size(), net.hang.size(), abort_delay, net.delay, state.return_timeout);

      // the tile is made idle some time after the request
      idle_pin[tile] = rng.percent(70) ? 1 : 0;
      runs_before = runs_done;
      reg_write(RegRunNow, 32'(1) << tile);
      if (idle_pin[tile] == 0) begin
        wait_cycles(rng.below(100));
        idle_pin[tile] = 1;
      end
      if (abort_delay >= 0) begin
        while (!in_run && runs_done == runs_before) @(negedge vif.clk);
        wait_cycles(abort_delay);
        if (in_run) reg_write(RegCtrl, 32'h2);
      end
      wait_runs_done(runs_before + 1);
      resolve_run();
      prediction = last_prediction;
      wait_cycles(2);
      check_results(tile);
      reg_expect(RegStatus, "STATUS");
      clear_after(prediction);
      idle_pin[tile] = -1;
      flash.clear_faults();
      net.clear_faults();
    end
    reg_expect(RegRunCount, "RUN_CNT");
  endtask

  // clearing writes swept across the end of a run
  bit irq_seen = 1'b0;
  function void irq_edge();
    if (active && vif.irq === 1'b1) irq_seen = 1'b1;
  endfunction

  task automatic timed_run_with_write(int unsigned tile, longint at, logic [11:0] addr, logic [31:0] data);
    longint unsigned start;
    int unsigned runs_before;
    runs_before = runs_done;
    reg_write(RegRunNow, 32'(1) << tile);
    start = cycle;
    while (longint'(cycle) + 3 < longint'(start) + at) @(negedge vif.clk);
    reg_write(addr, data);
    wait_runs_done(runs_before + 1);
    resolve_run();
    wait_cycles(4);
  endtask

  task automatic test_meet_clear();
    sched_program program_words;
    sched_prediction prediction;
    longint unsigned length;
    longint unsigned start;
    logic [31:0] status;
    logic [31:0] count_a;
    logic [31:0] count_b;
    logic [31:0] log_count;
    logic [31:0] log_a;
    setup_defaults();
    arready_percent = 100;
    rvalid_percent = 100;
    axi_latency = 4;
    net.wait_max = 0;
    net.delay = 4;
    reg_write(RegIrqEnable, 32'h1);
    net.regs[16'h0500] = 32'h1;
    program_words = new();
    program_words.check(16'h0500, 32'h1, 32'h0);
    program_words.end_cmd();
    load_program(0, program_words);

    // length of the run from the run-now write, which repeats exactly
    reg_write(RegRunNow, 32'h1);
    start = cycle;
    wait_runs_done(1);
    length = run_end_cycle - start;
    expect_result(last_prediction, ResultFail, ErrNone, "timed run");

    for (int offset = -8; offset <= 8; offset++) begin
      // a FAIL event is never lost to a clear of its bit
      reg_write(RegIrqStatus, 32'hF);
      wait_cycles(3);
      irq_seen = 1'b0;
      timed_run_with_write(0, longint'(length) + offset, RegIrqStatus, 32'h1);
      reg_read(RegIrqStatus, status);
      checks++;
      if (!status[IrqFailBit] && !irq_seen)
        mismatch($sformatf("IRQ_STATUS.FAIL cleared at offset %0d without irq_o rising: the event was lost", offset));
      state.irq_status = status[IrqW-1:0];
      cover_hit(status[IrqFailBit] ? "meet_irq_kept" : "meet_irq_cleared");

      // counters are cleared whole, before or after the event
      timed_run_with_write(0, longint'(length) + offset, RegCtrl, 32'h4);
      reg_read(RegRunCount, count_a);
      reg_read(RegFailCount, count_b);
      checks++;
      if (count_a != count_b || count_a > 1)
        mismatch($sformatf("COUNTER_CLEAR at offset %0d: RUN_CNT %0d and FAIL_CNT %0d", offset, count_a, count_b));
      cover_hit(count_a == 0 ? "meet_counters_zero" : "meet_counters_one");
      state.run_cnt = count_a[15:0];
      state.fail_cnt = count_b[15:0];

      // the log is emptied whole, before or after the entry
      timed_run_with_write(0, longint'(length) + offset, RegCtrl, 32'h8);
      reg_read(RegLogCount, log_count);
      reg_read(RegLogBase, log_a);
      checks++;
      if (!((log_count == 32'h0001_0001 && log_a != 0) || (log_count == 0 && log_a == 0)))
        mismatch($sformatf("LOG_CLEAR at offset %0d: LOG_COUNT %08h with LOG_A(0) %08h", offset, log_count, log_a));
      cover_hit(log_count == 0 ? "meet_log_empty" : "meet_log_kept");

      state.log_count = log_count[15:0];
      state.log_kept = log_count[18:16];
      if (log_count == 0) begin
        state.log_a[0] = '0;
        state.log_b[0] = '0;
      end
    end

    // an abort near the end: the run's own result or ABORT, as the model allows
    for (int offset = -30; offset <= 2; offset++) begin
      reg_write(RegCtrl, 32'h8);
      timed_run_with_write(0, longint'(length) + offset, RegCtrl, 32'h2);
      cover_hit(last_prediction.result.error == ErrAbort ? "meet_abort_taken" : "meet_abort_own_result");
      clear_after(last_prediction);
      check_results(0);
    end
    reg_write(RegCtrl, 32'hC);
    check_results(0);
    expect_true("the sweeps cross the run's end", cover_hits.exists("meet_irq_kept") && cover_hits.exists("meet_irq_cleared") &&
                cover_hits.exists("meet_counters_zero") && cover_hits.exists("meet_counters_one") &&
                cover_hits.exists("meet_log_empty") && cover_hits.exists("meet_log_kept") &&
                cover_hits.exists("meet_abort_taken") && cover_hits.exists("meet_abort_own_result"));
  endtask

  // periods, grace, enables, run-now requests and idle inputs at random, every pick against the model
  task automatic compare_schedule();
    int unsigned started;
    logic [31:0] due_value;
    logic [31:0] overdue_value;
    logic [31:0] count_value;
    mid_tick();
    if (in_run && !run_tile_known) return;
    started = runs_started;
    reg_read(RegDue, due_value);
    reg_read(RegOverdue, overdue_value);
    reg_read(RegOverdueCount, count_value);
    if (runs_started != started || cycle - last_tick_cycle > tick_period - 4) return;
    expect_word("DUE", due_value, state.read(RegDue));
    expect_word("OVERDUE", overdue_value, state.read(RegOverdue));
    expect_word("OVERDUE_CNT", count_value, state.read(RegOverdueCount));
    if (count_value != state.read(RegOverdueCount) || due_value != state.read(RegDue)) show_schedule();
    cover_hit("schedule_compared");
  endtask

  task automatic test_sched_random();
    sched_program program_words;
    logic [63:0] value;
    int unsigned steps;
    if (!$value$plusargs("steps=%d", steps)) steps = 80;
    setup_defaults();
    end_programs();
    program_words = new();
    program_words.wait_ticks(1);
    program_words.end_cmd();
    for (int t = 0; t < NumTiles; t += 3) load_program(t, program_words);
    reg_write(RegPrescale, 63);
    wait_cycles(500);
    reg_write_between_ticks(RegGrace, rng.below(4));
    for (int t = 0; t < NumTiles; t++) begin
      reg_write_between_ticks(tile_reg(t, TilePeriod), rng.below(6));
      if (rng.percent(70)) reg_write_between_ticks(tile_reg(t, TileCtrl), 1);
    end
    idle_random = 1'b1;
    foreach (idle_pin[t]) idle_pin[t] = -1;
    reg_write_between_ticks(RegCtrl, 1);
    repeat (steps) begin
      value = rng.next();
      case (rng.below(8))
        0: reg_write(RegRunNow, value[31:0] & value[63:32]);
        1: begin
          int unsigned t;
          t = rng.below(NumTiles);
          reg_write_between_ticks(tile_reg(t, TileCtrl), state.tile_enable[t] ? 0 : 1);
        end
        2: reg_write_between_ticks(tile_reg(rng.below(NumTiles), TilePeriod), rng.below(6));
        3: reg_write_between_ticks(RegOverdue, value[31:0]);
        4: if (rng.percent(50)) reg_write_between_ticks(RegIrqStatus, 32'h8);
           else reg_write_between_ticks(RegGrace, rng.below(4));
        5: compare_schedule();
        default: wait_cycles(50 + rng.below(300));
      endcase
      if (compare_all) compare_schedule();
    end
    reg_write_between_ticks(RegCtrl, 0);
    foreach (idle_pin[t]) idle_pin[t] = 1;
    wait_cycles(400);
    while (busy_q || in_run || state.mask_of(state.run_now) != 0) @(negedge vif.clk);
    wait_cycles(100);
    while (busy_q || in_run) @(negedge vif.clk);
    foreach (state.run_now_unsure[t]) state.run_now_unsure[t] = 1'b0;
    wait_cycles(20);
    reg_expect(RegRunCount, "RUN_CNT");
    reg_expect(RegRunNow, "RUN_NOW");
    reg_expect(RegOverdueCount, "OVERDUE_CNT");
    reg_expect(RegIrqStatus, "IRQ_STATUS");
    expect_true("the schedule was compared at least once", cover_hits.exists("schedule_compared"));
  endtask

  // a period shorter than the run: the tile becomes due again during its own run
  task automatic test_overdue_own_run();
    sched_program program_words;
    setup_defaults();
    end_programs();
    reg_write(RegPrescale, 63);
    wait_cycles(500);
    reg_write(RegGrace, 0);
    program_words = new();
    program_words.wait_ticks(4);
    program_words.end_cmd();
    load_program(0, program_words);
    foreach (idle_pin[t]) idle_pin[t] = 0;
    idle_pin[0] = 1;
    idle_pin[1] = 1;
    reg_write(tile_reg(0, TilePeriod), 0);
    reg_write(tile_reg(0, TileCtrl), 1);
    reg_write(tile_reg(1, TilePeriod), 0);
    reg_write(tile_reg(1, TileCtrl), 1);
    reg_write_between_ticks(RegCtrl, 1);
    while (!in_run) @(negedge vif.clk);
    repeat (16) begin
      compare_schedule();
      wait_cycles(4);
    end
    expect_true("the schedule was compared at least eight times",
                cover_hits.exists("schedule_compared") && cover_hits["schedule_compared"] >= 8);
    expect_true("the tile of the long run became overdue", state.overdue_cnt >= 2);
    reg_write_between_ticks(RegCtrl, 0);
    while (busy_q || in_run || state.mask_of(state.run_now) != 0) @(negedge vif.clk);
  endtask

  // payload words that look like SYNC words and headers, and long stalls of the ingress
  task automatic test_lookalikes();
    sched_image image;
    sched_program program_words;
    sched_prediction prediction;
    logic [31:0] records[$];
    logic [31:0] payload[$];
    logic [31:0] addr;
    setup_defaults();
    image = new();
    records.push_back(record_for(1));
    image.config_packet(4'h3, records);
    payload = {SyncCode, config_header(4'h3, 1), data_header(4'h3, 4, 2), SyncCode, 32'h0, SyncCode};
    image.data_packet(4'h3, 3, payload);
    image.sync();
    image.data_packet(4'h3, 2, payload);
    addr = place(image);
    program_words = stream_program(image, addr);
    load_program(1, program_words);
    net.scramble = 1'b0;
    run_one(1, prediction);
    expect_result(prediction, ResultPass, ErrNone, "lookalike payload");
    out_ready_percent = 3;
    run_one(1, prediction);
    expect_result(prediction, ResultPass, ErrNone, "lookalike payload under long stalls");
    out_ready_percent = 100;
    net.scramble = 1'b1;
  endtask

  // a run that gives up on a slow network, leaving its six packets in it
  task automatic slow_network_run(int unsigned tile);
    sched_program program_words;
    sched_prediction prediction;
    reg_write(RegPrescale, 9);
    reg_write(RegReturnTimeout, 10);
    net.delay = 400;
    program_words = new();
    program_words.end_cmd();
    load_program(tile, program_words);
    run_one(tile, prediction);
    expect_result(prediction, ResultError, ErrReturnTimeout, "run on a slow network");
    expect_true($sformatf("ten words of six packets in the network when busy_o fell, seen %0d", queued_at_end),
                queued_at_end == 10);
    clear_after(prediction);
    reg_write(RegReturnTimeout, 3000);
    net.delay = 10;
  endtask

  // the late words return during the next run, whose own reset sequence is lost
  task automatic test_late_words_timeout();
    sched_program program_words;
    sched_prediction prediction;
    int unsigned tile;
    setup_defaults();
    slow_network_run(2);
    tile = NumTiles - 3;
    program_words = new();
    program_words.end_cmd();
    load_program(tile, program_words);
    net.faults[0] = RetDrop;
    net.faults[1] = RetDrop;
    net.faults[2] = RetDrop;
    run_one(tile, prediction);
    expect_result(prediction, ResultError, ErrReturnTimeout, "reset sequence lost behind late words");
    expect_true($sformatf("the late words returned during the wait, %0d ignored", prediction.ignored_words),
                prediction.ignored_words == 10 && !prediction.marker_seen);
    clear_after(prediction);
    net.clear_faults();
    passing_run(tile);
  endtask

  // the late words return during a passing run
  task automatic test_late_words_pass();
    sched_program program_words;
    sched_prediction prediction;
    sched_image image;
    logic [31:0] records[$];
    logic [31:0] payload[$];
    int unsigned tile;
    setup_defaults();
    slow_network_run(2);
    tile = NumTiles - 3;
    image = new();
    records.push_back(record_for(tile));
    image.config_packet(4'h4, records);
    random_payload(payload, 8);
    image.data_packet(4'h4, 4, payload);
    program_words = new();
    program_words.wait_ticks(60);
    program_words.stream(image.words.size(), place(image));
    program_words.end_cmd();
    load_program(tile, program_words);
    run_one(tile, prediction);
    expect_result(prediction, ResultPass, ErrNone, "run with late words of another run");
    expect_true($sformatf("the late words returned before the marker, %0d ignored", prediction.ignored_words),
                prediction.ignored_words == 10 && prediction.marker_seen);
  endtask

  // the network stalls in mid-packet, and the rest of the packet returns during the next run
  task automatic test_late_words_partial();
    sched_program program_words;
    sched_prediction prediction;
    sched_image image;
    int unsigned runs_before;
    int unsigned tile;
    int unsigned left;
    setup_defaults();
    reg_write(RegReturnTimeout, 200);
    net.delay = 10;
    net.gap_percent = 0;
    tile = 2;
    image = good_image(tile, 4'h3, 4, 16);
    load_program(tile, stream_program(image, place(image)));
    // the late error sequence carries a bad CONFIG CRC and a bad DATA header
    net.faults[7] = RetCrc;
    net.faults[8] = RetHeader;
    runs_before = runs_done;
    reg_write(RegRunNow, 32'(1) << tile);
    while (!in_run) @(negedge vif.clk);
    while (in_run && run_back_words.size() < 5 + 5 + 20) @(negedge vif.clk);
    net.gap_percent = 100;
    wait_runs_done(runs_before + 1);
    prediction = last_prediction;
    wait_cycles(2);
    check_results(tile);
    expect_result(prediction, ResultError, ErrReturnMissing, "network stalled in mid-packet");
    left = queued_at_end;
    expect_true($sformatf("words left in the network when busy_o fell, seen %0d", left), left > 20);
    clear_after(prediction);
    net.clear_faults();

    // the network resumes once the next run has begun
    tile = NumTiles - 1;
    load_program(tile, plain_program(tile));
    runs_before = runs_done;
    reg_write(RegRunNow, 32'(1) << tile);
    while (!in_run) @(negedge vif.clk);
    net.gap_percent = 0;
    wait_runs_done(runs_before + 1);
    prediction = last_prediction;
    wait_cycles(2);
    check_results(tile);
    expect_result(prediction, ResultPass, ErrNone, "run after a stalled network");
    expect_true($sformatf("the rest of the stalled run returned before the marker, %0d ignored", prediction.ignored_words),
                prediction.ignored_words == left && prediction.marker_seen);
  endtask

  // stored CONFIG global words with bits 31:16 set
  task automatic global_word_run(int unsigned tile, sched_program program_words, logic [31:0] at, string what);
    sched_prediction prediction;
    load_program(tile, program_words);
    run_one(tile, prediction);
    expect_result(prediction, ResultError, ErrFormat, what);
    expect_word($sformatf("%s: log value", what), prediction.result.value, at);
    clear_after(prediction);
    passing_run(tile);
  endtask

  task automatic test_global_word();
    sched_image image;
    sched_program program_words;
    sched_prediction prediction;
    logic [31:0] records[$];
    logic [31:0] payload[$];
    logic [31:0] addr;
    logic [31:0] globals[$];
    int unsigned tile;
    setup_defaults();
    globals = {32'h0001_0000, 32'h8000_0007, 32'hFFFF_FFFF, 32'h0100_01FF};
    foreach (globals[k]) begin
      tile = k % NumTiles;
      image = new();
      records.delete();
      if (k != 1) records.push_back(record_for(k == 2 ? other_tile(tile) : tile));
      image.sync();
      image.config_packet(4'h5, records, globals[k]);
      random_payload(payload, 6);
      image.data_packet(4'h5, 3, payload);
      addr = place(image);
      global_word_run(tile, stream_program(image, addr, k == 2), addr + 8, $sformatf("global word %08h", globals[k]));
    end

    // the second CONFIG of an image, after a packet that was sent whole
    image = new();
    records = {record_for(1 % NumTiles)};
    image.config_packet(4'h2, records);
    random_payload(payload, 4);
    image.data_packet(4'h2, 2, payload);
    image.config_packet(4'h3, records, 32'h0002_0003);
    addr = place(image);
    global_word_run(1 % NumTiles, stream_program(image, addr), addr + 4 * 12, "second global word");

    // bits 15:0 are sent as stored
    image = new();
    image.config_packet(4'h6, records, 32'h0000_FFFF);
    image.data_packet(4'h6, 2, payload);
    addr = place(image);
    load_program(1 % NumTiles, stream_program(image, addr));
    run_one(1 % NumTiles, prediction);
    expect_result(prediction, ResultPass, ErrNone, "global word with bits 15:0 set");
  endtask

  // the read that ends a POLL, against the setup cycle of its first read
  task automatic poll_case(int unsigned tile, logic [23:0] timeout, int waits, int unsigned mismatches,
                           bit not_run);
    sched_program program_words;
    sched_prediction prediction;
    longint unsigned starts[$];
    longint unsigned answers[$];
    int unsigned reads;
    int unsigned expected;
    logic [15:0] where;
    where = 16'h0520;
    net_slow.delete();
    if (waits >= 0) net_slow[where] = waits;
    net.regs[where] = mismatches > 0 ? 32'h0000_0001 : 32'h0000_0000;
    repeat (mismatches) net.push_script(where, 32'h0000_0000);
    reg_write(RegPollTimeout, timeout);
    program_words = new();
    program_words.poll(where, 32'h1, 32'h1, 1'b0, not_run);
    program_words.end_cmd();
    load_program(tile, program_words);
    run_one(tile, prediction);
    net.script.delete();

    // the first access of a run is the EPOCH read
    for (int i = 1; i < run_apb.size(); i++) begin
      starts.push_back(run_apb[i].start);
      answers.push_back(run_apb[i].finish);
    end
    reads = answers.size();
    expected = poll_end_read(starts, answers, timeout) + 1;
    if (mismatches == 0 || expected <= mismatches) begin
      expect_result(prediction, not_run ? ResultNotRun : ResultFail, ErrNone,
                    $sformatf("POLL_TIMEOUT %0d, %0d wait states", timeout, waits));
      checks++;
      if (reads == 0 || reads != expected)
        mismatch($sformatf("POLL_TIMEOUT %0d, %0d wait states: %0d reads, the last answered %0d cycles after the first setup, expected %0d reads",
                           timeout, waits, reads, reads > 0 ? answers[reads-1] - starts[0] : 0, expected));
    end else begin
      expect_result(prediction, ResultPass, ErrNone, $sformatf("POLL_TIMEOUT %0d matching at read %0d", timeout,
                                                               mismatches + 1));
      expect_true($sformatf("POLL_TIMEOUT %0d: %0d reads up to the match, expected %0d", timeout, reads, mismatches + 1),
                  reads == mismatches + 1);
    end
  endtask

  task automatic test_poll_timing();
    logic [23:0] timeouts[$];
    int unsigned runs;
    int unsigned matched;
    int unsigned cut_short;
    setup_defaults();
    matched = 0;
    cut_short = 0;
    timeouts = {24'd0, 24'd1, 24'd2, 24'd45, 24'd99, 24'd118};
    runs = 0;
    for (int waits = 0; waits <= 3; waits++) begin
      net.wait_max = waits == 3 ? 3 : 0;
      foreach (timeouts[k]) begin
        poll_case(runs % NumTiles, timeouts[k], waits == 3 ? -1 : waits, 0, runs % 2);
        runs++;
      end
    end

    // a match after three mismatching reads, which the limit can cut short
    net.wait_max = 3;
    for (int unsigned limit = 2; limit <= 26; limit += 4) begin
      poll_case(runs % NumTiles, limit, -1, 3, runs % 2);
      if (last_prediction.result.result == ResultPass) matched++;
      else cut_short++;
      runs++;
    end
    expect_true($sformatf("the limit cut %0d polls short and let %0d match", cut_short, matched),
                cut_short > 0 && matched > 0);
    net.wait_max = 2;
    net_slow.delete();
  endtask

  task automatic run_test(string name);
    start_bench();
    case (name)
      "smoke": test_smoke();
      "registers": test_registers();
      "commands": test_commands();
      "wait_ticks": test_wait_ticks();
      "verdicts": test_verdicts();
      "flash_errors": test_flash_errors();
      "axi_errors": test_axi_errors();
      "format_errors": test_format_errors();
      "command_limit": test_command_limit();
      "t5": test_t5();
      "return_errors": test_return_errors();
      "return_early": test_return_early();
      "return_timing": test_return_timing();
      "apb_errors": test_apb_errors();
      "apb_timeout": test_apb_timeout();
      "abort": test_abort();
      "epochs": test_epochs();
      "stale_epoch": test_stale_epoch();
      "pick_order": test_pick_order();
      "run_now_due": test_run_now_due();
      "hold_stopped": test_hold_stopped();
      "overdue": test_overdue();
      "t4": test_t4();
      "flash_layout": test_flash_layout();
      "regs_during_run": test_regs_during_run();
      "reset_phases": test_reset_phases();
      "meet_clear": test_meet_clear();
      "sched_random": test_sched_random();
      "overdue_own_run": test_overdue_own_run();
      "lookalikes": test_lookalikes();
      "late_words_timeout": test_late_words_timeout();
      "late_words_pass": test_late_words_pass();
      "late_words_partial": test_late_words_partial();
      "global_word": test_global_word();
      "poll_timing": test_poll_timing();
      "random": test_random();
      default: mismatch($sformatf("no test named %s", name));
    endcase
    wait_cycles(20);
    expect_true("no run left unjudged", !vif.busy && !run_unresolved);
  endtask

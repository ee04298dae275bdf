  task automatic check_irq();
    repeat (4) @(posedge clk_i);
    check(irq === model.irq(), $sformatf("irq_o %b, expected %b", irq, model.irq()));
  endtask

  // read whose expected value is not known to the model
  task automatic read_raw(logic [12:0] addr, output logic [31:0] rdata);
    result_t result;
    apb_access(1'b0, addr, '0, result);
    check(!result.cut && !result.error, $sformatf("read 0x%03h: pslverr %b", addr, result.error));
    rdata = result.rdata;
  endtask

  // Decides what an access met by a bus reset may have done, and brings the
  // model to the state that the register file must be in after the reset.
  task automatic judge_bus_reset(bit write, logic [12:0] target, logic [31:0] old_value,
                                 logic [31:0] value, result_t result, bit reset_certain);
    logic [31:0] width;
    logic [31:0] seen;
    bit was_reset;
    string what;
    what = $sformatf("%s 0x%03h", write ? "write" : "read", target);
    check(!result.cut, {what, ": cut without an apb reset"});
    if (write || result.error) check(result.rdata === '0, {what, ": prdata not zero"});

    // scramble_registers left WIDTH away from its reset value
    read_raw(AddrWidth, width);
    was_reset = width == model.reset_value(AddrWidth);
    if (reset_certain) check(was_reset, {what, ": bus domain kept its registers over a bus reset"});
    if (!reset_certain) check(width == model.read(AddrWidth) || was_reset,
                              $sformatf("%s: WIDTH reads 0x%08h", what, width));
    if (was_reset) model.reset();

    if (!write) begin
      if (!result.error) begin
        check(result.rdata == old_value || (was_reset && result.rdata == model.reset_value(target)),
              $sformatf("%s: read 0x%08h, expected 0x%08h or the reset value", what, result.rdata,
                        old_value));
      end
    end else if (result.error) begin
      read_raw(target, seen);
      check(seen == model.read(target),
            $sformatf("%s answered with pslverr but performed: reads 0x%08h, expected 0x%08h", what,
                      seen, model.read(target)));
    end else begin
      read_raw(target, seen);
      check(seen == value || (was_reset && seen == model.reset_value(target)),
            $sformatf("%s: reads 0x%08h, expected 0x%08h or the reset value", what, seen, value));
      if (seen == value) model.write(target, value);
    end
    check_all_registers();
  endtask

  function automatic realtime longer(realtime first, realtime second);
    return first > second ? first : second;
  endfunction

  task automatic wait_until(realtime moment);
    if ($realtime < moment) #(moment - $realtime);
  endtask

  task automatic test_registers();
    logic [31:0] id;
    logic [31:0] epoch;
    logic [31:0] words[$];
    logic [31:0] values[$];
    logic [12:0] unmapped[$];
    result_t result;

    // reset values and identity
    check_all_registers();
    expect_access(1'b0, AddrId, '0, id);
    check(id[31:16] == 16'hC0E5, $sformatf("ID CODE 0x%04h", id[31:16]));
    check(id[15:8] == 8'h01, $sformatf("ID VERSION 0x%02h", id[15:8]));
    check(id[7:0] == NumCores, $sformatf("ID CORES %0d", id[7:0]));
    check(irq === 1'b0, "irq_o high after reset");

    // read-write
    values = {32'h0, 32'h1, 32'hFFFF_FFFE, 32'h2};
    foreach (values[i]) begin
      write_reg(AddrWidth, values[i]);
      read_reg(AddrWidth);
    end
    values = {32'hFFFF_FFFF, 32'h0000_005A, 32'h0};
    foreach (values[i]) begin
      write_reg(AddrIrqEn, values[i]);
      read_reg(AddrIrqEn);
      check_irq();
    end
    values = {32'hF, 32'hFFFF_FFF0, 32'h7, 32'h2};
    for (int unsigned c = 0; c < NumCores; c++) begin
      foreach (values[i]) begin
        write_reg(core_settle_addr(c), values[i]);
        read_reg(core_settle_addr(c));
      end
    end
    write_reg(AddrCtrl, 32'hFFFF_FFFE);
    read_reg(AddrCtrl);

    // read-only, ignored without an error
    write_reg(AddrId, 32'h0);
    write_reg(AddrStaleCnt, 32'hFFFF);
    write_reg(AddrCrcCnt, 32'hFFFF);
    write_reg(AddrEpoch, 32'h1F1F);
    write_reg(AddrErr, 32'hFFFF_FF80);
    for (int unsigned c = 0; c < NumCores; c++) write_reg(core_status_addr(c), 32'hFFFF_FFFF);
    check_all_registers();

    // refused width
    write_reg(AddrWidth, 32'h1);
    write_reg(AddrWidth, 32'h3);
    write_reg(AddrWidth, 32'hFFFF_FFFF);
    write_reg(AddrWidth, 32'h7);
    read_reg(AddrWidth);
    write_reg(AddrWidth, 32'h2);

    // unmapped, including unaligned aliases of mapped registers
    unmapped = {13'h001, 13'h002, 13'h003, 13'h00A, 13'h011, 13'h01D, 13'h020, 13'h024, 13'h120,
                13'h200, 13'h3FC, 13'h401, 13'h405, 13'h406, 13'h450, 13'h45C, 13'h480, 13'h4FC,
                13'h501, 13'h507, 13'h550, 13'h5FC, 13'h600, 13'h604, 13'h700, 13'h704, 13'h1F00,
                13'h1F04, 13'h1FFC};
    repeat (24) begin
      logic [12:0] address;
      do address = 13'($urandom); while (model.run_register(address));
      unmapped.push_back(address);
    end
    foreach (unmapped[i]) begin
      write_reg(unmapped[i], 32'hFFFF_FFFF);
      read_reg(unmapped[i]);
    end
    check_all_registers();

    // header error, write-one-to-clear and interrupt
    send_bad_header();
    read_reg(AddrErr);
    check_irq();
    write_reg(AddrIrqEn, 32'h1 << ErrHeader);
    check_irq();
    write_reg(AddrErr, 32'h0);
    write_reg(AddrErr, 32'h7E);
    read_reg(AddrErr);
    check_irq();
    write_reg(AddrErr, 32'h1);
    read_reg(AddrErr);
    check_irq();

    // stale packets, their count and the counter clear
    repeat (3) send_stale_data();
    read_reg(AddrErr);
    read_reg(AddrStaleCnt);
    write_reg(AddrIrqEn, 32'h1 << ErrStale);
    check_irq();
    write_reg(AddrCtrl, 32'h1);
    read_reg(AddrStaleCnt);
    read_reg(AddrCtrl);
    read_reg(AddrErr);
    write_reg(AddrErr, 32'h1 << ErrStale);
    read_reg(AddrErr);
    check_irq();

    // rejected CONFIG
    config_packet(4'd3, 1, 1'b1, words);
    stream_packet(words);
    model.err[ErrCfgReject] = 1'b1;
    read_reg(AddrErr);
    read_reg(AddrEpoch);
    write_reg(AddrErr, 32'h1 << ErrCfgReject);

    // accepted CONFIG, then applied by a DATA header
    config_packet(4'd3, 1, 1'b0, words);
    stream_packet(words);
    model.epoch = 13'h1300;
    read_reg(AddrErr);
    read_reg(AddrEpoch);
    stream_packet({data_header(4'd3, 1, 0)});
    apb_access(1'b0, AddrEpoch, '0, result);
    epoch = result.rdata;
    check(!result.error && epoch[4:0] == 5'h13 && epoch[12] == 1'b0 && epoch[31:13] == '0 &&
          epoch[7:5] == '0 && (epoch[11:8] == 4'h3 || epoch[11:8] == 4'h0),
          $sformatf("EPOCH after apply 0x%08h, expected active 3 and no pending set", epoch));
    model.epoch = epoch[12:0];
    read_reg(AddrErr);

    // frame length mismatch, frame CRC, then CONFIG with the active epoch, which retires it
    stream_packet({data_header(4'd3, 2, 0)});
    model.stale_event();
    model.err[ErrLayoutMismatch] = 1'b1;
    read_reg(AddrErr);
    stream_packet({data_header(4'd3, 1, 1), 32'h1234_5678, crc32_words({32'h1234_5678}) ^ 32'h1});
    model.crc_event();
    stream_packet({data_header(4'd3, 1, 1), 32'h8765_4321, crc32_words({32'h8765_4321})});
    stream_packet(words);
    model.err[ErrCfgEpoch] = 1'b1;
    model.layout_lost = 1'b1;
    model.epoch[5] = 1'b1;
    read_reg(AddrErr);
    read_reg(AddrEpoch);
    check_all_registers();
    write_reg(AddrIrqEn, 32'hFF);
    check_irq();
    write_reg(AddrErr, 32'h7F);
    check_irq();
    write_reg(AddrIrqEn, 32'h800);
    check_irq();
    write_reg(AddrErr, 32'h800);
    check_irq();
    write_reg(AddrCtrl, 32'h1);
    check_all_registers();

    // a bus reset returns every register to its reset value
    scramble_registers();
    send_bad_header();
    send_stale_data();
    check_all_registers();
    pulse_reset(BusReset, 3.1, 50.0);
    settle();
    model.reset();
    check_all_registers();
    check_irq();
  endtask

  task automatic bus_reset_case(bit write, realtime offset, realtime length, int unsigned index);
    logic [12:0] target;
    logic [31:0] old_value;
    logic [31:0] value;
    result_t result;
    realtime fall;
    longint unsigned edges_before;
    bit old_request;

    scramble_registers();
    target = index % 2 == 0 ? AddrIrqEn : core_settle_addr((index / 2) % NumCores);
    old_value = model.read(target);
    value = fresh_value(target);

    @(posedge pclk_i);
    fall = $realtime + pclk_period + offset;
    edges_before = bus_reset_edges;
    scenario = $sformatf("rst_ni low %0.1f ns from %0.2f ns after the setup edge", length, offset);
    fork
      pulse_reset(BusReset, pclk_period + offset, length);
    join_none
    apb_access(write, target, value, result);
    wait_until(fall + length);
    #0.1;

    // an old request must not wait for the end of a long reset
    old_request = fall - result.start >= 6 * pclk_period;
    if (old_request && result.finish > fall && length > 20 * pclk_period) begin
      check(result.finish < fall + length,
            $sformatf("access waiting %0.1f ns at the reset ended only after it",
                      fall - result.start));
    end
    settle();
    judge_bus_reset(write, target, old_value, value, result, bus_reset_edges != edges_before);
    scenario = "";
  endtask

  task automatic bus_reset_sweep(realtime lengths[$]);
    realtime latency;
    realtime span;
    int unsigned steps;
    int unsigned index;
    access_latency(latency);
    if (!$value$plusargs("steps=%d", steps)) steps = 20;
    span = latency + 2 * pclk_period;
    index = 0;
    foreach (lengths[l]) begin
      for (int unsigned s = 0; s < steps; s++) begin
        for (int write = 1; write >= 0; write--) begin
          realtime offset;
          offset = -pclk_period + span * s / steps + (span / steps) * $urandom_range(999) / 1000.0;
          bus_reset_case(write[0], offset, lengths[l], index);
          index++;
        end
      end
    end
  endtask

  task automatic test_bus_reset_access();
    bus_reset_sweep({3.0, 10.0, 2 * pclk_period + 0.3, 3 * pclk_period + 0.7,
                     longer(40 * pclk_period, 400.0)});
  endtask

  // pulses shorter than a clk_i period, which the bus domain may miss
  task automatic test_bus_reset_glitch();
    bus_reset_sweep({0.4, 1.0, 1.8});
  endtask

  task automatic apb_reset_case(bit write, realtime offset, realtime length, int unsigned index);
    logic [12:0] target;
    logic [31:0] old_value;
    logic [31:0] value;
    logic [31:0] second_value;
    logic [31:0] seen;
    result_t first;
    result_t second;
    realtime fall;
    bit second_write;

    scramble_registers();
    target = index % 2 == 0 ? AddrIrqEn : core_settle_addr((index / 2) % NumCores);
    old_value = model.read(target);
    value = fresh_value(target);

    @(posedge pclk_i);
    fall = $realtime + pclk_period + offset;
    scenario = $sformatf("presetn_i low %0.1f ns from %0.2f ns after the setup edge", length, offset);
    fork
      pulse_reset(ApbReset, pclk_period + offset, length);
    join_none
    apb_access(write, target, value, first);
    if (!first.cut) begin
      check(!first.error, $sformatf("access ended before presetn_i with pslverr"));
      if (write) model.write(target, value);
      else check(first.rdata == old_value, $sformatf("read 0x%08h before presetn_i", first.rdata));
    end

    // first pclk cycle after presetn_i rises
    wait_until(fall + length);
    wait (presetn_i);
    @(posedge pclk_i);
    second_write = index % 3 != 2;
    do begin
      second_value = $urandom & (target == AddrIrqEn ? 32'h7F : 32'hF);
    end while (second_value == value || second_value == old_value);
    apb_access_now(second_write, target, second_value, second);
    check(!second.cut && !second.error,
          $sformatf("access in the first cycle after presetn_i: cut %0d pslverr %b", second.cut,
                    second.error));
    if (second_write) begin
      check(second.rdata == '0, "prdata not zero on a write");
      model.write(target, second_value);
    end else if (first.cut && write) begin
      check(second.rdata == old_value || second.rdata == value,
            $sformatf("read after a cut write 0x%08h, expected 0x%08h or 0x%08h", second.rdata,
                      old_value, value));
      model.write(target, second.rdata);
    end else begin
      check(second.rdata == model.read(target),
            $sformatf("read after presetn_i 0x%08h, expected 0x%08h", second.rdata,
                      model.read(target)));
    end
    settle();
    check_all_registers();
    scenario = "";
  endtask

  task automatic test_apb_reset_access();
    realtime latency;
    realtime lengths[$];
    realtime span;
    int unsigned steps;
    int unsigned index;
    access_latency(latency);
    lengths = {10.3, longer(4 * pclk_period, 10.3) + 0.4,
               longer(40 * pclk_period, 400.0)};
    if (!$value$plusargs("steps=%d", steps)) steps = 20;
    span = latency + 2 * pclk_period;
    index = 0;
    foreach (lengths[l]) begin
      for (int unsigned s = 0; s < steps; s++) begin
        for (int write = 1; write >= 0; write--) begin
          realtime offset;
          offset = -pclk_period + span * s / steps + (span / steps) * $urandom_range(999) / 1000.0;
          apb_reset_case(write[0], offset, lengths[l], index);
          index++;
        end
      end
    end
  endtask

  task automatic test_first_cycle();
    result_t first;
    realtime released;
    logic [12:0] target;
    logic [31:0] value;
    longint unsigned transfers;
    realtime length;
    int unsigned errors;

    // power-up: both resets released together
    repeat (4) begin
      @(posedge clk_i);
      #($urandom_range(2499) * 1ps);
      rst_ni = 1'b0;
      presetn_i = 1'b0;
      tile_ctl_rst_ni = 1'b0;
      #(($urandom_range(180) + 20) * 1ns + $urandom_range(999) * 1ps);
      rst_ni = 1'b1;
      presetn_i = 1'b1;
      tile_ctl_rst_ni = 1'b1;
      model.reset();
      released = $realtime;

      // Back-to-back reads until one is served. The APB side samples the
      // crossing from the third pclk_i edge after presetn_i rises, so a
      // transfer that starts earlier is decided there.
      @(posedge pclk_i);
      apb_access_now(1'b0, AddrId, '0, first);
      errors = 0;
      forever begin
        realtime decided;
        window_e allowed;
        decided = first.setup_end;
        if (pclk_edge_after(preset_rise_at, 3) > decided) decided = pclk_edge_after(preset_rise_at, 3);
        allowed = window_for(decided);
        check(!first.cut, "transfer after power-up cut");
        check(allowed != WindowServe || !first.error,
              $sformatf("transfer decided %0.3f ns after rst_ni rose ended with pslverr",
                        decided - released));
        check(allowed != WindowError || first.error,
              $sformatf("transfer decided %0.3f ns after rst_ni rose served inside the window",
                        decided - released));
        if (!first.error) break;
        check(first.rdata == '0, $sformatf("pslverr with data 0x%08h", first.rdata));
        errors++;
        if (errors > 16) abort_test("no transfer served after power-up");
        apb_access_now(1'b0, AddrId, '0, first);
      end
      check(!first.error && first.rdata == model.read(AddrId),
            $sformatf("first served access after power-up: pslverr %b prdata 0x%08h", first.error,
                      first.rdata));
      $display("power-up: %0d back-to-back transfers ended with pslverr before one was served",
               errors);
      settle();
      check_all_registers();
    end

    // rst_ni alone
    for (int iteration = 0; iteration < 8; iteration++) begin
      scramble_registers();
      if (iteration % 4 == 0) send_bad_header();
      target = iteration % 2 == 0 ? AddrIrqEn : core_settle_addr(iteration / 2 % NumCores);
      value = fresh_value(target);
      length = 3.0 + $urandom_range(300_000) * 1ps;
      pulse_reset(BusReset, $urandom_range(20_000) * 1ps, length);
      @(posedge pclk_i);
      apb_access_now(iteration % 3 != 2, target, value, first);

      // The pulse covers a clock edge, so the bus domain resets. A transfer in
      // the first cycle after it ends as the window says. An error at once
      // comes with no wait state, and one given by the bus side after the
      // reset comes later. Either way the transfer is not performed.
      model.reset();
      case (window_for(first.setup_end))
        WindowServe: check(!first.error, "transfer after the window ended with pslverr");
        WindowError: check(first.error && first.waits == 0,
                           $sformatf("transfer inside the window: pslverr %b after %0d waits",
                                     first.error, first.waits));
        default: ;
      endcase
      if (first.error) begin
        check(first.rdata == '0, $sformatf("pslverr in the first cycle after rst_ni: prdata 0x%08h",
                                           first.rdata));
      end else if (iteration % 3 != 2) begin
        model.write(target, value);
      end else begin
        check(first.rdata == model.read(target),
              $sformatf("read in the first cycle after rst_ni: prdata 0x%08h, expected 0x%08h",
                        first.rdata, model.read(target)));
      end
      settle();
      check_all_registers();
    end

    // presetn_i alone
    for (int iteration = 0; iteration < 8; iteration++) begin
      logic [31:0] unused;
      scramble_registers();
      target = iteration % 2 == 0 ? AddrIrqEn : core_settle_addr(iteration / 2 % NumCores);
      value = fresh_value(target);
      length = 10.3 + $urandom_range(200_000) * 1ps;
      pulse_reset(ApbReset, $urandom_range(20_000) * 1ps, length);
      @(posedge pclk_i);
      apb_access_now(iteration % 3 != 2, target, value, first);
      check(!first.cut && !first.error,
            $sformatf("access in the first cycle after presetn_i: pslverr %b", first.error));
      if (iteration % 3 != 2) model.write(target, value);
      else check(first.rdata == model.read(target), $sformatf("read 0x%08h", first.rdata));
      settle();
      check_all_registers();
    end

    // tile_ctl_rst_ni alone, with an access during it
    for (int iteration = 0; iteration < 8; iteration++) begin
      realtime rise;
      scramble_registers();
      target = iteration % 2 == 0 ? AddrIrqEn : core_settle_addr(iteration / 2 % NumCores);
      length = 20.0 + $urandom_range(400_000) * 1ps;
      rise = $realtime + length;
      fork
        pulse_reset(TileReset, 0.0, length);
      join_none
      read_reg(target);
      wait_until(rise);
      #0.1;
      @(posedge pclk_i);
      value = fresh_value(target);
      apb_access_now(1'b1, target, value, first);
      check(!first.cut && !first.error,
            $sformatf("access in the first cycle after tile_ctl_rst_ni: pslverr %b", first.error));
      model.write(target, value);
      settle();
      check_all_registers();
    end

    // stream word offered in the first clk_i cycle after rst_ni, with and
    // without offering it during the reset
    for (int iteration = 0; iteration < 8; iteration++) begin
      int unsigned edges;
      length = 20.0 + $urandom_range(300_000) * 1ps;
      @(posedge clk_i);
      fork
        pulse_reset(BusReset, 0.3, length);
      join_none
      if (iteration % 2 == 1) begin
        in_data <= SyncWord;
        in_valid <= 1'b1;
      end
      @(posedge rst_ni);
      in_data = SyncWord;
      in_valid = 1'b1;
      transfers = stream_transfers;
      edges = 0;
      while (stream_transfers == transfers && edges < 64) begin
        @(posedge clk_i);
        edges++;
        #0.01;
      end
      check(stream_transfers == transfers + 1,
            $sformatf("SYNC offered after rst_ni not taken within %0d cycles", edges));
      check(edges >= 3, $sformatf("ingress took a word at edge %0d after rst_ni rose", edges));
      in_valid <= 1'b0;
      in_data <= '0;
      model.reset();
      stream_packet({data_header(4'd5, 1, 0)});
      model.stale_event();
      settle();
      check_all_registers();
    end
  endtask

  task automatic test_long_bus_reset();
    realtime latency;
    realtime length;
    realtime fall;
    realtime offset;
    int unsigned during;
    logic [12:0] list[$];
    access_latency(latency);
    model.mapped_addresses(list, 0);
    during = 0;
    for (int iteration = 0; iteration < 6; iteration++) begin
      logic [12:0] target;
      logic [31:0] old_value;
      logic [31:0] value;
      longint unsigned transfers;
      result_t straddle;
      result_t result;
      bit in_reset;

      scramble_registers();
      send_bad_header();
      send_stale_data();
      target = iteration % 2 == 0 ? AddrIrqEn : core_settle_addr(iteration / 2 % NumCores);
      old_value = model.read(target);
      value = fresh_value(target);
      length = longer(150 * pclk_period, 1500.0);

      // the source offers a SYNC word for the whole reset
      @(posedge clk_i);
      in_data <= SyncWord;
      in_valid <= 1'b1;

      @(posedge pclk_i);
      if (iteration == 0) offset = -0.6 * pclk_period;
      else offset = latency * $urandom_range(1000) / 1000.0;
      void'($value$plusargs("offset_ns=%f", offset));
      fall = $realtime + pclk_period + offset;
      scenario = $sformatf("rst_ni low %0.1f ns from %0.2f ns after the setup edge", length, offset);
      fork
        pulse_reset(BusReset, pclk_period + offset, length);
      join_none
      apb_access(1'b1, target, value, straddle);

      // every access once the reset has been caught ends at once with pslverr
      wait_until(fall);
      repeat (8) @(posedge clk_i);
      transfers = stream_transfers;
      in_reset = !rst_ni;
      repeat (8) @(posedge pclk_i);
      while ($realtime + 4 * pclk_period < fall + length) begin
        logic [12:0] addr;
        bit write;
        addr = list[$urandom_range(list.size() - 1)];
        write = $urandom_range(1);
        apb_access_now(write, addr, $urandom, result);
        check(!result.cut && result.error && result.waits == 0 && result.rdata == '0,
              $sformatf("%s 0x%03h during a bus reset: pslverr %b waits %0d prdata 0x%08h",
                        write ? "write" : "read", addr, result.error, result.waits, result.rdata));
        during++;
      end
      if (in_reset) begin
        wait_until(fall + length - 1.0);
        check(stream_transfers == transfers, "ingress took a word during a bus reset");
      end

      // the offered word is taken after the reset
      wait_until(fall + length);
      repeat (64) @(posedge clk_i);
      check(stream_transfers > transfers, "ingress took no word after a bus reset");
      in_valid <= 1'b0;
      in_data <= '0;
      settle();
      judge_bus_reset(1'b1, target, old_value, value, straddle, 1'b1);
      stream_packet({data_header(4'd5, 1, 0)});
      model.stale_event();
      read_reg(AddrErr);
      read_reg(AddrStaleCnt);
      scenario = "";
    end
    check(during > 0, "no access was made during a bus reset");
  endtask

  // A read is answered and the APB side takes the acknowledge at its next
  // pclk_i edge. A short bus reset follows, so the bus side leaves reset while
  // the request is still up and refuses it, two pclk_i edges before the APB
  // side loads the read data. The transfer must still return the register's
  // value.
  task automatic answered_read_case(int unsigned index, ref int unsigned reached);
    logic [12:0] target;
    logic [31:0] value;
    result_t result;
    realtime answered;
    realtime taken;
    realtime delay;
    realtime length;
    longint unsigned edges_before;
    int unsigned refusals_before;

    scramble_registers();
    target = index % 2 == 0 ? AddrIrqEn : core_settle_addr((index / 2) % NumCores);
    value = fresh_value(target);
    write_reg(target, value);
    delay = 0.3 + $urandom_range(4700) * 1ps;
    length = 5.0 + $urandom_range(20_000) * 1ps;
    scenario = $sformatf("rst_ni low %0.3f ns from %0.3f ns after the pclk_i edge that took the acknowledge",
                         length, delay);
    edges_before = bus_reset_edges;
    refusals_before = stale_refusals;

    fork
      apb_access(1'b0, target, '0, result);
      begin
        @(posedge u_harness.u_dut.u_apb_if.bus_ack);
        answered = $realtime;
        @(posedge pclk_i);
        taken = $realtime;
        pulse_reset(BusReset, delay, length);
      end
    join
    settle();

    check(bus_reset_edges - edges_before >= 2, "the bus domain was not reset");
    check(!result.cut, "read cut without an apb reset");
    check(!result.error && result.rdata === value,
          $sformatf("read of 0x%03h answered %0.3f ns before the reset: pslverr %b prdata 0x%08h, expected 0x%08h",
                    target, taken + delay - answered, result.error, result.rdata, value));
    if (stale_refusals != refusals_before) reached++;
    model.reset();
    check_all_registers();
    scenario = "";
  endtask

  task automatic test_answered_read_bus_reset();
    int unsigned reached;
    int unsigned cases;
    if (!$value$plusargs("steps=%d", cases)) cases = 24;
    reached = 0;
    for (int unsigned index = 0; index < cases; index++) answered_read_case(index, reached);
    $display("%0d of %0d reads met a refusal of their request after the bus reset", reached, cases);
    check(reached * 2 >= cases,
          $sformatf("only %0d of %0d reads met a refusal after the bus reset", reached, cases));
  endtask

  // presetn_i pulses shorter than a clk_i cycle, right after the request of a
  // write rises, so the bus side may take the request just before it falls.
  // The cut write may or may not be performed, and a write in the first
  // pclk_i cycle after the pulse must be.
  task automatic test_short_apb_reset();
    result_t first;
    result_t second;
    logic [12:0] target;
    logic [31:0] old_value;
    logic [31:0] value;
    logic [31:0] next_value;
    logic [31:0] seen;
    int unsigned cases;
    if (!$value$plusargs("steps=%d", cases)) cases = 200;
    for (int unsigned index = 0; index < cases; index++) begin
      scramble_registers();
      old_value = model.read(AddrIrqEn);
      value = fresh_value(AddrIrqEn);
      target = core_settle_addr(index % NumCores);
      next_value = fresh_value(target);
      scenario = $sformatf("case %0d", index);

      @(posedge pclk_i);
      fork
        apb_access_now(1'b1, AddrIrqEn, value, first);
        begin
          @(posedge u_harness.u_dut.u_apb_if.cross_req_q);
          #($urandom_range(2400) * 1ps);
          presetn_i = 1'b0;
          #(200ps + $urandom_range(1500) * 1ps);
          presetn_i = 1'b1;
        end
      join
      check(first.cut, "write not cut by presetn_i");

      wait (presetn_i);
      @(posedge pclk_i);
      apb_access_now(1'b1, target, next_value, second);
      check(!second.cut && !second.error,
            $sformatf("write in the first cycle after presetn_i: cut %0d pslverr %b", second.cut,
                      second.error));
      model.write(target, next_value);
      settle();

      read_raw(AddrIrqEn, seen);
      check(seen == old_value || seen == value,
            $sformatf("IRQ_EN reads 0x%08h after a cut write of 0x%08h, was 0x%08h", seen, value,
                      old_value));
      model.write(AddrIrqEn, seen);
      check_all_registers();
      scenario = "";
    end
  endtask

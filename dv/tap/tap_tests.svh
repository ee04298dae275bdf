  // fsm

  // Walks through Shift-DR and Shift-IR with random data, so every tdo bit
  // on the way tells whether the controller followed the model.
  task automatic probe();
    logic [63:0] data;
    logic [63:0] captured;
    logic [3:0] instruction;
    data = {$urandom, $urandom};
    scan_dr(data, 40, captured);
    scan_ir(InstrBypass, instruction);
    check(instruction === IrCapture, $sformatf("Capture-IR gave %b in the probe", instruction));
    scan_dr(data >> 7, 3, captured);
  endtask

  task automatic enter(tap_state_e state);
    reset_by_tms();
    load_ir(InstrBypass);
    go_to(state);

    // put a one on tdo so that a missing low level shows
    if (state == ShiftDr) clock(1'b0, 1'b1);
  endtask

  task automatic test_fsm();
    realtime periods[4];
    bit covered[NumStates][2];
    periods = '{100.0, 37.0, 12.0, 4.0};

    foreach (covered[state, tms_value]) begin
      tap_state_e expected;
      set_tck_period(periods[(state * 2 + tms_value) % 4]);
      enter(tap_state_e'(state));
      expected = next_state(tap_state_e'(state), bit'(tms_value));
      clock(bit'(tms_value));
      if (tap.state != expected) note_failure("bench: model transition");
      probe();
      covered[state][tms_value] = 1;
    end
    foreach (covered[state, tms_value]) begin
      if (!covered[state][tms_value]) begin
        note_failure($sformatf("bench: transition from %s with tms %0d not run", state_name(state), tms_value));
      end
    end

    // five tms-high clocks from every state
    for (int state = 0; state < NumStates; state++) begin
      set_tck_period(periods[state % 4]);
      enter(tap_state_e'(state));
      repeat (5) clock(1'b1);
      if (tap.state != TestLogicReset || tap.instruction != InstrIdcode) note_failure("bench: model not reset");
      probe();
    end

    // trst_ni from every state, with tck stopped or running while it is low
    for (int state = 0; state < NumStates; state++) begin
      set_tck_period(periods[(state + 1) % 4]);
      enter(tap_state_e'(state));
      #(tck_period / 4);
      trst_ni = 1'b0;
      tap.reset();
      #1ps;
      check(tdo === 1'b0, $sformatf("tdo_o %b right after trst_ni fell in %s", tdo, state_name(state)));
      if (state % 2 == 0) #($urandom_range(200, 5) * 1ns);
      else repeat ($urandom_range(4, 1)) clock(1'b1);
      trst_ni = 1'b1;
      clock(1'b1);
      clock(1'b1);
      probe();
    end
  endtask

  // identification and bypass

  // Shifts length plus eight bits and checks that the data register gives
  // its capture and then the first eight bits shifted in.
  task automatic check_length(logic [3:0] code, int unsigned length, logic [63:0] capture, bit capture_known);
    logic [63:0] data;
    logic [63:0] captured;
    data = {$urandom, $urandom};
    if (code == InstrRegAccess) begin
      data = data & 64'hFF;
      settle(1);
      ensure_instruction(code);
    end
    scan_dr(data, length + 8, captured);
    for (int i = 0; i < 8; i++) begin
      check(captured[length+i] === data[i],
            $sformatf("instruction %b: bit %0d of tdo is %b, expected tdi bit %0d", code, length + i,
                      captured[length+i], i));
    end
    if (capture_known) begin
      for (int i = 0; i < length; i++) begin
        check(captured[i] === capture[i], $sformatf("instruction %b: captured bit %0d is %b", code, i, captured[i]));
      end
    end
    if (code == InstrRegAccess) begin
      check_capture(captured[45:0], 1);
      launched(1'b0, AddrId, '0);
    end
  endtask

  task automatic test_idcode_bypass();
    logic [31:0] idcode;
    realtime periods[2];
    periods = '{50.0, 9.0};
    set_tck_period(50.0);

    // after the power-up trst_ni
    check_length(InstrIdcode, IdcodeLength, 64'(TapIdcode), 1);
    load_ir(InstrBypass);
    check_length(InstrBypass, BypassLength, '0, 1);

    // after Test-Logic-Reset through tms
    reset_by_tms();
    check_length(InstrIdcode, IdcodeLength, 64'(TapIdcode), 1);

    // after trst_ni
    load_ir(InstrBypass);
    trst_pulse(30.0);
    check_length(InstrIdcode, IdcodeLength, 64'(TapIdcode), 1);
    load_ir(4'b0000);
    trst_pulse(30.0);
    check_length(InstrIdcode, IdcodeLength, 64'(TapIdcode), 1);

    // every code, twice at different rates
    foreach (periods[pass]) begin
      set_tck_period(periods[pass]);
      for (int code = 0; code < 16; code++) begin
        load_ir(4'(code));
        case (4'(code))
          InstrIdcode: check_length(4'(code), IdcodeLength, 64'(TapIdcode), 1);
          InstrRegAccess: check_length(4'(code), AccessLength, '0, 0);
          InstrRegStatus: check_length(4'(code), StatusLength, '0, 0);
          default: check_length(4'(code), BypassLength, '0, 1);
        endcase
      end
    end

    // the register access of the length check was a read of ID
    settle(1);
    tap_read(AddrId, idcode);
    apb_check_all();
  endtask

  // register access

  task automatic registers_at_rate(realtime period);
    logic [12:0] list[$];
    logic [31:0] rdata;
    set_tck_period(period);

    // every mapped register
    regs.mapped_addresses(list);
    foreach (list[i]) tap_read(list[i], rdata);

    // writes from either port, read back from both
    foreach (list[i]) begin
      logic [12:0] addr;
      addr = list[i];
      if (!regs.writable(addr)) continue;
      tap_write(addr, regs.fresh_value(addr) | ($urandom & 32'hFFFF_FF00));
      apb_expect(addr);
      tap_read(addr, rdata);
      apb_write(addr, regs.fresh_value(addr));
      tap_read(addr, rdata);
    end

    // writes that change nothing
    tap_write(AddrCtrl, 32'h1);
    tap_write(AddrErr, 32'hFF);
    tap_write(AddrId, $urandom);
    tap_write(AddrStaleCnt, $urandom);
    tap_write(AddrCrcCnt, $urandom);
    tap_write(AddrEpoch, $urandom);
    for (int unsigned c = 0; c < NumCores; c++) begin
      tap_write(core_addr(c, CoreStatusOffset), 32'hFFF);
      tap_write(core_addr(c, CoreLbistCtrlOffset), 32'hFFFF_FFFE);
      tap_write(core_addr(c, CoreDiagCtrlOffset), 32'h1);
      tap_write(core_addr(c, 8'h20), $urandom);
      tap_write(core_addr(c, 8'h2C), $urandom);
      tap_write(core_addr(c, 8'h30), $urandom);
    end

    // refused and unmapped
    tap_write(AddrWidth, 32'h3);
    apb_expect(AddrWidth);
    regs.unmapped_addresses(list);
    foreach (list[i]) begin
      tap_write(list[i], $urandom);
      tap_read(list[i], rdata);
    end
    tap_read(AddrId, rdata);
    apb_check_all();
  endtask

  // A second Update-DR four edges after a launch, with TCK far faster than
  // clk_i. The answer needs two synchronizer stages each way and the two
  // cycle register pipeline, so BUSY is still set and the launch is ignored.
  task automatic check_ignored();
    logic [31:0] value;
    logic [5:0] status;
    logic [31:0] rdata;
    logic [45:0] captured;
    set_tck_period(3.0);
    value = regs.fresh_value(AddrIrqEn);
    prepare(1'b1, AddrIrqEn, value, captured, 1);
    go_to(UpdateDr);
    clock(1'b1);
    launched(1'b1, AddrIrqEn, value);
    clock(1'b0);
    clock(1'b1);
    clock(1'b1);
    clock(1'b0);
    ignored_expected = 1;
    set_tck_period(40.0);
    poll_idle(status);
    check_status(status, 1, "after a launch while BUSY");
    apb_expect(AddrIrqEn);
    tap_read(AddrIrqEn, rdata);
  endtask

  task automatic test_registers();
    logic [5:0] status;
    realtime periods[4];
    periods = '{100.0, 30.0, 12.0, 4.0};
    foreach (periods[i]) registers_at_rate(periods[i]);

    // Update-DR under REG_STATUS launches nothing
    set_tck_period(20.0);
    repeat (3) begin
      read_status(status);
      check_status(status, 1, "repeated status scan");
    end
    check_ignored();
    check_ignored();
  endtask

  // meeting accesses

  typedef enum int {
    TapReadApbWrite,
    TapWriteApbWrite,
    TapWriteApbRead
  } meeting_e;

  realtime meet_phase;
  bit meet_phase_known = 0;

  // whether two moments lie at the same phase of clk_i, to within a picosecond
  function automatic bit same_phase(realtime first, realtime second);
    real distance;
    distance = first - second;
    distance = distance - ClkPeriod * $floor(distance / ClkPeriod);
    return distance < 0.001 || ClkPeriod - distance < 0.001;
  endfunction

  // A pclk_i edge far enough ahead for the tap to reach it. With same_phase
  // set it lies at the phase of clk_i of the first meeting. Otherwise a pclk_i
  // period that is no multiple of the clk_i period would change the order
  // between the experiments of one offset.
  task automatic meeting_start(bit keep_phase, output realtime start);
    @(posedge pclk_i);
    start = $realtime + pclk_period;
    while (start < $realtime + 200.0) start += pclk_period;
    if (keep_phase && meet_phase_known) begin
      int unsigned edges;
      edges = 0;
      while (!same_phase(start, meet_phase)) begin
        start += pclk_period;
        edges++;
        if (edges > 4000) abort_test("bench: no pclk_i edge at the phase of the first meeting");
      end
    end
    if (keep_phase) begin
      meet_phase = start;
      meet_phase_known = 1;
    end
  endtask

  // Runs the apb access with its setup phase ending at the pclk_i edge start,
  // and launches the tap access prepared in Pause-DR with its rising edge at
  // offset from that edge.
  task automatic meet_at(meeting_e kind, realtime start, realtime offset, logic [31:0] tap_value,
                         logic [31:0] apb_value, output logic [31:0] tap_rdata, output logic [31:0] apb_rdata);
    logic [45:0] captured;
    logic apb_error;
    if (start + offset - 2.5 * tck_period < $realtime) abort_test("bench: meeting offset out of reach");
    fork
      begin
        #(start - $realtime - 1ps);
        apb_access_now(kind != TapWriteApbRead, AddrIrqEn, apb_value, apb_rdata, apb_error);
        check(apb_error === 1'b0, "apb access of a meeting answered with an error");
      end
      begin
        #(start + offset - 2.5 * tck_period - $realtime);
        launch_from_pause();
      end
    join
    launched(kind != TapReadApbWrite, AddrIrqEn, tap_value);
    forget_last();
    launch(1'b0, AddrId, '0, captured);
    check(captured[37:32] === {2'(launches - 1), 4'b0000},
          $sformatf("status 0x%02h of a meeting tap access", captured[37:32]));
    tap_rdata = captured[31:0];
  endtask

  task automatic meet_once(meeting_e kind, realtime offset, logic [31:0] tap_value, logic [31:0] apb_value,
                           output logic [31:0] tap_rdata, output logic [31:0] apb_rdata);
    logic [45:0] captured;
    realtime start;
    prepare(kind != TapReadApbWrite, AddrIrqEn, tap_value, captured);
    meeting_start(1'b1, start);
    meet_at(kind, start, offset, tap_value, apb_value, tap_rdata, apb_rdata);
  endtask

  task automatic test_meet();
    realtime offset;
    realtime fraction;
    bit tap_saw_apb;
    bit switched;
    int unsigned seen_before;
    int unsigned seen_after;
    set_tck_period(20.0);
    fraction = $urandom_range(2499) * 1ps;
    switched = 0;
    seen_before = 0;
    seen_after = 0;
    for (int step = 0; step < 48; step++) begin
      logic [31:0] old_value;
      logic [31:0] apb_value;
      logic [31:0] tap_value;
      logic [31:0] tap_rdata;
      logic [31:0] apb_rdata;
      logic [31:0] final_value;
      offset = -40.0 + step * ClkPeriod + fraction;

      // tap read against apb write tells the order at this offset
      old_value = regs.read(AddrIrqEn);
      apb_value = regs.fresh_value(AddrIrqEn);
      meet_once(TapReadApbWrite, offset, '0, apb_value, tap_rdata, apb_rdata);
      check(tap_rdata == old_value || tap_rdata == apb_value,
            $sformatf("offset %0.3f ns: tap read 0x%08h, expected 0x%08h or 0x%08h", offset, tap_rdata,
                      old_value, apb_value));
      tap_saw_apb = tap_rdata == apb_value;
      regs.write(AddrIrqEn, apb_value);
      check(!switched || tap_saw_apb, $sformatf("offset %0.3f ns: order went back to tap first", offset));
      switched = tap_saw_apb;
      if (tap_saw_apb) seen_after++;
      else seen_before++;

      // two writes, the later one stays
      apb_value = regs.fresh_value(AddrIrqEn);
      do tap_value = regs.fresh_value(AddrIrqEn); while (tap_value == apb_value);
      meet_once(TapWriteApbWrite, offset, tap_value, apb_value, tap_rdata, apb_rdata);
      settle();
      apb_read(AddrIrqEn, final_value);
      check(final_value == (tap_saw_apb ? tap_value : apb_value),
            $sformatf("offset %0.3f ns: two writes left 0x%08h, expected 0x%08h (tap %s apb)", offset,
                      final_value, tap_saw_apb ? tap_value : apb_value, tap_saw_apb ? "after" : "before"));
      regs.write(AddrIrqEn, final_value);

      // apb read against tap write, in the same order
      old_value = regs.read(AddrIrqEn);
      tap_value = regs.fresh_value(AddrIrqEn);
      meet_once(TapWriteApbRead, offset, tap_value, '0, tap_rdata, apb_rdata);
      check(apb_rdata == (tap_saw_apb ? old_value : tap_value),
            $sformatf("offset %0.3f ns: apb read 0x%08h, expected 0x%08h (tap %s apb)", offset, apb_rdata,
                      tap_saw_apb ? old_value : tap_value, tap_saw_apb ? "after" : "before"));
      regs.write(AddrIrqEn, tap_value);
      apb_expect(AddrIrqEn);
    end
    $display("tap access taken first at %0d offsets and after the apb access at %0d", seen_before, seen_after);
    check(seen_before != 0 && seen_after != 0, "the sweep did not reach both orders");
  endtask

  // Both crossings take a request to the register file in the same number
  // of clk_i edges, so requests raised in one clk_i cycle meet at the
  // arbiter. The APB request is then taken first, and the TAP request in the
  // next cycle. A TAP request raised one cycle earlier is taken first.
  task automatic test_tie_order();
    int unsigned ties;
    int unsigned earlier;
    int unsigned later;
    set_tck_period(20.0);
    ties = 0;
    earlier = 0;
    later = 0;
    for (int round = 0; round < 36; round++) begin
      meeting_e kind;
      logic [45:0] captured;
      logic [31:0] old_value;
      logic [31:0] apb_value;
      logic [31:0] tap_value;
      logic [31:0] tap_rdata;
      logic [31:0] apb_rdata;
      realtime start;
      realtime apb_phase;
      realtime tap_phase;
      realtime offset;
      int shift;
      bit tap_first;

      kind = round % 2 == 0 ? TapReadApbWrite : TapWriteApbRead;
      shift = round % 3 == 0 ? -1 : round % 3 == 1 ? 0 : 1;
      old_value = regs.read(AddrIrqEn);
      apb_value = kind == TapReadApbWrite ? regs.fresh_value(AddrIrqEn) : '0;
      tap_value = kind == TapWriteApbRead ? regs.fresh_value(AddrIrqEn) : '0;
      prepare(kind != TapReadApbWrite, AddrIrqEn, tap_value, captured);

      // the apb request rises at start, after the clk_i edge apb_phase before it
      meeting_start(1'b0, start);
      apb_phase = start - ClkPeriod / 2;
      apb_phase = apb_phase - ClkPeriod * $floor(apb_phase / ClkPeriod);
      if (apb_phase < 0.001 || ClkPeriod - apb_phase < 0.001) begin
        check(0, "bench: the meeting pclk_i edge falls on a clk_i edge");
        continue;
      end

      // the tap request rises in the same clk_i cycle or one cycle away, at
      // least 10 ps from every clk_i edge
      tap_phase = 0.01 + $urandom_range(int'((ClkPeriod - 0.02) * 1000.0)) * 1ps;
      offset = tap_phase - apb_phase + shift * ClkPeriod;
      meet_at(kind, start, offset, tap_value, apb_value, tap_rdata, apb_rdata);

      tap_first = shift < 0;
      if (kind == TapReadApbWrite) begin
        check(tap_rdata == (tap_first ? old_value : apb_value),
              $sformatf("tap read %0.3f ns from the apb write (cycle %0d): 0x%08h, expected 0x%08h",
                        offset, shift, tap_rdata, tap_first ? old_value : apb_value));
        regs.write(AddrIrqEn, apb_value);
      end else begin
        check(apb_rdata == (tap_first ? tap_value : old_value),
              $sformatf("apb read %0.3f ns from the tap write (cycle %0d): 0x%08h, expected 0x%08h",
                        -offset, shift, apb_rdata, tap_first ? tap_value : old_value));
        regs.write(AddrIrqEn, tap_value);
      end
      apb_expect(AddrIrqEn);
      if (shift == 0) ties++;
      else if (shift < 0) earlier++;
      else later++;
    end
    $display("tie order: %0d ties, %0d with the tap a cycle earlier, %0d a cycle later", ties, earlier, later);
    check(ties >= 12 && earlier >= 12 && later >= 12, "too few meetings of each kind");
  endtask

  // trst_ni in mid-access

  task automatic test_trst_access();
    realtime periods[2];
    periods = '{40.0, 12.0};
    for (int round = 0; round < 16; round++) begin
      logic [45:0] captured;
      logic [63:0] raw;
      logic [31:0] old_value;
      logic [31:0] value;
      logic [31:0] seen;
      logic [31:0] settle_value;
      logic [5:0] status;
      set_tck_period(periods[round % 2]);
      old_value = regs.read(AddrIrqEn);
      value = regs.fresh_value(AddrIrqEn);
      launch(1'b1, AddrIrqEn, value, captured);
      repeat (round / 4) clock(1'b0);

      // trst_ni at a random point of the cycle
      #($urandom_range($rtoi(tck_period * 1000) - 1) * 1ps);
      trst_ni = 1'b0;
      tap.reset();
      #1ps;
      check(tdo === 1'b0, "tdo_o not low under trst_ni");
      if (round % 2 == 0) #($urandom_range(100, 3) * 1ns);
      else repeat ($urandom_range(3, 1)) clock(1'b1);
      trst_ni = 1'b1;
      clock(1'b1);
      clock(1'b1);
      launches = 0;
      ignored_expected = 0;
      last = '{known: 1, rdata: '0, error: 0, dropped: 0};

      // an access right after, ignored while the bus side finishes the cut one
      settle_value = regs.fresh_value(core_addr(0, CoreSettleOffset));
      load_ir(InstrRegAccess);
      scan_dr({18'h0, 1'b1, core_addr(0, CoreSettleOffset), settle_value}, AccessLength, raw);
      check_capture(raw[45:0], 0);
      poll_idle(status);
      if (status[StatusIgnored] === 1'b1) begin
        $display("round %0d: first launch after trst_ni ignored", round);
        ignored_expected = 1;
        check_status(status, 1, "ignored launch after trst_ni");
        apb_expect(core_addr(0, CoreSettleOffset));
        tap_write(core_addr(0, CoreSettleOffset), settle_value);
      end else begin
        launched(1'b1, core_addr(0, CoreSettleOffset), settle_value);
        check_status(status, 1, "first access after trst_ni");
      end
      apb_expect(core_addr(0, CoreSettleOffset));

      // the cut write may or may not have been performed
      apb_read(AddrIrqEn, seen);
      check(seen == old_value || seen == value,
            $sformatf("IRQ_EN 0x%08h after a write cut by trst_ni, expected 0x%08h or 0x%08h", seen, old_value,
                      value));
      regs.write(AddrIrqEn, seen);
      apb_check_all();
    end
  endtask

  // rst_ni in mid-access

  // Polls until the access has ended, checks that it ended exactly once and
  // returns whether it was dropped.
  task automatic judge_once(string what, output bit dropped);
    logic [5:0] status;
    poll_idle(status);
    check(status[5:4] === 2'(launches), $sformatf("%s: DONE_COUNT %0d, expected %0d", what, status[5:4],
                                                  launches % 4));
    check(status[StatusError] === 1'b0, {what, ": ERROR set"});
    check(status[StatusIgnored] === 1'b0, {what, ": IGNORED set"});
    dropped = status[StatusDropped];
    repeat (3) begin
      logic [5:0] again;
      repeat (6) clock(1'b0);
      read_status(again);
      check(again === status, $sformatf("%s: status moved from 0x%02h to 0x%02h", what, status, again));
    end
    last = '{known: 1, rdata: '0, error: 0, dropped: dropped};
  endtask

  // a write cut by a bus reset leaves the reset value, or the value if performed after it
  task automatic judge_write(string what, logic [12:0] addr, logic [31:0] value, bit dropped);
    logic [31:0] seen;
    apb_read(addr, seen);
    if (dropped) begin
      check(seen == regs.reset_value(addr),
            $sformatf("%s: dropped write left 0x%08h, expected the reset value", what, seen));
    end else begin
      check(seen == regs.reset_value(addr) || seen == value,
            $sformatf("%s: 0x%08h, expected the reset value or 0x%08h", what, seen, value));
    end
    regs.write(addr, seen);
    apb_check_all();
  endtask

  task automatic next_access_works(string what);
    logic [12:0] addr;
    logic [31:0] rdata;
    addr = core_addr(1, CoreSettleOffset);
    tap_write(addr, regs.fresh_value(addr), 1);
    apb_expect(addr);
    tap_read(addr, rdata, 1);
    settle(1);
  endtask

  task automatic test_bus_reset_access();
    int unsigned delays[6];
    int unsigned lengths[6];
    realtime periods[2];
    delays = '{0, 2, 5, 10, 20, 4};
    lengths = '{2, 3, 2, 10, 40, 400};
    periods = '{40.0, 12.0};

    // tck running
    foreach (periods[p]) begin
      foreach (delays[i]) begin
        logic [45:0] captured;
        logic [31:0] value;
        string what;
        bit dropped;
        bit reset_done;
        what = $sformatf("running tck %0.1f ns, reset %0d cycles after the launch for %0d", periods[p], delays[i],
                         lengths[i]);
        set_tck_period(periods[p]);
        value = regs.fresh_value(AddrIrqEn);
        prepare(1'b1, AddrIrqEn, value, captured);
        fire(1'b1, AddrIrqEn, value);
        forget_last();
        reset_done = 0;
        fork
          begin
            repeat (delays[i]) @(posedge clk_i);
            bus_reset_pulse(lengths[i]);
            reset_done = 1;
          end
          while (!reset_done) clock(1'b0);
        join
        judge_once(what, dropped);
        $display("%s: %s", what, dropped ? "dropped" : "completed");
        judge_write(what, AddrIrqEn, value, dropped);
        next_access_works(what);
      end
    end

    // a launch at the first, second and third edge after a long reset is
    // dropped, and one at the sixth is served
    foreach (periods[p]) begin
      for (int edge_number = 1; edge_number <= 6; edge_number += edge_number == 3 ? 3 : 1) begin
        logic [45:0] captured;
        logic [12:0] addr;
        logic [31:0] value;
        string what;
        bit dropped;
        what = $sformatf("launch at edge %0d after a reset, tck %0.1f ns", edge_number, periods[p]);
        set_tck_period(periods[p]);
        addr = core_addr(0, CoreSettleOffset);
        value = regs.fresh_value(addr);
        settle(1);
        @(posedge clk_i);
        rst_ni = 1'b0;
        regs.reset();
        repeat (8) clock(1'b0);
        prepare(1'b1, addr, value, captured, 1);
        repeat (3) clock(1'b0);

        // rst_ni rises right after a falling edge, edge_number edges before the launch
        if (edge_number >= 3) begin
          rst_ni = 1'b1;
          repeat (edge_number - 3) clock(1'b0);
          go_to(UpdateDr);
        end else begin
          clock(1'b1);
          if (edge_number == 2) rst_ni = 1'b1;
          clock(1'b1);
          rst_ni = 1'b1;
        end
        clock(1'b0);
        forget_last();
        launched(1'b1, addr, value);
        if (edge_number <= 3) regs.reset();
        judge_once(what, dropped);
        check(dropped == (edge_number <= 3), $sformatf("%s: DROPPED %b", what, dropped));
        judge_write(what, addr, value, dropped);
        if (!dropped) check(regs.read(addr) == value, {what, ": served write not performed"});
        next_access_works(what);
      end
    end

    // tck stopped from just after the launch until after the reset
    for (int round = 0; round < 12; round++) begin
      logic [45:0] captured;
      logic [31:0] value;
      int unsigned length;
      realtime pause;
      string what;
      bit dropped;
      set_tck_period(periods[round % 2]);
      length = round % 3 == 0 ? 2 : round % 3 == 1 ? 40 : 4000;
      pause = round < 6 ? 50.0 : 2000.0;
      what = $sformatf("tck %0.1f ns stopped %0d edges after the launch, reset of %0d cycles, %0.0f ns quiet",
                       tck_period, round % 4, length, pause);
      value = regs.fresh_value(AddrIrqEn);
      prepare(1'b1, AddrIrqEn, value, captured, 1);
      fire(1'b1, AddrIrqEn, value);
      forget_last();
      repeat (round % 4) clock(1'b0);
      #($urandom_range(10000) * 1ps);
      bus_reset_pulse(length);
      #(pause);
      judge_once(what, dropped);
      $display("%s: %s", what, dropped ? "dropped" : "completed");
      judge_write(what, AddrIrqEn, value, dropped);
      next_access_works(what);
    end

    // tck stopped in Update-DR, so the first edge after the reset launches
    for (int round = 0; round < 6; round++) begin
      logic [45:0] captured;
      logic [12:0] addr;
      logic [31:0] value;
      int unsigned length;
      string what;
      bit dropped;
      set_tck_period(periods[round % 2]);
      length = round % 3 == 0 ? 2 : round % 3 == 1 ? 40 : 4000;
      what = $sformatf("tck %0.1f ns stopped in Update-DR over a reset of %0d cycles", tck_period, length);
      addr = core_addr(0, CoreSettleOffset);
      value = regs.fresh_value(addr);
      prepare(1'b1, addr, value, captured, 1);
      go_to(UpdateDr);
      bus_reset_pulse(length);
      #(200.0);
      clock(1'b0);
      forget_last();
      launched(1'b1, addr, value);
      judge_once(what, dropped);
      $display("%s: %s", what, dropped ? "dropped" : "completed");
      if (dropped) regs.reset();
      judge_write(what, addr, value, dropped);
      if (!dropped) check(regs.read(addr) == value, {what, ": served write not performed"});
      next_access_works(what);
    end
  endtask

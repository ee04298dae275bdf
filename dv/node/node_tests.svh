  task automatic data(logic [EpochW-1:0] epoch, int unsigned frame_words, int unsigned frames);
    gen.data_packet(epoch, frame_words, frames);
  endtask

  function automatic int unsigned random_frame_words();
    int unsigned pick;
    pick = rng_test.below(100);
    if (pick < 70) return rng_test.range(1, 16);
    if (pick < 95) return rng_test.range(17, 64);
    return rng_test.range(65, MaxFrameWords);
  endfunction

  function automatic int unsigned random_frames(int unsigned frame_words);
    if (frame_words > 64) return rng_test.range(0, 1);
    return rng_test.range(0, 4);
  endfunction

  task automatic test_basic();
    logic [EpochW-1:0] epoch;
    mode_e modes[8] = '{ModeStream, ModeStream, ModeStream, ModeStream, ModeCompare, ModeCompare,
                        ModeCompare, ModeCompare};
    int unsigned offsets[8] = '{0, 0, 32, 12, 0, 8, 64, 100};
    int unsigned widths[8] = '{8, 32, 64, 16, 24, 48, 240, 96};
    int unsigned frames[8] = '{2, 3, 4, 2, 2, 3, 12, 8};
    for (int i = 0; i < 8 && !stop_test; i++) begin
      epoch = gen.fresh_epoch();
      configure(epoch, frames[i], modes[i], i % 3 == 0, offsets[i], widths[i]);
      data(epoch, frames[i], 3);
      data(epoch, frames[i], 2);
      drain($sformatf("layout %0d", i));
    end
  endtask

  // fields over two and three words, at 8-bit width as the ingress tags it
  task automatic test_straddle();
    logic [EpochW-1:0] epoch;
    mode_e modes[7] = '{ModeStream, ModeStream, ModeStream, ModeCompare, ModeCompare, ModeCompare,
                        ModeStream};
    int unsigned offsets[7] = '{24, 4, 28, 20, 50, 31, 64};
    int unsigned widths[7] = '{48, 64, 16, 24, 72, 240, 64};
    int unsigned frames[7] = '{3, 3, 2, 2, 5, 9, 4};
    int unsigned frame_words;
    int unsigned bits;
    int unsigned offset;
    mode_e mode;
    gen.width = Width8;
    for (int i = 0; i < 7 && !stop_test; i++) begin
      epoch = gen.fresh_epoch();
      configure(epoch, frames[i], modes[i], 1'b0, offsets[i], widths[i]);
      data(epoch, frames[i], 4);
    end
    for (int i = 0; i < 24 && !stop_test; i++) begin
      frame_words = rng_test.range(1, 10);
      mode = gen.random_mode();
      bits = gen.random_width_bits(mode, WordW * frame_words);
      if (bits == 0) continue;
      offset = rng_test.below(WordW * frame_words - bits + 1);
      epoch = gen.fresh_epoch();
      configure(epoch, frame_words, mode, rng_test.percent(50), offset, bits);
      data(epoch, frame_words, rng_test.range(1, 4));
      wait_gen(200);
    end
    drain("straddling fields");

    // a beat that holds half a shift word keeps the node busy while the other half is late
    for (int i = 0; i < 2 && !stop_test; i++) begin
      epoch = gen.fresh_epoch();
      configure(epoch, 2, i == 0 ? ModeStream : ModeCompare, 1'b0, 28, i == 0 ? 16 : 24);
      data(epoch, 2, 1);
      drain("straddling field");
      up_hold_from = gen.generated + 2;
      data(epoch, 2, 1);
      while (model.seq < up_hold_from && !stop_test) @(posedge clk_i);
      repeat (30) @(posedge clk_i);
      if (idle !== 1'b0) fail("idle high while a beat waits for the rest of its shift word");
      else note_cover("idle low on a partial shift word");
      up_hold_from = '1;
      drain("late half of a shift word");
    end
  endtask

  // widest fields with every port at full rate
  task automatic full_rate_case(mode_e mode, int unsigned offset, int unsigned frame_words);
    logic [EpochW-1:0] epoch;
    int unsigned base;
    int unsigned beats;
    longint up_cycles;
    longint dn_cycles;
    epoch = gen.fresh_epoch();
    configure(epoch, frame_words, mode, 1'b0, offset, max_field(mode));
    data(epoch, frame_words, 2);
    drain("warm-up packet");
    pass_latency = -1;
    base = gen.generated;
    window_first = base + 1 + 8 * (frame_words + 1);
    window_last = base + 1 + 40 * (frame_words + 1) + frame_words;
    window_up_start = -1;
    window_up_end = -1;
    window_dn_start = -1;
    window_dn_end = -1;
    data(epoch, frame_words, 48);
    drain("full-rate packet");
    beats = window_last - window_first;
    up_cycles = window_up_end - window_up_start;
    dn_cycles = window_dn_end - window_dn_start;
    $display("node %0d full rate, %s field of %0d bits at bit %0d, %0d-word frames: %0d beats in %0d cycles up, %0d down, pass-through latency %0d",
             NodeId, mode == ModeCompare ? "compare" : "stream", max_field(mode), offset, frame_words, beats,
             up_cycles, dn_cycles, pass_latency);
    if (window_up_start < 0 || window_up_end < 0 || window_dn_start < 0 || window_dn_end < 0) begin
      fail("full-rate window not measured");
    end else if (up_cycles != longint'(beats) || dn_cycles != longint'(beats)) begin
      fail($sformatf("below one beat per cycle: %0d beats took %0d cycles up and %0d down (%s, offset %0d, %0d words)",
                     beats, up_cycles, dn_cycles, mode == ModeCompare ? "compare" : "stream", offset,
                     frame_words));
    end else begin
      note_cover("full rate window");
    end
    if (pass_latency < 0) fail("pass-through latency not measured");
    else if (pass_latency > PassLatency) fail($sformatf("pass-through latency %0d cycles", pass_latency));
    window_first = '1;
    window_last = '1;
  endtask

  task automatic test_full_rate();
    full_rate_knobs();
    permit_early_percent = 100;
    permit_delay_max = 0;
    full_rate_case(ModeStream, 0, 8);
    full_rate_case(ModeStream, 20, 8);
    full_rate_case(ModeStream, 60, 40);
    full_rate_case(ModeCompare, 0, 10);
    full_rate_case(ModeCompare, 28, 10);
    full_rate_case(ModeCompare, 100, 40);
  endtask

  task automatic test_join_slow();
    logic [EpochW-1:0] epoch;
    permit_early_percent = 0;
    permit_delay_min = 30;
    permit_delay_max = 200;

    // join at a packet with frames
    epoch = gen.fresh_epoch();
    configure(epoch, 4, ModeStream, 1'b0, 8, 32);
    data(epoch, 4, 3);
    data(epoch, 4, 2);
    drain("join with frames");

    // leave, then join at a zero-frame packet
    epoch = gen.fresh_epoch();
    configure_off(epoch, 4);
    data(epoch, 4, 0);
    drain("leave");
    wait_permit_low();
    epoch = gen.fresh_epoch();
    configure(epoch, 6, ModeCompare, 1'b1, 40, 96);
    data(epoch, 6, 0);
    data(epoch, 6, 3);
    drain("join at a zero-frame packet");

    // a core already active never waits, even with the permit low
    permit_drop_active = 1'b1;
    while (grant && !stop_test) @(posedge clk_i);
    epoch = gen.fresh_epoch();
    configure(epoch, 7, ModeCompare, 1'b1, 8, 48);
    data(epoch, 7, 2);
    epoch = gen.fresh_epoch();
    configure(epoch, 5, ModeStream, 1'b0, 0, 64);
    data(epoch, 5, 2);
    drain("apply with the core active and the permit low");
    permit_drop_active = 1'b0;

    // leave and join back to back with a permit that comes late
    epoch = gen.fresh_epoch();
    configure_off(epoch, 5);
    data(epoch, 5, 1);
    drain("leave");
    wait_permit_low();
    epoch = gen.fresh_epoch();
    configure(epoch, 3, ModeStream, 1'b1, 4, 56);
    up_gap_percent = 0;
    data(epoch, 3, 4);
    data(epoch, 3, 4);
    drain("late join");

    // early permit, no hold
    permit_early_percent = 100;
    permit_delay_min = 0;
    permit_delay_max = 5;
    epoch = gen.fresh_epoch();
    configure_off(epoch, 3);
    data(epoch, 3, 0);
    drain("leave");
    wait_permit_low();
    epoch = gen.fresh_epoch();
    configure(epoch, 3, ModeStream, 1'b1, 4, 56);
    repeat (20) @(posedge clk_i);
    data(epoch, 3, 2);
    drain("join with the permit ahead");
  endtask

  task automatic test_join_refuse();
    logic [EpochW-1:0] epoch;
    permit_early_percent = 0;
    permit_refuse_percent = 100;
    permit_delay_min = 10;
    permit_delay_max = 100;

    // a refused core passes its field unchanged, gets no words and reads mode off
    epoch = gen.fresh_epoch();
    configure(epoch, 4, ModeStream, 1'b0, 16, 64);
    data(epoch, 4, 3);
    data(epoch, 4, 2);
    drain("refused join");

    // turning a refused core off sends no end marker
    epoch = gen.fresh_epoch();
    configure_off(epoch, 4);
    data(epoch, 4, 2);
    drain("off after a refusal");
    wait_permit_low();

    // granted join after a refused epoch
    permit_refuse_percent = 0;
    epoch = gen.fresh_epoch();
    configure(epoch, 4, ModeCompare, 1'b0, 0, 72);
    data(epoch, 4, 3);
    drain("granted join");

    // a refused core that stays named joins again at the next epoch
    epoch = gen.fresh_epoch();
    configure_off(epoch, 4);
    data(epoch, 4, 0);
    drain("leave");
    wait_permit_low();
    permit_refuse_percent = 100;
    epoch = gen.fresh_epoch();
    configure(epoch, 5, ModeStream, 1'b1, 24, 40);
    data(epoch, 5, 2);
    drain("second refusal");
    wait_permit_low();
    permit_refuse_percent = 0;
    epoch = gen.fresh_epoch();
    configure(epoch, 5, ModeStream, 1'b1, 24, 40);
    data(epoch, 5, 2);
    drain("join after a refused epoch");

    // grant and refuse together count as a grant
    epoch = gen.fresh_epoch();
    configure_off(epoch, 5);
    data(epoch, 5, 0);
    drain("leave");
    wait_permit_low();
    permit_both_percent = 100;
    epoch = gen.fresh_epoch();
    configure(epoch, 5, ModeCompare, 1'b1, 0, 48);
    data(epoch, 5, 2);
    drain("join with both levels");
    permit_both_percent = 0;

    // a refused core under a retired set joins at the next layout
    epoch = gen.fresh_epoch();
    configure_off(epoch, 4);
    data(epoch, 4, 0);
    drain("leave");
    wait_permit_low();
    permit_refuse_percent = 100;
    epoch = gen.fresh_epoch();
    configure(epoch, 4, ModeStream, 1'b0, 8, 16);
    data(epoch, 4, 2);
    drain("refusal before a loss");
    wait_permit_low();
    gen.sync(1'b1);
    permit_refuse_percent = 0;
    epoch = gen.fresh_epoch();
    configure(epoch, 4, ModeStream, 1'b0, 8, 16);
    data(epoch, 4, 2);
    drain("join after a refusal and a loss");
  endtask

  task automatic leave_after(mode_e mode, bit reload, int unsigned width, int unsigned frame_words,
                             int unsigned frames, bit zero_frame_leave);
    logic [EpochW-1:0] epoch;
    int unsigned sent;
    int unsigned chunk;
    epoch = gen.fresh_epoch();
    configure(epoch, frame_words, mode, reload, 8, width);
    sent = 0;
    while (sent < frames && !stop_test) begin
      chunk = rng_test.range(1, 6);
      if (chunk > frames - sent) chunk = frames - sent;
      data(epoch, frame_words, chunk);
      sent += chunk;
    end
    epoch = gen.fresh_epoch();
    configure_off(epoch, frame_words);
    data(epoch, frame_words, zero_frame_leave ? 0 : 2);
    drain("leave");
  endtask

  task automatic test_leave();
    int unsigned pattern;
    // stream with mask reload, 70-word patterns in 7-word fields
    pattern = pattern_words(ModeStream, 1'b1);
    leave_after(ModeStream, 1'b1, 56, 4, pattern / 7, 1'b1);
    leave_after(ModeStream, 1'b1, 56, 4, 3, 1'b0);
    // compare without mask reload, 38-word patterns in 2-word fields
    pattern = pattern_words(ModeCompare, 1'b0);
    leave_after(ModeCompare, 1'b0, 48, 3, pattern / 2, 1'b0);
    leave_after(ModeCompare, 1'b0, 48, 3, 2 * pattern / 2 + 1, 1'b1);
    // slow sequencer, so the end marker queues behind a backlog
    seq_ready_percent = 30;
    capture_percent = 10;
    up_gap_percent = 0;
    leave_after(ModeStream, 1'b0, 64, 3, 5, 1'b0);
    pattern = pattern_words(ModeCompare, 1'b1);
    leave_after(ModeCompare, 1'b1, 168, 8, pattern / 7, 1'b0);
    // leave and join in consecutive packets
    leave_after(ModeStream, 1'b0, 16, 2, 4, 1'b1);
    leave_after(ModeStream, 1'b0, 16, 2, 4, 1'b1);
  endtask

  task automatic test_relayout();
    logic [EpochW-1:0] epoch;
    epoch = gen.fresh_epoch();
    configure(epoch, 4, ModeStream, 1'b0, 0, 32);
    data(epoch, 4, 3);
    // same mode in a new place and frame, so the word count carries on
    epoch = gen.fresh_epoch();
    configure(epoch, 6, ModeStream, 1'b0, 40, 64);
    data(epoch, 6, 2);
    // mask reload change restarts
    epoch = gen.fresh_epoch();
    configure(epoch, 6, ModeStream, 1'b1, 40, 64);
    data(epoch, 6, 2);
    // mode change restarts
    epoch = gen.fresh_epoch();
    configure(epoch, 8, ModeCompare, 1'b1, 16, 120);
    data(epoch, 8, 2);
    epoch = gen.fresh_epoch();
    configure(epoch, 9, ModeCompare, 1'b1, 100, 144);
    data(epoch, 9, 2);
    drain("layout changes");
    // two changes within a few beats, the first with no words
    up_gap_percent = 0;
    epoch = gen.fresh_epoch();
    configure(epoch, 3, ModeStream, 1'b0, 0, 24);
    data(epoch, 3, 0);
    epoch = gen.fresh_epoch();
    configure(epoch, 3, ModeCompare, 1'b0, 0, 48);
    data(epoch, 3, 0);
    data(epoch, 3, 2);
    epoch = gen.fresh_epoch();
    configure(epoch, 2, ModeStream, 1'b1, 8, 40);
    data(epoch, 2, 1);
    epoch = gen.fresh_epoch();
    configure(epoch, 2, ModeCompare, 1'b1, 8, 24);
    data(epoch, 2, 1);
    drain("back-to-back changes");
  endtask

  task automatic test_stale_config();
    logic [EpochW-1:0] first;
    logic [EpochW-1:0] second;
    logic [EpochW-1:0] third;
    logic [EpochW-1:0] fourth;
    up_gap_percent = 0;
    first = gen.fresh_epoch();
    configure(first, 5, ModeStream, 1'b0, 8, 32);
    data(first, 5, 2);

    // new CONFIG with a stale packet right behind it
    second = gen.fresh_epoch();
    configure(second, 5, ModeCompare, 1'b0, 64, 48);
    data(gen.unused_epoch(), 5, 2);
    data(first, 5, 1);
    data(gen.unused_epoch(), 3, 0);
    data(second, 5, 2);
    data(first, 5, 2);

    // a later CONFIG replaces the pending set
    third = gen.fresh_epoch();
    configure(third, 4, ModeStream, 1'b1, 0, 40);
    data(second, 5, 1);
    fourth = gen.fresh_epoch();
    configure(fourth, 6, ModeStream, 1'b0, 100, 16);
    data(third, 4, 2);
    gen.sync();
    data(fourth, 6, 2);
    drain("stale packets around new layouts");

    // CONFIG with the active epoch is not committed and drops the pending set
    third = gen.fresh_epoch();
    configure(third, 2, ModeStream, 1'b0, 0, 8);
    configure(fourth, 3, ModeCompare, 1'b0, 0, 24);
    data(fourth, 6, 1);
    data(third, 2, 1);
    drain("configuration with the active epoch");

    // rejected CONFIG packets commit nothing
    fourth = gen.fresh_epoch();
    gen.build_layout(4, ModeCompare, 1'b0, 0, 96);
    gen.break_layout(4);
    gen.config_packet(fourth, 4, 1'b0);
    data(fourth, 4, 1);
    gen.build_layout(4, ModeStream, 1'b0, 0, 16);
    gen.config_packet(fourth, 4, 1'b1, 1'b1);
    data(fourth, 4, 1);
    gen.build_layout(4, ModeStream, 1'b0, 0, 16);
    gen.config_packet(fourth, 4, 1'b0);
    data(fourth, 4, 1);
    data(third, 2, 1);
    drain("rejected configurations");

    // launched layout applied by a zero-frame packet
    gen.launched = 1'b1;
    fourth = EpochW'(StreamEpochs) + gen.stream_epoch();
    configure(fourth, 3, ModeStream, 1'b1, 32, 48);
    data(fourth, 3, 0);
    gen.launched = 1'b0;
    data(fourth, 3, 2);
    data(third, 2, 1);
    drain("launched layout");
  endtask

  task automatic test_mismatch();
    logic [EpochW-1:0] first;
    logic [EpochW-1:0] second;
    logic [EpochW-1:0] third;
    first = gen.fresh_epoch();
    configure(first, 6, ModeStream, 1'b0, 32, 64);
    data(first, 7, 2);
    data(first, 6, 2);
    data(first, 5, 1);
    data(first, 6, 1);

    // a shorter frame in the new layout is checked against the pending set
    second = gen.fresh_epoch();
    configure(second, 3, ModeCompare, 1'b0, 0, 72);
    data(second, 3, 2);
    data(second, 6, 1);
    data(second, 3, 1);

    third = gen.fresh_epoch();
    configure(third, 10, ModeCompare, 1'b0, 200, 120);
    data(second, 3, 1);
    data(third, 3, 1);
    data(third, 10, 2);
    data(second, 3, 1);
    drain("layout mismatches");
  endtask

  task automatic test_disagree();
    logic [EpochW-1:0] epoch;
    int unsigned frame_words;
    int fault;
    for (int i = 0; i < 30 && !stop_test; i++) begin
      frame_words = rng_test.range(2, 12);
      if (i % 4 == 0) begin
        epoch = gen.fresh_epoch();
        gen.random_layout(frame_words, 90);
        gen.config_packet(epoch, frame_words);
      end else begin
        frame_words = gen.track.pending.valid ? int'(gen.track.pending.frame_len_m1) + 1 :
                      int'(gen.track.active.frame_len_m1) + 1;
        epoch = gen.track.pending.valid ? gen.track.pending.epoch : gen.track.active.epoch;
      end
      if (rng_test.percent(15)) epoch = gen.unused_epoch();
      if (NodeId == 0) fault = int'(rng_test.below(4));
      else if (rng_test.percent(40)) fault = gen.wrong_verdict(epoch, frame_words);
      else fault = -1;
      gen.data_packet(epoch, frame_words, rng_test.range(0, 3), fault);
      wait_gen(100);
    end
    drain("verdict faults");
  endtask

  task automatic test_reset();
    logic [EpochW-1:0] epoch;
    int unsigned threshold;
    longint start;
    for (int round = 0; round < 8 && !stop_test; round++) begin
      if (round == 3) begin
        set_default_knobs();
        seq_ready_percent = 20;
        capture_percent = 20;
      end else if (round == 4) begin
        set_default_knobs();
      end
      if (round == 2) begin
        epoch = gen.fresh_epoch();
        configure_off(epoch, 4);
        data(epoch, 4, 0);
        drain("leave before a held join");
        wait_permit_low();
        permit_early_percent = 0;
        permit_delay_min = 3000;
        permit_delay_max = 4000;
      end
      epoch = gen.fresh_epoch();
      configure(epoch, 4, round % 2 == 1 ? ModeCompare : ModeStream, 1'b0, 8, 48);
      if (round == 5) begin
        // reset with a pending set, then its packet must be stale
        repeat (40) @(posedge clk_i);
        reset_node(3);
        @(posedge clk_i);
        data(epoch, 4, 2);
        drain("packet after a reset with a pending set");
        continue;
      end
      data(epoch, 4, 20);
      threshold = rng_test.range(5, 60);
      start = cycle;
      if (round == 2) begin
        while (join_inflight == 0 && cycle - start < 1000) @(posedge clk_i);
        repeat (20) @(posedge clk_i);
        if (join_inflight > 0) note_cover("reset during hold");
      end else if (round == 3) begin
        while (response_data.size() == 0 && cycle - start < 1000) @(posedge clk_i);
        if (response_data.size() > 0) note_cover("reset with responses outstanding");
      end else begin
        while (model.seq < threshold && cycle - start < 1000) @(posedge clk_i);
      end
      if (model.beats.size() > 0 || gen.beats.size() > 0) note_cover("reset mid-traffic");
      reset_node(rng_test.range(1, 6));
      @(posedge clk_i);
      if (round == 2) begin
        set_default_knobs();
      end
      epoch = gen.fresh_epoch();
      configure(epoch, 3, ModeStream, 1'b1, 0, 64);
      data(epoch, 3, 3);
      drain($sformatf("traffic after reset %0d", round));
    end
  endtask

  task automatic test_random();
    int unsigned packets;
    int unsigned pick;
    int unsigned frame_words;
    logic [EpochW-1:0] epoch;
    if (!$value$plusargs("packets=%d", packets)) packets = 200;
    up_gap_percent = rng_test.range(0, 30);
    dn_ready_percent = rng_test.range(40, 100);
    seq_ready_percent = rng_test.range(40, 100);
    capture_percent = rng_test.range(0, 5);
    latency_min = rng_test.range(1, 4);
    permit_early_percent = rng_test.range(40, 100);
    permit_refuse_percent = rng_test.range(0, 30);
    permit_both_percent = rng_test.range(0, 10);
    permit_delay_max = rng_test.range(0, 200);
    gen.crc_error_percent = 5;
    $display("node %0d random knobs: gap %0d%%, down ready %0d%%, sequencer ready %0d%%, capture %0d%%, latency %0d..4, early permit %0d%%, refuse %0d%%",
             NodeId, up_gap_percent, dn_ready_percent, seq_ready_percent, capture_percent, latency_min,
             permit_early_percent, permit_refuse_percent);
    for (int unsigned i = 0; i < packets && !stop_test; i++) begin
      gen.random_width();
      pick = rng_test.below(100);
      if (pick < 18 || (!gen.track.active.valid && !gen.track.pending.valid && pick < 60)) begin
        frame_words = random_frame_words();
        gen.random_layout(frame_words);
        epoch = (rng_test.percent(8) && gen.track.active.valid) ? gen.track.active.epoch : gen.fresh_epoch();
        gen.config_packet(epoch, frame_words);
      end else if (pick < 23) begin
        frame_words = random_frame_words();
        gen.random_layout(frame_words);
        if (rng_test.percent(50)) gen.break_layout(frame_words);
        gen.config_packet(gen.fresh_epoch(), frame_words, 1'b0, rng_test.percent(30));
      end else if (pick < 63) begin
        if (gen.track.active.valid) begin
          frame_words = int'(gen.track.active.frame_len_m1) + 1;
          data(gen.track.active.epoch, frame_words, random_frames(frame_words));
        end
      end else if (pick < 80) begin
        if (gen.track.pending.valid) begin
          frame_words = int'(gen.track.pending.frame_len_m1) + 1;
          data(gen.track.pending.epoch, frame_words, random_frames(frame_words));
        end
      end else if (pick < 88) begin
        frame_words = random_frame_words();
        data(gen.unused_epoch(), frame_words, random_frames(frame_words));
      end else if (pick < 93) begin
        if (gen.track.pending.valid || gen.track.active.valid) begin
          epoch = gen.track.pending.valid ? gen.track.pending.epoch : gen.track.active.epoch;
          frame_words = gen.track.pending.valid ? int'(gen.track.pending.frame_len_m1) + 1 :
                        int'(gen.track.active.frame_len_m1) + 1;
          frame_words = frame_words == MaxFrameWords ? 1 : frame_words + 1;
          data(epoch, frame_words, random_frames(frame_words));
        end
      end else if (pick < 96) begin
        gen.sync(rng_test.percent(50));
      end else begin
        frame_words = random_frame_words();
        gen.random_layout(frame_words);
        gen.launched = 1'b1;
        do begin
          epoch = EpochW'(StreamEpochs) + gen.stream_epoch();
        end while (gen.track.active.valid && epoch == gen.track.active.epoch);
        // some launched packets fail the content check, a loss of the register source
        if (rng_test.percent(25)) begin
          gen.break_layout(frame_words);
          gen.config_packet(epoch, frame_words, 1'b0);
        end else begin
          gen.config_packet(epoch, frame_words);
        end
        data(epoch, frame_words, 0);
        gen.launched = 1'b0;
      end
      wait_gen(600);
      if (i % 25 == 24) drain($sformatf("random packet %0d", i));
    end
    drain("random traffic");
  endtask

  // no shift word and no end marker since the mark, at a drain point
  int unsigned mark_words;
  int unsigned mark_markers;

  task automatic mark_quiet();
    mark_words = words_compared;
    mark_markers = markers_compared;
  endtask

  task automatic expect_quiet(string where);
    drain(where);
    if (words_compared != mark_words || markers_compared != mark_markers) begin
      fail($sformatf("%s: %0d shift words and %0d end markers under a lost layout", where,
                     words_compared - mark_words, markers_compared - mark_markers));
    end
    if (!model.sets.active.retired) fail($sformatf("%s: the model retired nothing", where));
  endtask

  // a good CONFIG, then its replacement lost to a bad CRC, then to a header error
  task automatic test_lost_replacement();
    logic [EpochW-1:0] first;
    logic [EpochW-1:0] second;
    logic [EpochW-1:0] third;
    first = gen.fresh_epoch();
    configure(first, 5, ModeStream, 1'b1, 8, 32);
    data(first, 5, 3);
    second = gen.fresh_epoch();
    configure(second, 4, ModeStream, 1'b1, 0, 16);
    drain("second layout pending");
    mark_quiet();
    gen.build_layout(4, ModeStream, 1'b1, 40, 24);
    gen.config_packet(second, 4, 1'b1, 1'b1);
    data(second, 4, 2);
    data(first, 5, 2);
    data(first, 6, 1);
    expect_quiet("replacement with a bad CRC");

    // the source starts over with a new epoch, the core keeps its test
    third = gen.fresh_epoch();
    configure(third, 4, ModeStream, 1'b1, 0, 16);
    data(third, 4, 3);
    second = gen.fresh_epoch();
    configure(second, 3, ModeStream, 1'b1, 16, 8);
    drain("fourth layout pending");
    mark_quiet();
    gen.sync(1'b1);
    data(second, 3, 2);
    data(third, 4, 2);
    expect_quiet("replacement lost to a header error");
    first = gen.fresh_epoch();
    configure(first, 3, ModeStream, 1'b1, 16, 64);
    data(first, 3, 4);
    drain("new layout after the losses");
  endtask

  // an accepted CONFIG with the active epoch, then DATA of that epoch
  task automatic test_active_config();
    logic [EpochW-1:0] first;
    logic [EpochW-1:0] second;
    first = gen.fresh_epoch();
    configure(first, 4, ModeCompare, 1'b0, 24, 48);
    data(first, 4, 3);
    drain("first layout");
    mark_quiet();
    configure(first, 4, ModeCompare, 1'b0, 0, 72);
    data(first, 4, 2);
    data(first, 5, 1);
    configure(first, 5, ModeCompare, 1'b0, 0, 24);
    data(first, 5, 1);
    expect_quiet("CONFIG with the active epoch");
    second = gen.fresh_epoch();
    configure(second, 3, ModeCompare, 1'b0, 0, 24);
    data(second, 3, 4);
    drain("new layout");
  endtask

  // two CONFIG packets lost in a row bring the source back to the active epoch
  task automatic test_lost_wraps();
    logic [EpochW-1:0] first;
    logic [EpochW-1:0] second;
    first = gen.fresh_epoch();
    configure(first, 4, ModeStream, 1'b0, 0, 64);
    data(first, 4, 2);
    drain("first layout");
    mark_quiet();
    second = gen.fresh_epoch();
    gen.build_layout(3, ModeStream, 1'b0, 8, 16);
    gen.config_packet(second, 3, 1'b1, 1'b1);
    data(second, 3, 1);
    gen.build_layout(3, ModeStream, 1'b0, 8, 16);
    gen.break_layout(3);
    gen.config_packet(first, 3, 1'b0);
    data(first, 3, 2);
    data(first, 4, 2);
    expect_quiet("two lost CONFIG packets");

    // the same with the last CONFIG good
    mark_quiet();
    gen.build_layout(3, ModeStream, 1'b0, 8, 16);
    gen.config_packet(second, 3, 1'b1, 1'b1);
    configure(first, 3, ModeStream, 1'b0, 8, 16);
    data(first, 3, 2);
    expect_quiet("good CONFIG with the retired epoch");
    configure(second, 3, ModeStream, 1'b0, 8, 16);
    data(second, 3, 3);
    drain("new layout");
  endtask

  // a search ends, then DATA of the old active epoch, twice with nothing left to retire
  task automatic test_header_sync();
    logic [EpochW-1:0] first;
    logic [EpochW-1:0] second;
    first = gen.fresh_epoch();
    configure(first, 6, ModeCompare, 1'b1, 40, 96);
    data(first, 6, 3);
    drain("first layout");
    mark_quiet();
    gen.sync(1'b1);
    data(first, 6, 2);
    gen.sync(1'b0);
    gen.sync(1'b1);
    data(first, 6, 1);
    expect_quiet("search ended");
    second = gen.fresh_epoch();
    configure(second, 6, ModeCompare, 1'b1, 40, 96);
    data(second, 6, 3);
    gen.sync(1'b0);
    data(second, 6, 2);
    drain("new layout, SYNC without a search");

    // leaving from a retired set sends the end marker, joining from one waits for the permit
    gen.sync(1'b1);
    first = gen.fresh_epoch();
    configure_off(first, 4);
    data(first, 4, 1);
    drain("leave from a retired set");
    wait_permit_low();
    gen.sync(1'b1);
    second = gen.fresh_epoch();
    configure(second, 4, ModeStream, 1'b0, 24, 40);
    data(second, 4, 3);
    drain("join from a retired set");
  endtask

  // stream losses leave launched sets alone, and a launched loss leaves stream sets alone
  task automatic test_launch_loss();
    logic [EpochW-1:0] launched;
    logic [EpochW-1:0] stream;
    launched = EpochW'(StreamEpochs) + gen.stream_epoch();
    gen.launched = 1'b1;
    configure(launched, 4, ModeStream, 1'b0, 0, 32);
    data(launched, 4, 0);
    gen.launched = 1'b0;
    data(launched, 4, 2);
    gen.sync(1'b1);
    data(launched, 4, 2);
    stream = gen.fresh_epoch();
    configure(stream, 4, ModeStream, 1'b0, 8, 8);
    gen.build_layout(4, ModeStream, 1'b0, 8, 16);
    gen.config_packet(stream, 4, 1'b1, 1'b1);
    data(stream, 4, 1);
    data(launched, 4, 2);
    drain("stream losses under a launched layout");
    if (model.sets.active.retired) fail("a stream loss retired the launched layout");

    // launched pending set over a stream search
    launched = launched ^ 4'h1;
    gen.launched = 1'b1;
    configure(launched, 3, ModeStream, 1'b0, 0, 16);
    gen.launched = 1'b0;
    gen.sync(1'b1);
    data(launched, 3, 2);
    drain("launched pending set over a search");

    // a launched CONFIG rejected: the launched set retires, a stream set stays
    mark_quiet();
    gen.launched = 1'b1;
    gen.build_layout(3, ModeStream, 1'b0, 0, 16);
    gen.break_layout(3);
    gen.config_packet(launched ^ 4'h2, 3, 1'b0);
    gen.launched = 1'b0;
    data(launched, 3, 2);
    expect_quiet("launched CONFIG rejected");
    stream = gen.fresh_epoch();
    configure(stream, 3, ModeStream, 1'b0, 0, 16);
    data(stream, 3, 2);
    gen.launched = 1'b1;
    gen.build_layout(3, ModeStream, 1'b0, 0, 16);
    gen.break_layout(3);
    gen.config_packet(launched ^ 4'h2, 3, 1'b0);
    gen.launched = 1'b0;
    data(stream, 3, 2);
    drain("launched loss under a stream layout");
    if (model.sets.active.retired) fail("a launched loss retired the stream layout");

    // a bus CONFIG with a launched epoch is rejected as a loss of the stream
    launched = EpochW'(StreamEpochs) + gen.stream_epoch();
    gen.launched = 1'b1;
    configure(launched, 3, ModeStream, 1'b0, 0, 16);
    gen.launched = 1'b0;
    gen.build_layout(3, ModeStream, 1'b0, 8, 8);
    gen.config_packet(launched, 3, 1'b0);
    data(stream, 3, 1);
    drain("bus CONFIG with a launched epoch");
    if (!model.sets.pending.valid || !model.sets.active.retired) begin
      fail("a bus CONFIG with a launched epoch lost the wrong set");
    end
    data(launched, 3, 2);
    drain("launched layout after the stream loss");
  endtask

  task automatic run_test();
    case (test_name)
      "basic": test_basic();
      "straddle": test_straddle();
      "full_rate": test_full_rate();
      "join_slow": test_join_slow();
      "join_refuse": test_join_refuse();
      "leave": test_leave();
      "relayout": test_relayout();
      "stale_config": test_stale_config();
      "mismatch": test_mismatch();
      "disagree": test_disagree();
      "reset": test_reset();
      "random": test_random();
      "lost_replacement": test_lost_replacement();
      "active_config": test_active_config();
      "lost_wraps": test_lost_wraps();
      "header_sync": test_header_sync();
      "launch_loss": test_launch_loss();
      default: fail($sformatf("unknown test %s", test_name));
    endcase
  endtask

  // cover points each test must reach, so that a quiet run cannot pass
  function automatic void require(string name);
    if (covered(name) == 0) fail($sformatf("cover point not reached: %s", name));
  endfunction

  task automatic report();
    string line;
    case (test_name)
      "basic": begin
        require("join granted");
        require("processed packet");
      end
      "straddle": begin
        require("shift word straddles two words");
        require("field word inside");
        require("idle low on a partial shift word");
      end
      "full_rate": require("full rate window");
      "join_slow": begin
        require("join waited");
        require("apply with core active and grant low");
        require("zero-frame apply");
      end
      "join_refuse": begin
        require("join refused");
        require("join granted");
      end
      "leave": begin
        require("end marker at pattern boundary");
        require("end marker mid-pattern");
      end
      "relayout": begin
        require("mode or reload change");
        require("stay active");
      end
      "stale_config": begin
        require("stale packet");
        require("configuration with the active epoch");
        require("rejected configuration");
        require("zero-frame apply");
      end
      "mismatch": require("layout mismatch");
      "disagree": if (NodeId != 0) require("disagreement");
      "reset": begin
        require("reset mid-traffic");
        require("reset during hold");
        require("reset with responses outstanding");
        require("access right after reset");
      end
      "random": begin
        require("processed packet");
        require("stale packet");
        require("stream layout lost");
        require("retired set");
      end
      "header_sync": begin
        require("stream layout lost");
        require("retired set");
        require("stale packet");
        require("end marker");
        require("join granted");
      end
      "lost_replacement", "active_config", "lost_wraps": begin
        require("stream layout lost");
        require("retired set");
        require("stale packet");
        require("processed packet");
      end
      "launch_loss": begin
        require("stream layout lost");
        require("launched layout lost");
        require("retired set");
        require("processed packet");
      end
      default: ;
    endcase
    if (beats_compared == 0) fail("no beat compared");
    if (words_compared == 0) fail("no shift word compared");
    if (sets_compared == 0) fail("no set change compared");
    $display("node %0d compared: %0d beats (%0d with response bits), %0d shift words, %0d end markers, %0d set changes, %0d events, %0d idle checks, %0d reset checks",
             NodeId, beats_compared, payload_compared, words_compared, markers_compared, sets_compared,
             events_compared, idle_checks, reset_checks);
    line = "";
    foreach (model.covers[name]) line = {line, $sformatf(" [%s %0d]", name, model.covers[name])};
    $display("node %0d cover:%s", NodeId, line);
  endtask

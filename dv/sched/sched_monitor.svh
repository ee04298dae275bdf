  // run capture, pick check and run judgement

  typedef struct {
    bit write;
    logic [15:0] addr;
    logic [31:0] wdata;
    logic [31:0] rdata;
    bit error;
    bit timeout;
    longint unsigned start;
    longint unsigned finish;
    int unsigned access_cycles;
  } apb_seen_t;

  // an abort acts within this many stream words, or this many cycles, after its write
  localparam int unsigned AbortWordSlack = 12;
  localparam int unsigned AbortCycleSlack = 40;

  apb_seen_t run_apb[$];
  logic [31:0] run_words[$];
  longint unsigned run_word_cycle[$];
  logic [31:0] run_back_words[$];
  longint unsigned run_back_cycles[$];
  logic [15:0] run_number = '0;
  int unsigned run_fetches = 0;
  bit epoch_carried = 1'b0;
  logic [2:0] epoch_last = '0;

  bit busy_q = 1'b0;
  bit in_run = 1'b0;
  int unsigned runs_done = 0;
  int unsigned runs_started = 0;
  longint unsigned run_start_cycle = 0;
  longint unsigned run_end_cycle = 0;
  longint unsigned run_start_ticks = 0;
  bit pick_tick_after = 1'b0;
  bit pick_tick_same = 1'b0;
  sched_state state_before_write;
  sched_state state_after_write;
  longint unsigned last_write_cycle = 0;
  logic [11:0] last_write_addr = '0;
  logic [31:0] last_write_data = '0;
  logic [31:0] run_now_since_begin = '0;
  sched_state state_at_tick;
  sched_state state_at_start;
  sched_net_plan net_at_start;
  int run_tile = -1;
  bit run_tile_known = 1'b0;
  int pick_candidates[$];
  bit abort_written = 1'b0;
  int unsigned abort_words = 0;
  longint unsigned abort_cycle = 0;
  sched_prediction last_prediction;
  sched_prediction pending[$];
  bit run_unresolved = 1'b0;

  // records of good config packets that name another tile than the run's
  int unsigned foreign_records = 0;
  function automatic void check_foreign();
    int unsigned n;
    logic [31:0] covered[$];
    n = run_words.size();
    if (!in_run || !run_tile_known || n < 4) return;
    // a config of one record ends here: header, global, record, crc
    if (run_words[n-4][31:29] == TypeConfig && run_words[n-4][24:20] == 5'd1 && check_ok(run_words[n-4])) begin
      covered = {run_words[n-4], run_words[n-3], run_words[n-2]};
      if (crc32::of(covered) == run_words[n-1] && run_words[n-2][31:27] != 5'(run_tile)) foreign_records++;
    end
  endfunction

  // master protocol state
  bit m_psel_q = 1'b0;
  int m_phase = 0;
  apb_seen_t m_current;
  logic [15:0] run_apb_timeout = 16'h0400;

  // tick estimate
  longint unsigned tick_counter = 0;
  logic [15:0] tick_period = 16'h018F;
  longint unsigned last_tick_cycle = 0;
  longint unsigned ticks = 0;
  longint unsigned tick_cycles[$];
  int unsigned tick_offset = 0;
  sched_state state_before_tick;
  int unsigned eligible_cycles = 0;
  bit pick_check_enable = 1'b1;

  function automatic void apb_monitor();
    if (vif.m_penable && !vif.m_psel) mismatch("apb master: penable without psel");
    if (vif.m_psel && !vif.m_penable) begin
      if (m_phase != 0) mismatch("apb master: setup phase inside an access");
      if (m_psel_q) mismatch("apb master: psel did not fall between two accesses");
      if (!vif.busy) mismatch("apb master: access while no run is in progress");
      m_current.write = vif.m_pwrite;
      m_current.addr = vif.m_paddr;
      m_current.wdata = vif.m_pwdata;
      m_current.rdata = '0;
      m_current.error = 1'b0;
      m_current.timeout = 1'b0;
      m_current.start = cycle;
      m_current.access_cycles = 0;
      m_phase = 1;
    end else if (vif.m_psel && vif.m_penable) begin
      if (m_phase == 0) mismatch("apb master: access phase without a setup phase");
      if (vif.m_pwrite != m_current.write || vif.m_paddr != m_current.addr || (vif.m_pwrite && vif.m_pwdata != m_current.wdata))
        mismatch("apb master: address or data changed during an access");
      m_current.access_cycles++;
      m_phase = 2;
      if (vif.m_pready) begin
        m_current.rdata = vif.m_prdata;
        m_current.error = vif.m_pslverr;
        m_current.finish = cycle;
        run_apb.push_back(m_current);
        if (vif.m_pslverr) cover_hit("apb_master_slverr");
        if (m_current.access_cycles > 1) cover_hit("apb_master_wait");
        m_phase = 0;
      end
    end else if (m_phase != 0) begin
      m_current.timeout = 1'b1;
      cover_hit("apb_master_timeout");
      m_current.finish = cycle;
      run_apb.push_back(m_current);
      checks++;
      if (m_phase == 1) mismatch("apb master: psel fell after the setup phase");
      else if (m_current.access_cycles != run_apb_timeout)
        mismatch($sformatf("apb master: access to %04h dropped after %0d access cycles, APB_TIMEOUT is %0d",
                           m_current.addr, m_current.access_cycles, run_apb_timeout));
      m_phase = 0;
    end
    m_psel_q = vif.m_psel;
  endfunction

  // tiles whose idle input changed too recently to know what the pick saw
  function automatic void idle_view(output logic [MaxTiles-1:0] idle, output int ambiguous[$]);
    idle = '0;
    ambiguous.delete();
    for (int t = 0; t < NumTiles; t++) begin
      idle[t] = vif.tile_idle[t];
      if (cycle - idle_changed[t] <= 8 && idle_changed[t] != 0) ambiguous.push_back(t);
    end
  endfunction

  // every tile the scheduler may pick now
  function automatic void expected_picks(output int picks[$], output bit unsure);
    logic [MaxTiles-1:0] maybe;
    logic [MaxTiles-1:0] idle;
    int ambiguous[$];
    sched_state states[$];
    sched_state ahead;
    picks.delete();
    idle_view(idle, ambiguous);
    states.push_back(state);
    // the state without the last tick's new due flags
    if (cycle - last_tick_cycle <= 6 && state_before_tick != null) begin
      ahead = state.copy();
      for (int t = 0; t < NumTiles; t++) if (state.due[t] && !state_before_tick.due[t]) ahead.due[t] = 1'b0;
      states.push_back(ahead);
    end
    // the state without the last register write, which acts a few cycles after it completes
    if (cycle - last_write_cycle <= 4 && state_before_write != null) begin
      ahead = state.copy();
      for (int t = 0; t < NumTiles; t++) begin
        if (state_after_write.run_now[t] != state_before_write.run_now[t]) ahead.run_now[t] = state_before_write.run_now[t];
        if (state_after_write.hold[t] != state_before_write.hold[t]) ahead.hold[t] = state_before_write.hold[t];
        if (state_after_write.due[t] != state_before_write.due[t]) ahead.due[t] = state_before_write.due[t];
      end
      if (state_after_write.ctrl_enable != state_before_write.ctrl_enable) ahead.ctrl_enable = state_before_write.ctrl_enable;
      if (state_after_write.stopped != state_before_write.stopped) ahead.stopped = state_before_write.stopped;
      states.push_back(ahead);
    end
    if (tick_counter + 6 >= tick_period) begin
      ahead = state.copy();
      ahead.tick();
      states.push_back(ahead);
    end
    unsure = states.size() > 1 || ambiguous.size() > 0;
    for (int t = 0; t < NumTiles; t++) if (state.run_now_unsure[t]) unsure = 1'b1;
    maybe = '0;
    foreach (ambiguous[a]) maybe[ambiguous[a]] = 1'b1;
    foreach (states[s]) states[s].pick_options(idle & ~maybe, maybe, picks);
  endfunction

  function automatic void show_schedule();
    $display("  model: enable %0d stopped %0d busy %0d last pick %0d, last tick at %0d, counter %0d of %0d",
             state.ctrl_enable, state.stopped, state.busy, state.last_pick, last_tick_cycle, tick_counter, tick_period);
    for (int t = 0; t < NumTiles; t++)
      $display("  tile %0d: idle %0d (changed %0d) run-now %0d hold %0d enable %0d due %0d countdown %0d grace %0d overdue %0d",
               t, vif.tile_idle[t], idle_changed[t], state.run_now[t], state.hold[t], state.tile_enable[t], state.due[t],
               state.countdown[t], state.grace_count[t], state.overdue[t]);
  endfunction

  // A request that may have stayed pending after its tile's pick was not pending when its tile would
  // have been picked and another one was.
  function automatic void resolve_unsure(int picked);
    sched_state probe;
    logic [MaxTiles-1:0] idle;
    logic [MaxTiles-1:0] maybe;
    int ambiguous[$];
    int options[$];
    idle_view(idle, ambiguous);
    maybe = '0;
    foreach (ambiguous[a]) maybe[ambiguous[a]] = 1'b1;
    for (int t = 0; t < NumTiles; t++) begin
      if (!state.run_now_unsure[t] || t == picked) continue;
      probe = state_at_start.copy();
      probe.busy = 1'b0;
      foreach (probe.run_now_unsure[u]) probe.run_now_unsure[u] = 1'b0;
      probe.run_now[t] = 1'b1;
      options.delete();
      probe.pick_options(idle & ~maybe, maybe, options);
      if (options.size() == 1 && options[0] == t) state.run_now_unsure[t] = 1'b0;
    end
  endfunction

  function automatic void run_begin();
    bit unsure;
    runs_started++;
    in_run = 1'b1;
    run_start_cycle = cycle;
    run_start_ticks = ticks;
    run_now_since_begin = '0;
    run_words.delete();
    run_word_cycle.delete();
    run_back_words.delete();
    run_back_cycles.delete();
    run_apb.delete();
    run_number = run_number == 16'hFFFF ? 16'd1 : run_number + 16'd1;
    run_fetches = 0;
    abort_written = 1'b0;
    rx_packet = 0;
    if (rx_words.size() != 0) mismatch("stream: a run began inside a packet");
    state_at_start = state.copy();
    net_at_start = net.copy();
    run_apb_timeout = state.apb_timeout;
    expected_picks(pick_candidates, unsure);
    run_tile_known = 1'b0;
    run_tile = -1;
    checks++;
    if (pick_candidates.size() == 0) begin
      mismatch("pick: a run began while no tile is eligible in the model");
      show_schedule();
    end
    $display("[%0d] run %0d begins, picks %p", cycle, runs_started - 1, pick_candidates);
    // the pick took effect an edge before busy_o rose, so a tick seen at the last falling edge came after it
    pick_tick_after = ticks > 0 && last_tick_cycle + 1 == cycle;
    pick_tick_same = ticks > 0 && last_tick_cycle + 2 == cycle;
    state_at_tick = state_before_tick;
    if (pick_candidates.size() == 1) begin
      run_tile = pick_candidates[0];
      run_tile_known = 1'b1;
      if (state_at_start.run_now[run_tile] && state_at_start.ctrl_enable &&
          state_at_start.mask_of(state_at_start.due) != '0)
        cover_hit("run_now_over_due");
      if (pick_tick_same || pick_tick_after) state.undo_overdue(run_tile, state_at_tick);
      state.take_pick_late(run_tile, pick_tick_after ? 1 : 0, state_at_start.period[run_tile],
                           state_at_start.tile_enable[run_tile]);
      // a request written just before the pick may have come after it and stay pending
      resolve_unsure(run_tile);
      if (cycle - last_write_cycle <= 3 && last_write_addr == RegRunNow && last_write_data[run_tile] &&
          state_before_write != null && (state_before_write.run_now[run_tile] || state_before_write.due[run_tile]))
        state.run_now_unsure[run_tile] = 1'b1;
    end else begin
      state.busy = 1'b1;
    end
  endfunction

  // the first burst of a run names its tile
  function automatic void note_fetch(logic [31:0] addr);
    int found[$];
    if (!in_run) return;
    run_fetches++;
    if (run_fetches != 1) return;
    for (int t = 0; t < NumTiles; t++) begin
      if (((state_at_start.prog[t] & ~32'(BeatBytes - 1)) == addr) &&
          (pick_candidates.size() == 0 || t inside {pick_candidates}))
        found.push_back(t);
    end
    if (run_tile_known) begin
      checks++;
      if (!(run_tile inside {found})) begin
        mismatch($sformatf("pick: expected tile %0d, the first fetch is at %08h", run_tile, addr));
        if (trace) show_schedule();
      end
      return;
    end
    if (found.size() != 1) begin
      mismatch($sformatf("pick: the first fetch at %08h names %0d of the candidate tiles", addr, found.size()));
      return;
    end
    run_tile = found[0];
    run_tile_known = 1'b1;
    if (pick_tick_same || pick_tick_after) state.undo_overdue(run_tile, state_at_tick);
    state.undo_overdue(run_tile, state_at_start);
    state.take_pick_late(run_tile, ticks - run_start_ticks + (pick_tick_after ? 1 : 0), state_at_start.period[run_tile],
                         state_at_start.tile_enable[run_tile]);
    // a request written after the pick stays pending
    state.run_now[run_tile] = run_now_since_begin[run_tile];
    resolve_unsure(run_tile);
  endfunction

  function automatic bit same_access(apb_expect_t expected, apb_seen_t seen);
    return expected.write == seen.write && expected.addr == seen.addr && (!expected.write || expected.wdata == seen.wdata);
  endfunction

  // the accesses seen fit the expected list, where a repeated item takes any number of reads
  function automatic bit apb_match(apb_expect_t expected[$], apb_seen_t seen[$]);
    bit reach[];
    bit step[];
    int unsigned count;
    int unsigned at;
    reach = new[seen.size() + 1];
    reach[0] = 1'b1;
    foreach (expected[i]) begin
      step = new[seen.size() + 1];
      for (int j = 0; j <= seen.size(); j++) begin
        if (!reach[j]) continue;
        if (!expected[i].repeated) begin
          if (j < seen.size() && same_access(expected[i], seen[j])) step[j+1] = 1'b1;
        end else begin
          if (expected[i].min_count == 0) step[j] = 1'b1;
          count = 0;
          at = j;
          while (at < seen.size() && same_access(expected[i], seen[at])) begin
            at++;
            count++;
            if (count >= expected[i].min_count) step[at] = 1'b1;
          end
        end
      end
      reach = step;
    end
    return reach[seen.size()];
  endfunction

  function automatic bit words_match(sched_prediction prediction);
    if (prediction.words.size() != run_words.size()) return 1'b0;
    foreach (run_words[i]) if (run_words[i] !== prediction.words[i]) return 1'b0;
    return 1'b1;
  endfunction

  function automatic string result_text(run_result_t r);
    return $sformatf("tile %0d result %0d error %0d index %03h value %08h", r.tile, r.result, r.error, r.index, r.value);
  endfunction

  function automatic void show_difference(sched_prediction prediction);
    int unsigned shown;
    int first;
    first = -1;
    for (int i = 0; i < run_words.size() || i < prediction.words.size(); i++) begin
      if (i >= run_words.size() || i >= prediction.words.size() || run_words[i] !== prediction.words[i]) begin
        first = i;
        break;
      end
    end
    $display("  expected %s", result_text(prediction.result));
    $display("  stream: %0d words seen, %0d expected, first difference at word %0d", run_words.size(),
             prediction.words.size(), first);
    shown = 0;
    if (first >= 0) begin
      for (int i = (first > 3 ? first - 3 : 0); i < first + 6; i++) begin
        $display("    word %0d seen %s expected %s", i,
                 i < run_words.size() ? $sformatf("%08h", run_words[i]) : "--------",
                 i < prediction.words.size() ? $sformatf("%08h", prediction.words[i]) : "--------");
      end
    end
    $display("  apb: %0d accesses seen, %0d items expected", run_apb.size(), prediction.apb.size());
    foreach (prediction.apb[i]) begin
      if (shown++ > 24) break;
      $display("    expected %s %04h %08h%s", prediction.apb[i].write ? "W" : "R", prediction.apb[i].addr,
               prediction.apb[i].wdata, prediction.apb[i].repeated ? " repeated" : "");
    end
    shown = 0;
    foreach (run_apb[i]) begin
      if (shown++ > 24) break;
      $display("    seen     %s %04h %08h%s%s", run_apb[i].write ? "W" : "R", run_apb[i].addr, run_apb[i].wdata,
               run_apb[i].error ? " slverr" : "", run_apb[i].timeout ? " timeout" : "");
    end
  endfunction

  function automatic void add_abort_candidates(sched_prediction base, run_config_t cfg,
                                               ref abort_point_t points[$]);
    abort_point_t point;
    point.index = 0;
    point.offset = -1;
    point.stage = AbortAfterEpoch;
    points.push_back(point);
    point.stage = AbortAfterReset;
    points.push_back(point);
    foreach (base.cmd_opcode[i]) begin
      point.index = i;
      point.offset = -1;
      point.stage = AbortAtFetch;
      points.push_back(point);
      point.stage = AbortInCommand;
      if (base.cmd_opcode[i] == OpStream) begin
        logic [31:0] first_word;
        int unsigned length;
        // the length comes from the program itself
        first_word = flash.word(command_address(base, cfg, i));
        length = first_word[19:0];
        for (int w = 0; w <= int'(length); w++) begin
          point.offset = w;
          points.push_back(point);
        end
      end else begin
        points.push_back(point);
      end
    end
  endfunction

  // flash address of command i, from the sizes of the commands before it
  function automatic logic [31:0] command_address(sched_prediction base, run_config_t cfg, int unsigned index);
    logic [31:0] addr;
    addr = {cfg.prog[31:2], 2'b00};
    for (int unsigned i = 0; i < index; i++) begin
      case (base.cmd_opcode[i])
        OpStream, OpWrite: addr += 8;
        OpCheck, OpPoll: addr += 12;
        default: addr += 4;
      endcase
    end
    return addr;
  endfunction

  // the port timing of the run, which the model's return waits and POLL ends follow
  function automatic sched_observation observation();
    sched_observation obs;
    obs = new();
    obs.sent_cycles = run_word_cycle;
    obs.back_words = run_back_words;
    obs.back_cycles = run_back_cycles;
    foreach (run_apb[i]) begin
      obs.apb_starts.push_back(run_apb[i].start);
      obs.apb_answers.push_back(run_apb[i].finish);
    end
    return obs;
  endfunction

  // a prediction for every way in which the return waits that end close to RETURN_TIMEOUT may go
  localparam int unsigned MaxTimingForks = 4;

  function automatic void predict_timings(run_config_t cfg, abort_point_t point, sched_observation obs,
                                          ref sched_prediction options[$]);
    sched_prediction option;
    int unsigned forks;
    forks = 0;
    predictor.carry_valid = epoch_carried;
    predictor.carry_epoch = epoch_last;
    for (int unsigned choice = 0; choice == 0 || choice < (1 << forks); choice++) begin
      option = predictor.predict(run_tile, cfg, net_at_start.copy(), point, run_number, obs, choice);
      options.push_back(option);
      if (option.timing_forks > forks) forks = option.timing_forks > MaxTimingForks ? MaxTimingForks : option.timing_forks;
    end
  endfunction

  function automatic void judge_run();
    run_config_t cfg;
    sched_observation obs;
    sched_prediction base;
    sched_prediction options[$];
    sched_prediction fits[$];
    abort_point_t none;
    abort_point_t points[$];
    bit epoch_failed;
    bit same;
    cfg = state_at_start.run_config(run_tile);
    none.stage = AbortNone;
    none.index = 0;
    none.offset = -1;
    epoch_failed = run_apb.size() > 0 && (run_apb[0].error || run_apb[0].timeout);
    obs = observation();
    predict_timings(cfg, none, obs, options);
    base = options[0];

    if (epoch_failed || !abort_written || (base.has_error && base.prefix_words <= abort_words + AbortWordSlack) ||
        run_end_cycle - abort_cycle <= AbortCycleSlack) begin
      foreach (options[k]) if (words_match(options[k]) && apb_match(options[k].apb, run_apb)) fits.push_back(options[k]);
    end

    if (abort_written && !epoch_failed) begin
      add_abort_candidates(base, cfg, points);
      foreach (points[k]) begin
        options.delete();
        predict_timings(cfg, points[k], obs, options);
        foreach (options[j]) begin
          if (options[j].prefix_words < abort_words || options[j].prefix_words > abort_words + AbortWordSlack) continue;
          if (words_match(options[j]) && apb_match(options[j].apb, run_apb)) fits.push_back(options[j]);
        end
      end
    end

    checks++;
    if (fits.size() == 0) begin
      mismatch($sformatf("run %0d of tile %0d: stream or network accesses differ from the model%s", runs_done,
                         run_tile, abort_written ? " (an abort was written)" : ""));
      show_difference(base);
      last_prediction = base;
      carry_epoch(base);
      state.finish(base.result);
      run_unresolved = 1'b0;
      return;
    end
    if (abort_written) cover_hit(fits[0].result.error == ErrAbort ? "abort_taken" : "abort_ignored");
    if (abort_written && fits[0].result.error == ErrAbort)
      cover_hit($sformatf("abort_words_after_write_%0d", fits[0].prefix_words - abort_words));
    if (epoch_failed) cover_hit("epoch_read_failed");
    if (fits[0].result.result == ResultError && fits[0].words.size() > fits[0].prefix_words + 5)
      cover_hit("filler_sent");
    cover_hit($sformatf("result_%0d_error_%0d", fits[0].result.result, fits[0].result.error));
    foreach (fits[0].cmd_opcode[i]) cover_hit($sformatf("command_%0d", fits[0].cmd_opcode[i]));
    if (pick_candidates.size() > 1) cover_hit("pick_unsure");
    if (fits[0].reset_waited && fits[0].marker_seen && fits[0].ignored_words > 0) cover_hit("return_marker_after_ignored");
    if (fits[0].reset_waited && !fits[0].marker_seen) cover_hit("return_no_marker");
    if (fits[0].poll_end_offset >= 0 && fits[0].poll_end_offset == longint'(cfg.poll_timeout)) cover_hit("poll_end_on_limit");
    if (fits[0].timing_forks > 0) cover_hit("return_wait_near_timeout");
    same = 1'b1;
    foreach (fits[k]) if (fits[k].result != fits[0].result) same = 1'b0;
    last_prediction = fits[0];
    carry_epoch(fits[0]);
    if (same) begin
      state.finish(fits[0].result);
      run_unresolved = 1'b0;
    end else begin
      pending = fits;
      run_unresolved = 1'b1;
    end
  endfunction

  function automatic void carry_epoch(sched_prediction prediction);
    if (!prediction.allocated) return;
    epoch_carried = 1'b1;
    epoch_last = prediction.last_epoch;
  endfunction

  // words still in the stand-in when busy_o fell
  int unsigned queued_at_end = 0;

  function automatic void run_end();
    run_end_cycle = cycle;
    queued_at_end = return_queue.size();
    in_run = 1'b0;
    if (rx_words.size() != 0) mismatch("stream: busy fell inside a packet");
    if (!run_tile_known) begin
      mismatch("run: the tile of the run is not known");
      state.busy = 1'b0;
    end else begin
      judge_run();
      $display("[%0d] run %0d: %s", cycle, runs_done, result_text(last_prediction.result));
    end
    runs_done++;
  endfunction

  // reset of the block abandons the run
  function automatic void monitor_reset();
    busy_q = 1'b0;
    in_run = 1'b0;
    run_number = '0;
    epoch_carried = 1'b0;
    m_psel_q = 1'b0;
    m_phase = 0;
    tick_counter = 0;
    tick_period = 16'h018F;
    eligible_cycles = 0;
  endfunction

  function void monitor_edge();
    int picks[$];
    bit unsure;
    if (!vif.rst_n) begin
      monitor_reset();
    end else if (active) begin
      apb_monitor();
      if (vif.out_valid && !vif.out_ready) cover_hit("stream_backpressure");
      if (vif.out_valid && vif.out_ready) begin
        if (!vif.busy) mismatch($sformatf("stream: word %08h sent while no run is in progress", vif.out_data));
        run_words.push_back(vif.out_data);
        run_word_cycle.push_back(cycle);
        standin_take(vif.out_data);
        check_foreign();
      end
      if (vif.busy && !busy_q) run_begin();
      else if (!vif.busy && busy_q) run_end();
      busy_q = vif.busy;
      if (in_run && vif.in_valid && vif.in_ready) begin
        run_back_words.push_back(vif.in_data);
        run_back_cycles.push_back(cycle);
      end

      // tick estimate, from the release of the internal reset
      if (since_release() >= 2 + tick_offset) begin
        if (tick_counter >= tick_period) begin
          tick_counter = 0;
          tick_period = state.prescale;
          state_before_tick = state.copy();
          state.tick();
          if (state.overdue_cnt != state_before_tick.overdue_cnt) cover_hit("overdue");
          if (trace) $display("[%0d] tick: due %0h run-now %0h overdue %0h count %0d enable %0h", cycle,
                              state.mask_of(state.due), state.mask_of(state.run_now), state.mask_of(state.overdue),
                              state.overdue_cnt, state.mask_of(state.tile_enable));
          last_tick_cycle = cycle;
          ticks++;
          tick_cycles.push_back(cycle);
          if (tick_cycles.size() > 256) void'(tick_cycles.pop_front());
        end else begin
          tick_counter++;
        end
      end

      // an eligible tile is picked within a few cycles
      if (pick_check_enable && !vif.busy && !run_unresolved && since_release() > 8) begin
        expected_picks(picks, unsure);
        if (picks.size() > 0 && !unsure) eligible_cycles++;
        else eligible_cycles = 0;
        if (eligible_cycles == 24) mismatch($sformatf("pick: tile %0d is eligible and no run began", picks[0]));
      end else begin
        eligible_cycles = 0;
      end
    end
  endfunction

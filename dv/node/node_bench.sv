module node_bench
  import cpn_pkg::*;
  import node_tb_pkg::*;
#(
  parameter int unsigned NodeId = 0
) (
  input  logic clk_i,
  output logic done_o,
  output logic failed_o
);

  timeunit 1ns;
  timeprecision 1ps;

  localparam int unsigned ErrorPrints = 20;
  localparam longint ProgressLimit = 20000;
  localparam longint EventSlack = 3;
  localparam longint PassLatency = 5;

  // device under test
  logic rst_n;
  beat_t up_beat;
  logic up_valid;
  logic up_ready;
  beat_t dn_beat;
  logic dn_valid;
  logic dn_ready;
  core_word_t word;
  logic word_valid;
  logic word_ready;
  logic [ShiftWordW-1:0] resp;
  logic resp_valid;
  logic resp_ready;
  logic grant;
  logic refuse;
  beat_t up_beat_q;
  logic up_valid_q;
  logic dn_ready_q;
  logic word_ready_q;
  logic resp_valid_q;
  layout_t active;
  layout_t pending;
  logic idle;
  stream_evt_t evt;

  // the neighbours share the node's reset, so their outputs take reset values at once
  assign up_beat = rst_n ? up_beat_q : sync_beat();
  assign up_valid = rst_n ? up_valid_q : 1'b1;
  assign dn_ready = rst_n ? dn_ready_q : 1'b1;
  assign word_ready = rst_n ? word_ready_q : 1'b1;
  assign resp_valid = rst_n ? resp_valid_q : 1'b0;

  cpn_node #(
    .NodeId(NodeId)
  ) u_node (
    .clk_i       (clk_i),
    .rst_ni      (rst_n),
    .up_beat_i   (up_beat),
    .up_valid_i  (up_valid),
    .up_ready_o  (up_ready),
    .dn_beat_o   (dn_beat),
    .dn_valid_o  (dn_valid),
    .dn_ready_i  (dn_ready),
    .word_o      (word),
    .word_valid_o(word_valid),
    .word_ready_i(word_ready),
    .resp_i      (resp),
    .resp_valid_i(resp_valid),
    .resp_ready_o(resp_ready),
    .grant_i     (grant),
    .refuse_i    (refuse),
    .active_o    (active),
    .pending_o   (pending),
    .idle_o      (idle),
    .evt_o       (evt)
  );

  function automatic beat_t sync_beat();
    beat_t beat;
    beat = '0;
    beat.tag.kind = BeatSync;
    beat.tag.eop = 1'b1;
    beat.tag.width = Width32;
    beat.data = SyncWord;
    return beat;
  endfunction

  // environment
  string test_name;
  longint unsigned seed;
  node_model model;
  stream_gen gen;
  prng rng_up;
  prng rng_dn;
  prng rng_seq;
  prng rng_permit;
  prng rng_test;
  longint cycle;
  int unsigned errors;
  string first_error;
  bit stop_test;

  // stimulus knobs
  int unsigned up_gap_percent;
  int unsigned up_gap_max;
  int unsigned dn_ready_percent;
  int unsigned dn_stall_percent;
  int unsigned dn_stall_max;
  int unsigned seq_ready_percent;
  int unsigned capture_percent;
  int unsigned capture_max;
  int unsigned latency_min;
  int unsigned latency_max;
  int unsigned permit_early_percent;
  int unsigned permit_refuse_percent;
  int unsigned permit_both_percent;
  int unsigned permit_delay_min;
  int unsigned permit_delay_max;
  bit permit_drop_active;

  // comparison counts
  int unsigned beats_compared;
  int unsigned payload_compared;
  int unsigned words_compared;
  int unsigned markers_compared;
  int unsigned sets_compared;
  int unsigned events_compared;
  int unsigned idle_checks;
  int unsigned reset_checks;

  // driver, sink and stand-in state
  bit up_replace;
  int unsigned up_hold_from;
  int unsigned up_gap_left;
  int unsigned dn_stall_left;
  int unsigned capture_left;
  int unsigned response_index;
  logic [ShiftWordW-1:0] response_data[$];
  longint response_due[$];
  int unsigned join_inflight;
  bit scheduled;
  bit scheduled_grant;
  bit scheduled_both;
  longint scheduled_at;
  bit early_armed;
  bit refuse_used;
  longint release_at;
  bit release_armed;
  bit first_after_reset;
  longint release_cycle;
  bit beat_since_reset;
  layout_t seen_active;
  layout_t seen_pending;
  layout_t matched_active;
  layout_t matched_pending;
  longint last_progress;

  // throughput window
  int unsigned window_first;
  int unsigned window_last;
  longint window_up_start;
  longint window_up_end;
  longint window_dn_start;
  longint window_dn_end;
  longint accept_cycle[int unsigned];
  longint pass_latency;

  function automatic void fail(string text);
    errors++;
    if (errors == 1) first_error = text;
    if (errors <= ErrorPrints) $display("[%0t] node %0d ERROR %s", $time, NodeId, text);
  endfunction

  function automatic void note_cover(string name);
    model.count(name);
  endfunction

  function automatic int unsigned covered(string name);
    if (!model.covers.exists(name)) return 0;
    return model.covers[name];
  endfunction

  // permit decision for a join header, taken when the node accepts it
  function automatic bit permit_decide();
    join_inflight++;
    if (grant) return 1'b0;
    if (refuse) return 1'b1;
    if (!scheduled) begin
      scheduled = 1'b1;
      scheduled_both = rng_permit.percent(permit_both_percent);
      scheduled_grant = !rng_permit.percent(permit_refuse_percent);
      scheduled_at = cycle + longint'(rng_permit.range(permit_delay_min, permit_delay_max));
    end
    note_cover("join waited");
    return !(scheduled_grant || scheduled_both);
  endfunction

  // up port
  function automatic void monitor_up();
    bit refusal;
    bit mismatch;
    if (!(up_valid && up_ready)) return;
    last_progress = cycle;
    refusal = 1'b0;
    if (model.is_join(up_beat)) refusal = permit_decide();
    accept_cycle[model.seq] = cycle;
    if (model.seq == window_first) window_up_start = cycle;
    if (model.seq == window_last) window_up_end = cycle;
    if (up_beat.tag.kind == BeatHeader && up_beat.data[WordW-1-:3] == PktData && model.core_on() &&
        !grant && model.sets.verdict(up_beat.data, mismatch) == VerdictApply &&
        model.sets.pending.mode != ModeOff) begin
      note_cover("apply with core active and grant low");
    end
    if (!beat_since_reset && cycle - release_cycle <= 2) note_cover("access right after reset");
    model.accept(up_beat, refusal);
    beat_since_reset = 1'b1;
  endfunction

  // shift words and markers
  function automatic void monitor_word();
    expected_word want;
    logic [ShiftWordW-1:0] answer;
    if (!(word_valid && word_ready)) return;
    last_progress = cycle;
    if (model.words.size() == 0) begin
      fail($sformatf("unexpected shift word %s", word_str(word)));
    end else begin
      want = model.words.pop_front();
      if (want.word.last) begin
        if (!word.last || word.data != '0) begin
          fail($sformatf("end marker expected after word %0d, seen %s", want.index, word_str(word)));
        end
        markers_compared++;
      end else if (word !== want.word) begin
        fail($sformatf("shift word %0d: expected %s, seen %s", want.index, word_str(want.word),
                       word_str(word)));
      end else begin
        words_compared++;
      end
    end
    if (!word.last) begin
      answer = response_word(model.response_seed, response_index, word.data);
      if (word.mode != ModeCompare) begin
        answer[ShiftWordW-1:StreamWordBits] = (ShiftWordW - StreamWordBits)'(rng_seq.word());
      end
      response_data.push_back(answer);
      response_due.push_back(cycle + longint'(rng_seq.range(latency_min, latency_max)));
      response_index++;
      if (rng_seq.percent(capture_percent)) capture_left = rng_seq.range(1, capture_max);
    end
  endfunction

  function automatic void monitor_resp();
    if (!(resp_valid && resp_ready)) return;
    last_progress = cycle;
    void'(response_data.pop_front());
    void'(response_due.pop_front());
  endfunction

  // ring out
  function automatic void monitor_dn();
    expected_beat want;
    beat_t expect_beat;
    if (!(dn_valid && dn_ready)) return;
    last_progress = cycle;
    if (model.beats.size() == 0) begin
      fail($sformatf("unexpected beat %s", beat_str(dn_beat)));
      return;
    end
    want = model.beats.pop_front();
    if (!model.out_beat(want, expect_beat)) begin
      fail($sformatf("beat %0d left before the shift words it carries were complete", want.seq));
    end else if (dn_beat !== expect_beat) begin
      fail($sformatf("beat %0d: expected %s, seen %s", want.seq, beat_str(expect_beat), beat_str(dn_beat)));
    end else begin
      beats_compared++;
      if (want.insert) payload_compared++;
    end
    if (want.joining) begin
      if (!grant && !refuse) fail($sformatf("held header %0d left before the permit", want.seq));
      if (join_inflight > 0) join_inflight--;
      if (refuse && !grant) refuse_used = 1'b1;
    end
    foreach (model.events[i]) begin
      if (model.events[i].seq == want.seq) model.events[i].deadline = cycle + EventSlack;
    end
    if (want.seq == window_first) window_dn_start = cycle;
    if (want.seq == window_last) window_dn_end = cycle;
    if (want.beat.tag.kind == BeatHeader && accept_cycle.exists(want.seq) && pass_latency < 0 &&
        dn_ready_percent == 100) begin
      // dn_ready is high throughout, so valid rose one cycle before the transfer
      pass_latency = cycle - accept_cycle[want.seq] - 1;
    end
    if (accept_cycle.exists(want.seq)) accept_cycle.delete(want.seq);
  endfunction

  // sets change only at events, in the order the model queued them
  function automatic void check_set(bit is_active);
    layout_t now;
    layout_t matched;
    expected_set head;
    string name;
    name = is_active ? "active" : "pending";
    now = is_active ? active : pending;
    if (is_active ? now === seen_active : now === seen_pending) return;
    if (is_active) seen_active = now;
    else seen_pending = now;
    matched = is_active ? matched_active : matched_pending;
    if ($isunknown(now)) begin
      fail($sformatf("%s set unknown", name));
      return;
    end
    if (layout_eq(now, matched)) return;
    if ((is_active ? model.active_changes.size() : model.pending_changes.size()) == 0) begin
      fail($sformatf("%s set changed to %s with no event", name, layout_str(now)));
      matched = now;
    end else begin
      head = is_active ? model.active_changes.pop_front() : model.pending_changes.pop_front();
      if (layout_eq(now, head.value)) begin
        matched = head.value;
        sets_compared++;
      end else if (head.has_transient && layout_eq(now, head.transient)) begin
        matched = head.transient;
        if (is_active) model.active_changes.push_front(head);
        else model.pending_changes.push_front(head);
      end else begin
        fail($sformatf("%s set: expected %s, seen %s", name, layout_str(head.value), layout_str(now)));
        matched = head.value;
      end
    end
    if (is_active) matched_active = matched;
    else matched_pending = matched;
  endfunction

  function automatic void monitor_events();
    bit found;
    if ($isunknown(evt)) fail("event pulses unknown");
    if (evt.header || evt.crc || evt.cfg_reject) fail($sformatf("event bits that stay low pulsed: %b", evt));
    for (int unsigned b = EventConfigEpoch; b < EventBits; b++) begin
      if (!evt[b]) continue;
      found = 1'b0;
      foreach (model.events[i]) begin
        if (model.events[i].bit_index == b) begin
          model.events.delete(i);
          found = 1'b1;
          events_compared++;
          break;
        end
      end
      if (!found) fail($sformatf("unexpected event pulse, bit %0d", b));
    end
    for (int i = model.events.size() - 1; i >= 0; i--) begin
      if (model.events[i].deadline >= 0 && cycle > model.events[i].deadline) begin
        fail($sformatf("event bit %0d of beat %0d never pulsed", model.events[i].bit_index,
                       model.events[i].seq));
        model.events.delete(i);
      end
    end
  endfunction

  function automatic void monitor_idle();
    if ($isunknown(idle)) fail("idle unknown");
    if (idle && word_valid) fail("idle while a shift word waits for the sequencer");
    if (idle && response_data.size() > 0) fail("idle while a beat waits for response bits");
    if (word_valid || response_data.size() > 0) idle_checks++;
  endfunction

  function automatic void monitor_reset();
    if (up_ready || resp_ready) fail("a ready is high during reset");
    if (dn_valid || word_valid) fail("a valid is high during reset");
    if (evt != '0) fail("event pulse during reset");
    reset_checks++;
  endfunction

  function automatic void monitor_protocol();
    if ($isunknown({up_ready, dn_valid, word_valid, resp_ready})) fail("handshake signal unknown");
    if (dn_valid && $isunknown(dn_beat)) fail("down beat unknown while valid");
    if (word_valid && $isunknown(word)) fail("shift word unknown while valid");
    if (first_after_reset) begin
      if (up_ready || resp_ready) fail("a ready is high in the first cycle after reset");
      first_after_reset = 1'b0;
      release_cycle = cycle;
    end
    if (!beat_since_reset && (dn_valid || word_valid)) fail("a valid rose before any beat was taken");
  endfunction

  // drivers, after every monitor so that each sees the values of this edge
  function automatic void drive_up();
    bit taken;
    taken = rst_n && up_valid && up_ready;
    if (!(up_replace || !up_valid || taken)) return;
    up_replace = 1'b0;
    if (up_gap_left > 0) begin
      up_gap_left--;
      up_valid_q <= 1'b0;
    end else if (gen.beats.size() == 0 || (rst_n && gen.generated - gen.beats.size() >= up_hold_from)) begin
      up_valid_q <= 1'b0;
    end else if (rst_n && up_gap_percent > 0 && rng_up.percent(up_gap_percent)) begin
      up_gap_left = rng_up.range(0, up_gap_max - 1);
      up_valid_q <= 1'b0;
    end else begin
      up_beat_q <= gen.beats.pop_front();
      up_valid_q <= 1'b1;
    end
  endfunction

  function automatic void drive_dn();
    if (!rst_n) begin
      dn_ready_q <= 1'b1;
    end else if (dn_stall_left > 0) begin
      dn_stall_left--;
      dn_ready_q <= 1'b0;
    end else if (rng_dn.percent(dn_stall_percent)) begin
      dn_stall_left = rng_dn.range(1, dn_stall_max);
      dn_ready_q <= 1'b0;
    end else begin
      dn_ready_q <= rng_dn.percent(dn_ready_percent);
    end
  endfunction

  function automatic void drive_sequencer();
    if (!rst_n) begin
      word_ready_q <= 1'b1;
      resp_valid_q <= 1'b0;
      return;
    end
    if (capture_left > 0) begin
      capture_left--;
      word_ready_q <= 1'b0;
    end else begin
      word_ready_q <= rng_seq.percent(seq_ready_percent);
    end
    if (!resp_valid || resp_ready) begin
      if (response_data.size() > 0 && response_due[0] <= cycle + 1) begin
        resp <= response_data[0];
        resp_valid_q <= 1'b1;
      end else begin
        resp <= ShiftWordW'(rng_seq.word());
        resp_valid_q <= 1'b0;
      end
    end
  endfunction

  // tile controller stand-in, whose levels stay put while a join header is inside the node
  function automatic void drive_permit();
    bit drained;
    if (!model.pending_names_core()) early_armed = 1'b0;
    if (scheduled) begin
      if (cycle + 1 >= scheduled_at) begin
        grant <= scheduled_grant || scheduled_both;
        refuse <= !scheduled_grant || scheduled_both;
        scheduled = 1'b0;
        release_armed = 1'b0;
      end
      return;
    end
    if (join_inflight > 0) return;
    if (!grant && !refuse && model.pending_names_core() && !model.core_on() && !early_armed) begin
      early_armed = 1'b1;
      if (rng_permit.percent(permit_early_percent)) begin
        scheduled = 1'b1;
        scheduled_both = rng_permit.percent(permit_both_percent);
        scheduled_grant = !rng_permit.percent(permit_refuse_percent);
        scheduled_at = cycle + longint'(rng_permit.range(0, permit_delay_max));
      end
      return;
    end
    if (grant && permit_drop_active && model.core_on()) begin
      grant <= 1'b0;
      return;
    end
    drained = model.words.size() == 0 && response_data.size() == 0;
    if ((grant && !refuse && !model.core_on() && !model.pending_names_core() && drained) ||
        (refuse && (refuse_used || !model.pending_names_core()))) begin
      if (!release_armed) begin
        release_armed = 1'b1;
        release_at = cycle + longint'(rng_permit.range(1, 40));
      end else if (cycle >= release_at) begin
        grant <= 1'b0;
        refuse <= 1'b0;
        refuse_used = 1'b0;
        release_armed = 1'b0;
      end
    end else begin
      release_armed = 1'b0;
    end
  endfunction

  always @(posedge clk_i) begin
    cycle = cycle + 1;
    if (!rst_n) begin
      monitor_reset();
    end else begin
      monitor_protocol();
      monitor_up();
      monitor_word();
      monitor_idle();
      monitor_resp();
      monitor_dn();
      check_set(1'b1);
      check_set(1'b0);
      monitor_events();
      if (!drained() && cycle - last_progress > ProgressLimit) begin
        fail($sformatf("no progress for %0d cycles, waiting for %s", ProgressLimit, waiting_for()));
        stop_test = 1'b1;
        last_progress = cycle;
      end
    end
    drive_up();
    drive_dn();
    drive_sequencer();
    drive_permit();
  end

  // valid and data hold until the transfer
  a_dn_hold: assert property (@(posedge clk_i) disable iff (!rst_n)
    dn_valid && !dn_ready |=> dn_valid && $stable(dn_beat))
  else fail("down beat dropped or changed before the transfer");

  a_word_hold: assert property (@(posedge clk_i) disable iff (!rst_n)
    word_valid && !word_ready |=> word_valid && $stable(word))
  else fail("shift word dropped or changed before the transfer");

  c_up_stall: cover property (@(posedge clk_i) disable iff (!rst_n) up_valid && !up_ready);
  c_word_backlog: cover property (@(posedge clk_i) disable iff (!rst_n) word_valid && !word_ready);
  c_resp_stall: cover property (@(posedge clk_i) disable iff (!rst_n) resp_valid && !resp_ready);

  // test steps
  task automatic flush();
    width_e saved_width;
    model.reset();
    gen.reset();
    saved_width = gen.width;
    gen.width = Width32;
    gen.sync();
    gen.width = saved_width;
    response_data.delete();
    response_due.delete();
    response_index = 0;
    capture_left = 0;
    join_inflight = 0;
    up_replace = 1'b1;
    up_gap_left = 0;
    seen_active = '0;
    seen_pending = '0;
    matched_active = '0;
    matched_pending = '0;
    first_after_reset = 1'b1;
    beat_since_reset = 1'b0;
    accept_cycle.delete();
    window_first = '1;
    window_last = '1;
    up_hold_from = '1;
  endtask

  // asynchronous assertion between edges, release on an edge as the reset synchronizer does
  task automatic reset_node(int unsigned cycles);
    #0.3;
    rst_n = 1'b0;
    flush();
    repeat (cycles) @(posedge clk_i);
    rst_n <= 1'b1;
  endtask

  function automatic bit drained();
    return gen.beats.size() == 0 && !up_valid && model.beats.size() == 0 && model.words.size() == 0 &&
           response_data.size() == 0 && !resp_valid;
  endfunction

  function automatic string waiting_for();
    string text;
    text = $sformatf("%0d beats to send, %0d beats and %0d shift words expected, %0d responses open",
                     gen.beats.size(), model.beats.size(), model.words.size(), response_data.size());
    if (model.words.size() > 0) begin
      text = {text, model.words[0].word.last ? ", next word an end marker" :
              $sformatf(", next shift word %0d", model.words[0].index)};
    end
    if (join_inflight > 0) text = {text, $sformatf(", a held header, grant %0d refuse %0d", grant, refuse)};
    return text;
  endfunction

  task automatic drain(string where);
    longint start;
    start = cycle;
    while (!drained() && !stop_test) begin
      @(posedge clk_i);
      if (cycle - start > 500000) begin
        fail($sformatf("no drain after %s, waiting for %s", where, waiting_for()));
        stop_test = 1'b1;
      end
    end
    repeat (12) @(posedge clk_i);
    if (stop_test) return;
    if (idle !== 1'b1) fail($sformatf("idle low after %s", where));
    if (!layout_eq(active, model.visible_active())) begin
      fail($sformatf("active set after %s: expected %s, seen %s", where, layout_str(model.visible_active()),
                     layout_str(active)));
    end
    if (!layout_eq(pending, model.sets.pending)) begin
      fail($sformatf("pending set after %s: expected %s, seen %s", where, layout_str(model.sets.pending),
                     layout_str(pending)));
    end
    if (model.active_changes.size() + model.pending_changes.size() > 0) begin
      fail($sformatf("set changes missing after %s", where));
      model.active_changes.delete();
      model.pending_changes.delete();
    end
    if (model.events.size() > 0) begin
      fail($sformatf("%0d event pulses missing after %s", model.events.size(), where));
      model.events.delete();
    end
  endtask

  task automatic wait_permit_low();
    longint start;
    start = cycle;
    while ((grant || refuse || scheduled) && cycle - start < 5000) @(posedge clk_i);
    if (grant || refuse) fail("permit stand-in never released");
  endtask

  task automatic wait_gen(int unsigned depth);
    while (gen.beats.size() > depth && !stop_test) @(posedge clk_i);
  endtask

  task automatic set_default_knobs();
    up_gap_percent = 10;
    up_gap_max = 4;
    dn_ready_percent = 80;
    dn_stall_percent = 1;
    dn_stall_max = 30;
    seq_ready_percent = 85;
    capture_percent = 2;
    capture_max = 20;
    latency_min = 1;
    latency_max = 4;
    permit_early_percent = 90;
    permit_refuse_percent = 0;
    permit_both_percent = 0;
    permit_delay_min = 0;
    permit_delay_max = 20;
    permit_drop_active = 1'b0;
  endtask

  task automatic full_rate_knobs();
    up_gap_percent = 0;
    dn_ready_percent = 100;
    dn_stall_percent = 0;
    seq_ready_percent = 100;
    capture_percent = 0;
    latency_min = 4;
    latency_max = 4;
  endtask

  // own field and random fields of the other nodes, then one CONFIG packet
  task automatic configure(logic [EpochW-1:0] epoch, int unsigned frame_words, mode_e mode, bit reload,
                           int unsigned offset, int unsigned width);
    gen.build_layout(frame_words, mode, reload, offset, width);
    gen.config_packet(epoch, frame_words);
  endtask

  task automatic configure_off(logic [EpochW-1:0] epoch, int unsigned frame_words);
    gen.build_layout(frame_words, ModeOff, 1'b0, 0, 0);
    gen.config_packet(epoch, frame_words);
  endtask

  `include "node_tests.svh"

  initial begin
    rst_n = 1'b1;
    up_valid_q = 1'b0;
    up_beat_q = '0;
    dn_ready_q = 1'b1;
    word_ready_q = 1'b1;
    resp_valid_q = 1'b0;
    resp = '0;
    grant = 1'b0;
    refuse = 1'b0;
    done_o = 1'b0;
    failed_o = 1'b0;
    cycle = 0;
    errors = 0;
    first_error = "";
    stop_test = 1'b0;
    pass_latency = -1;
    if (!$value$plusargs("test=%s", test_name)) test_name = "basic";
    if (!$value$plusargs("seed=%d", seed)) seed = longint'($urandom());
    seed = seed * 64'd1000003 + longint'(NodeId);
    model = new(NodeId, seed ^ 64'h5EED_0000_0000_0001);
    gen = new(NodeId, seed ^ 64'h5EED_0000_0000_0002);
    rng_up = new(seed ^ 64'h5EED_0000_0000_0003);
    rng_dn = new(seed ^ 64'h5EED_0000_0000_0004);
    rng_seq = new(seed ^ 64'h5EED_0000_0000_0005);
    rng_permit = new(seed ^ 64'h5EED_0000_0000_0006);
    rng_test = new(seed ^ 64'h5EED_0000_0000_0007);
    set_default_knobs();
    reset_node(5);
    @(posedge clk_i);
    run_test();
    if (!stop_test) drain("the test");
    report();
    failed_o = errors != 0;
    done_o = 1'b1;
  end

endmodule

module tb_seq;

  timeunit 1ns;
  timeprecision 1ps;

  import cpn_pkg::*;
  import seq_tb_pkg::*;

  localparam int unsigned IndexW = $clog2(ShiftWords);
  localparam real HalfPeriod = 1.25;
  localparam int unsigned ErrorPrints = 20;
  localparam int unsigned ResetCycles = 5;
  localparam int unsigned TailCycles = 16;
  localparam int unsigned ChainsPerBit = NumChains / CompactW;

  logic clk;
  logic rst_n;
  logic rst_sync_n;

  // node side
  core_word_t word;
  logic word_offer;
  logic word_valid;
  logic word_ready;
  logic [ShiftWordW-1:0] resp;
  logic resp_valid;
  logic resp_ready;
  logic resp_taken;

  // tile and tile controller side
  logic [SettleW-1:0] settle;
  logic [NumChains-1:0] scan_in;
  logic [NumChains-1:0] scan_out;
  logic scan_allow;
  logic scan_en;
  logic shift;
  logic capture_req;
  logic capture_done;
  logic capture_err;
  logic scan_active;
  logic scan_lost;
  logic fail;
  logic fail_clear;
  logic idle;

  // sequencer to decompressor and compactor
  logic ring_step;
  logic ring_clear;
  logic mask_write;
  logic [IndexW-1:0] mask_index;
  logic mask_compare;
  logic [ShiftWordW-1:0] mask_data;
  logic mask_swap;
  logic tag_valid;
  logic tag_sample;
  logic tag_compare;
  logic [CompactW-1:0] expected;
  logic [CompactW-1:0] compare_mask;
  logic tag_first;
  logic [IndexW-1:0] tag_index;
  logic tag_signature;

  initial clk = 1'b0;
  always #(HalfPeriod) clk = ~clk;

  // device under test: the part of the core slice behind the node
  cpn_seq #(
    .RespDepth(QueueEntries)
  ) u_seq (
    .clk_i          (clk),
    .rst_ni         (rst_n),
    .rst_sync_ni    (rst_sync_n),
    .word_i         (word),
    .word_valid_i   (word_valid),
    .word_ready_o   (word_ready),
    .resp_taken_i   (resp_taken),
    .settle_i       (settle),
    .lbist_i        (1'b0),
    .lbist_compact_i(1'b0),
    .lbist_final_i  (1'b0),
    .scan_allow_i   (scan_allow),
    .capture_done_i (capture_done),
    .capture_err_i  (capture_err),
    .abort_i        (1'b0),
    .capture_req_o  (capture_req),
    .scan_active_o  (scan_active),
    .scan_lost_o    (scan_lost),
    .scan_en_o      (scan_en),
    .shift_o        (shift),
    .ring_step_o    (ring_step),
    .ring_clear_o   (ring_clear),
    .mask_write_o   (mask_write),
    .mask_index_o   (mask_index),
    .mask_compare_o (mask_compare),
    .mask_data_o    (mask_data),
    .mask_swap_o    (mask_swap),
    .tag_valid_o    (tag_valid),
    .tag_sample_o   (tag_sample),
    .tag_compare_o  (tag_compare),
    .expected_o     (expected),
    .compare_mask_o (compare_mask),
    .tag_first_o    (tag_first),
    .tag_index_o    (tag_index),
    .tag_signature_o(tag_signature),
    .idle_o         (idle)
  );

  cpn_decomp u_decomp (
    .clk_i     (clk),
    .rst_ni    (rst_n),
    .step_i    (ring_step),
    .clear_i   (ring_clear),
    .channels_i(word.data[NumChannels-1:0]),
    .load_i    (1'b0),
    .seed_i    ('0),
    .chains_o  (scan_in)
  );

  cpn_compactor #(
    .RespDepth(QueueEntries)
  ) u_compactor (
    .clk_i             (clk),
    .rst_ni            (rst_n),
    .mask_write_i      (mask_write),
    .mask_index_i      (mask_index),
    .mask_compare_i    (mask_compare),
    .mask_data_i       (mask_data),
    .mask_swap_i       (mask_swap),
    .mask_load_i       (1'b0),
    .mask_load_data_i  ('0),
    .tag_valid_i       (tag_valid),
    .tag_sample_i      (tag_sample),
    .tag_compare_i     (tag_compare),
    .expected_i        (expected),
    .compare_mask_i    (compare_mask),
    .tag_first_i       (tag_first),
    .tag_index_i       (tag_index),
    .tag_signature_i   (tag_signature),
    .scan_out_i        (scan_out),
    .resp_o            (resp),
    .resp_valid_o      (resp_valid),
    .resp_ready_i      (resp_ready),
    .result_valid_o    (),
    .result_first_o    (),
    .result_sample_o   (),
    .result_index_o    (),
    .result_signature_o(),
    .result_fail_o     (),
    .compacted_o       (),
    .mismatch_o        (),
    .fail_set_i        (1'b0),
    .fail_clear_i      (fail_clear),
    .fail_o            (fail)
  );

  assign resp_taken = resp_valid && resp_ready;

  // the node shares the reset, so its word valid falls with it at once
  assign word_valid = word_offer && rst_n;

  // stand-in tile: 256 chains of 32 flops, tail at position 31
  chain_t tile_chain[NumChains];
  chain_t capture_key[NumChains];

  for (genvar i = 0; i < NumChains; i++) begin : g_tail
    assign scan_out[i] = tile_chain[i][ChainLen-1];
  end

  typedef struct {
    logic [ShiftWordW-1:0] data;
    logic [ShiftWordW-1:0] care;
    longint taken;
  } response_t;

  typedef struct {
    longint due;
    logic [NumChains-1:0] inputs;
    logic [NumChains-1:0] tails;
  } shift_t;

  // environment
  string test_name;
  longint unsigned seed;
  prng rng;
  longint cycle;
  longint max_cycles;
  int unsigned errors;
  string first_error;
  bit running = 1'b0;
  bit finished = 1'b0;
  int unsigned tail_left;

  // stimulus knobs
  int unsigned segments;
  int unsigned valid_percent;
  int unsigned ready_percent;
  int unsigned stall_percent;
  int unsigned stall_max;
  int unsigned capture_min;
  int unsigned capture_max;
  int unsigned error_percent;
  int unsigned compare_percent;
  int unsigned reload_percent;
  int unsigned cut_percent;
  int unsigned marker_percent;
  int unsigned patterns_max;
  int unsigned settle_max;
  int unsigned settle_change_percent;
  int unsigned clear_percent;
  bit full_rate;
  int unsigned reset_gap_min;
  int unsigned reset_gap_max;
  int unsigned reset_edges_min;
  int unsigned reset_edges_max;
  int unsigned drop_shift_percent;
  int unsigned drop_capture_percent;
  bit trace;

  // pass requirements
  int unsigned min_captures;
  int unsigned min_errors;
  int unsigned min_full_waits;
  int unsigned min_responses;
  int unsigned min_resets;
  int unsigned min_drops_lost;
  int unsigned min_drops_harmless;

  // driver and stand-in state
  core_word_t word_queue[$];
  int unsigned segments_left;
  bit last_was_marker;
  mode_e last_mode;
  bit last_reload;
  bit settle_pending;
  bit in_reset;
  bit occ_stray;
  bit drop_lossy;
  bit lost_now;
  longint lost_edge;
  int unsigned pattern_masks;
  bit request_before;
  bit answer_before;
  prng reset_rng;
  int unsigned stall_left;
  bit occ_busy;
  longint occ_due;
  bit occ_error;

  // reference model state
  logic [RingW-1:0] ring;
  logic [NumChains-1:0] staging_mask;
  logic [NumChains-1:0] staging_known;
  logic [NumChains-1:0] active_mask;
  logic [NumChains-1:0] active_known;
  chain_t model_chain[NumChains];
  int unsigned position;
  bit fresh;
  bit in_error;
  longint error_edge;
  bit capture_pending;
  longint last_shift;
  bit quiet;
  longint quiet_from;
  longint rise_due;
  longint done_check;
  response_t expect_queue[$];
  shift_t shift_queue[$];
  longint mismatch_edges[$];
  longint maybe_edges[$];
  bit fail_expected;
  bit fail_unknown;
  bit hold_pending;
  logic [ShiftWordW-1:0] held_resp;
  int unsigned scan_run;

  // counts
  int unsigned responses_compared;
  int unsigned words_taken;
  int unsigned markers_taken;
  int unsigned shifts_seen;
  int unsigned captures_done;
  int unsigned capture_errors;
  int unsigned error_words;
  int unsigned full_waits;
  int unsigned max_owed;
  int unsigned fail_sets;
  int unsigned settle_zero_shifts;
  int unsigned unknown_words;
  int unsigned resets;
  int unsigned resets_owed;
  int unsigned resets_capture;
  int unsigned drops_lost;
  int unsigned drops_harmless;

  function automatic void report(string text);
    errors++;
    if (errors == 1) first_error = text;
    if (errors <= ErrorPrints) $display("[%0t] cycle %0d ERROR %s", $time, cycle, text);
  endfunction

  function automatic int unsigned settle_cycles();
    return (settle == 0) ? 1 : int'(settle);
  endfunction

  // knobs per test
  function automatic bit configure(string name);
    segments = 14;
    valid_percent = 70;
    ready_percent = 70;
    stall_percent = 3;
    stall_max = 12;
    capture_min = 1;
    capture_max = 12;
    error_percent = 5;
    compare_percent = 50;
    reload_percent = 70;
    cut_percent = 25;
    marker_percent = 60;
    patterns_max = 3;
    settle_max = 5;
    settle_change_percent = 50;
    clear_percent = 2;
    full_rate = 1'b0;
    min_captures = 5;
    min_errors = 0;
    min_full_waits = 0;
    min_responses = 500;
    reset_gap_min = 0;
    reset_gap_max = 0;
    reset_edges_min = 2;
    reset_edges_max = 5;
    min_resets = 0;
    drop_shift_percent = 0;
    drop_capture_percent = 0;
    min_drops_lost = 0;
    min_drops_harmless = 0;
    case (name)
      "random": ;
      "credit": begin
        segments = 10;
        valid_percent = 100;
        ready_percent = 40;
        stall_percent = 15;
        stall_max = 40;
        error_percent = 0;
        min_full_waits = 20;
      end
      "full_rate": begin
        segments = 8;
        valid_percent = 100;
        ready_percent = 100;
        stall_percent = 0;
        capture_max = 4;
        error_percent = 0;
        cut_percent = 0;
        marker_percent = 50;
        full_rate = 1'b1;
      end
      "reset": begin
        segments = 24;
        error_percent = 10;
        reset_gap_min = 50;
        reset_gap_max = 700;
        min_resets = 3;
      end
      "reset_short": begin
        segments = 24;
        error_percent = 10;
        reset_gap_min = 50;
        reset_gap_max = 700;
        reset_edges_min = 1;
        reset_edges_max = 1;
        min_resets = 3;
      end
      "scan_allow": begin
        segments = 24;
        drop_shift_percent = 1;
        drop_capture_percent = 50;
        min_captures = 3;
        min_drops_lost = 3;
        min_drops_harmless = 5;
      end
      "capture_error": begin
        segments = 16;
        error_percent = 40;
        reload_percent = 90;
        min_captures = 2;
        min_errors = 3;
      end
      default: return 1'b0;
    endcase
    return 1'b1;
  endfunction

  // stimulus as the node sends it: patterns of mask, init and shift words
  function automatic logic [ShiftWordW-1:0] random_bits(int unsigned width);
    logic [ShiftWordW-1:0] bits;
    bits = ShiftWordW'(rng.next());
    if (width < ShiftWordW) bits &= ShiftWordW'((1 << width) - 1);
    return bits;
  endfunction

  function automatic void add_segment();
    mode_e mode;
    bit reload;
    int unsigned patterns;
    int unsigned length;
    int unsigned total;
    int unsigned count;
    int unsigned width;
    int unsigned masks;
    bit marker;
    core_word_t item;

    mode = rng.percent(compare_percent) ? ModeCompare : ModeStream;
    reload = rng.percent(reload_percent);
    if (!last_was_marker && mode == last_mode && reload == last_reload) reload = !reload;
    width = word_width(mode);
    masks = pattern_mask_words(mode, reload);
    patterns = rng.range(1, patterns_max);
    length = masks + InitWords + ShiftWords;
    total = patterns * length;
    if (rng.percent(cut_percent)) total -= rng.range(1, length - 1);
    segments_left--;
    marker = segments_left == 0 || rng.percent(marker_percent);

    count = 0;
    while (count < total) begin
      for (int unsigned w = 0; w < length && count < total; w++) begin
        item = '0;
        item.mode = mode;
        item.mask_reload = reload;
        item.restart = count == 0;
        if (w < masks) begin
          item.data = random_bits(width);
          if (rng.percent(60)) item.data |= random_bits(width);
        end else if (w < masks + InitWords) begin
          item.data = random_bits(width);
        end else if (mode == ModeCompare) begin
          item.data = random_bits(width);
          if (rng.percent(25)) item.data[23:16] = '1;
          if (rng.percent(25)) item.data[23:16] = '0;
        end else begin
          item.data = random_bits(width);
        end
        word_queue.push_back(item);
        count++;
      end
    end
    if (marker) begin
      item = '0;
      item.last = 1'b1;
      item.mode = mode;
      item.mask_reload = reload;
      word_queue.push_back(item);
    end
    last_was_marker = marker;
    last_mode = mode;
    last_reload = reload;
  endfunction

  // word kind as the pattern count gives it
  function automatic int unsigned next_position(core_word_t item);
    return (fresh || item.restart) ? 0 : position;
  endfunction

  function automatic bit scan_free(core_word_t item);
    return next_position(item) < pattern_mask_words(item.mode, item.mask_reload) + InitWords;
  endfunction

  function automatic int shift_index(core_word_t item);
    return int'(next_position(item)) - int'(pattern_mask_words(item.mode, item.mask_reload) + InitWords);
  endfunction

  // one pulse of the capture function over every chain
  function automatic void pulse_chains(ref chain_t chains[NumChains]);
    chain_t previous[NumChains];
    previous = chains;
    for (int i = 0; i < NumChains; i++) begin
      chains[i] = capture_pulse(previous[i], previous[(i+1)%NumChains], capture_key[i]);
    end
  endfunction

  // reference model: one taken word
  function automatic void model_take(core_word_t item, longint taken_at);
    response_t entry;
    shift_t step;
    int unsigned masks;
    int unsigned width;
    int unsigned index;
    int unsigned chain;
    logic [NumChains-1:0] tails;
    logic [CompactW-1:0] compacted;
    logic [CompactW-1:0] care;
    logic [CompactW-1:0] mismatch;

    words_taken++;
    if (item.last) begin
      if (capture_pending) report("end marker taken before the capture of the last pattern ended");
      markers_taken++;
      fresh = 1'b1;
      position = 0;
      in_error = 1'b0;
      if (!quiet) quiet_from = taken_at + 1;
      quiet = 1'b1;
      return;
    end

    if (quiet && !in_error) begin
      quiet = 1'b0;
      rise_due = taken_at + 1;
    end

    index = next_position(item);
    fresh = 1'b0;
    masks = pattern_mask_words(item.mode, item.mask_reload);
    width = word_width(item.mode);
    position = (index + 1) % (masks + InitWords + ShiftWords);
    pattern_masks = masks;

    entry.data = '0;
    entry.care = (item.mode == ModeCompare) ? '1 : ShiftWordW'((1 << StreamWordBits) - 1);
    entry.taken = taken_at;

    if (in_error) begin
      error_words++;
      if (index < masks) begin
        // whether the error state still writes the staging mask is not given
        for (int unsigned b = 0; b < width; b++) begin
          chain = width * index + b;
          if (chain < NumChains) staging_known[chain] = 1'b0;
        end
      end
      expect_queue.push_back(entry);
      return;
    end

    if (index < masks) begin
      for (int unsigned b = 0; b < width; b++) begin
        chain = width * index + b;
        if (chain < NumChains) begin
          staging_mask[chain] = item.data[b];
          staging_known[chain] = 1'b1;
        end
      end
    end else if (index < masks + InitWords) begin
      if (index == masks) ring = '0;
      ring = cpn_model_pkg::ring_step(ring, item.data[NumChannels-1:0]);
    end else begin
      if (capture_pending) report("shift word taken before the capture of the pattern ended");
      ring = cpn_model_pkg::ring_step(ring, item.data[NumChannels-1:0]);
      if (index == masks + InitWords) begin
        active_mask = staging_mask;
        active_known = staging_known;
      end
      step.due = taken_at + 1;
      step.inputs = phase_shift(ring);
      for (int i = 0; i < NumChains; i++) begin
        tails[i] = model_chain[i][ChainLen-1];
        step.tails[i] = tails[i];
        if (!lost_now) model_chain[i] = {model_chain[i][ChainLen-2:0], step.inputs[i]};
      end
      for (int k = 0; k < CompactW; k++) begin
        compacted[k] = ^(tails[ChainsPerBit*k+:ChainsPerBit] & active_mask[ChainsPerBit*k+:ChainsPerBit]);
        care[k] = &active_known[ChainsPerBit*k+:ChainsPerBit];
      end
      if (care != '1) unknown_words++;
      entry.data[CompactW-1:0] = compacted;
      entry.care[CompactW-1:0] &= care;
      if (item.mode == ModeCompare) begin
        mismatch = (compacted ^ item.data[15:8]) & ~item.data[23:16];
        entry.data[15:8] = mismatch;
        entry.care[15:8] &= care;
        if ((mismatch & care) != '0) mismatch_edges.push_back(taken_at);
        else if ((~care & ~item.data[23:16]) != '0) maybe_edges.push_back(taken_at);
      end
      if (!lost_now) shift_queue.push_back(step);
      if (!lost_now && index == masks + InitWords + ShiftWords - 1) begin
        capture_pending = 1'b1;
        last_shift = taken_at + 1;
      end
    end
    expect_queue.push_back(entry);
  endfunction

  // tile controller and tile stand-ins, which the bus reset leaves running
  function automatic void tile_step();
    chain_t next_chain[NumChains];
    bit answer;

    answer = capture_done || capture_err;
    if (trace && answer) begin
      $display("cycle %0d capture answer done %b stray %b pending %b", cycle, capture_done, occ_stray,
               capture_pending);
    end
    if (answer) begin
      if (capture_pending) begin
        if (capture_done) begin
          captures_done++;
          if (!(word_valid && word.last)) done_check = cycle + 1;
        end else begin
          in_error = 1'b1;
          error_edge = cycle;
          if (!quiet) quiet_from = cycle + 1;
          quiet = 1'b1;
          capture_errors++;
        end
        capture_pending = 1'b0;
      end else if (!occ_stray) begin
        report("capture answer with no capture owed");
      end
      occ_busy = 1'b0;
      occ_stray = 1'b0;
    end else if (capture_req && !occ_busy) begin
      occ_busy = 1'b1;
      occ_stray = !rst_n;
      occ_due = cycle + longint'(rng.range(capture_min, capture_max));
      occ_error = rng.percent(error_percent);
    end
    capture_done <= occ_busy && occ_due == cycle + 1 && !occ_error;
    capture_err <= occ_busy && occ_due == cycle + 1 && occ_error;

    next_chain = tile_chain;
    if (scan_en && shift) begin
      for (int i = 0; i < NumChains; i++) next_chain[i] = {tile_chain[i][ChainLen-2:0], scan_in[i]};
    end else if (capture_done) begin
      pulse_chains(next_chain);
      pulse_chains(next_chain);
    end
    for (int i = 0; i < NumChains; i++) tile_chain[i] <= next_chain[i];
    if (!rst_n) model_chain = next_chain;
    request_before = capture_req;
    answer_before = answer;
  endfunction

  // bus reset: the node stand-in is reset with the sequencer, while the tile
  // and its controller run on
  function automatic void reset_step();
    if (trace) $display("cycle %0d in reset, sync %b", cycle, rst_sync_n);
    if (scan_en || shift || resp_valid) report("scan enable, shift or response valid high in reset");
    if (!rst_sync_n && capture_req) report("capture request high in the reset of its own flop");
    if (in_reset && rst_sync_n && capture_req != (request_before && !answer_before)) begin
      report("capture request changed in a bus reset other than by a capture answer");
    end
    if (!in_reset) begin
      resets++;
      if (expect_queue.size() != 0) resets_owed++;
      if (capture_pending || capture_req) resets_capture++;
    end
    in_reset = 1'b1;
    if (occ_busy) occ_stray = 1'b1;
    expect_queue.delete();
    shift_queue.delete();
    mismatch_edges.delete();
    maybe_edges.delete();
    word_queue.delete();
    ring = '0;
    staging_mask = '1;
    staging_known = '1;
    active_mask = '1;
    active_known = '1;
    position = 0;
    fresh = 1'b1;
    in_error = 1'b0;
    capture_pending = 1'b0;
    quiet = 1'b1;
    quiet_from = cycle;
    rise_due = -1;
    done_check = -1;
    fail_expected = 1'b0;
    fail_unknown = 1'b0;
    hold_pending = 1'b0;
    scan_run = 0;
    stall_left = 0;
    last_was_marker = 1'b1;
    settle_pending = 1'b0;
    tile_step();
    word_offer <= 1'b0;
    resp_ready <= 1'b0;
    fail_clear <= 1'b0;
  endfunction

  // every check and every stand-in works on the values of the cycle that
  // ends at this edge, and drives the next cycle through nonblocking writes
  function automatic void edge_step();
    bit word_taken;
    bit resp_taken_now;
    int unsigned run_before;
    bit fail_set;
    bit fail_maybe;
    int unsigned owed;
    bit next_offer;
    core_word_t next_word;
    response_t head;

    in_reset = 1'b0;
    lost_now = !scan_allow && drop_lossy;
    word_taken = word_valid && word_ready;
    owed = expect_queue.size();
    if (trace) begin
      $display("cycle %0d rst %b%b word %b/%b last %b resp %b/%b owed %0d scan_en %b shift %b capture_req %b fail %b/%b", cycle, rst_n, rst_sync_n,
               word_valid, word_ready, word.last, resp_valid, resp_ready, owed, scan_en, shift, capture_req, fail, fail_expected);
    end
    resp_taken_now = resp_valid && resp_ready;

    // response port
    if (resp_valid) begin
      if (expect_queue.size() == 0) begin
        report("response valid with no response owed");
      end else if (expect_queue[0].taken + RespLatency > cycle) begin
        report($sformatf("response of the word taken in cycle %0d offered %0d cycles later",
                         expect_queue[0].taken, cycle - expect_queue[0].taken));
      end
    end else if (expect_queue.size() != 0 && expect_queue[0].taken + RespLatency <= cycle) begin
      report($sformatf("response of the word taken in cycle %0d not offered %0d cycles later",
                       expect_queue[0].taken, cycle - expect_queue[0].taken));
    end
    if (hold_pending && (!resp_valid || resp !== held_resp)) begin
      report("response changed or withdrawn before it was taken");
    end
    hold_pending = resp_valid && !resp_ready;
    held_resp = resp;
    if (resp_taken_now && expect_queue.size() != 0) begin
      head = expect_queue.pop_front();
      if (((resp ^ head.data) & head.care) != '0 || $isunknown(resp & head.care)) begin
        report($sformatf("response of the word taken in cycle %0d is %06h, expected %06h (bits %06h compared)",
                         head.taken, resp, head.data, head.care));
      end
      responses_compared++;
    end

    // sticky fail flag
    if (!fail_unknown && fail !== fail_expected) begin
      report($sformatf("fail flag %b, expected %b", fail, fail_expected));
    end
    fail_set = 1'b0;
    fail_maybe = 1'b0;
    while (mismatch_edges.size() != 0 && mismatch_edges[0] + FailLatency <= cycle) begin
      if (mismatch_edges[0] + FailLatency == cycle) fail_set = 1'b1;
      void'(mismatch_edges.pop_front());
    end
    while (maybe_edges.size() != 0 && maybe_edges[0] + FailLatency <= cycle) begin
      if (maybe_edges[0] + FailLatency == cycle) fail_maybe = 1'b1;
      void'(maybe_edges.pop_front());
    end
    if (fail_set) begin
      fail_expected = 1'b1;
      fail_unknown = 1'b0;
      fail_sets++;
    end else if (fail_maybe) begin
      fail_unknown = 1'b1;
    end else if (fail_clear) begin
      fail_expected = 1'b0;
      fail_unknown = 1'b0;
    end

    // scan port
    run_before = scan_run;
    scan_run = scan_en ? scan_run + 1 : 0;
    if (shift) begin
      shifts_seen++;
      if (!scan_en) report("shift pulse without scan enable");
      if (run_before < settle_cycles()) begin
        report($sformatf("shift after %0d cycles of scan enable, settle is %0d", run_before, settle));
      end
      if (settle == 0) settle_zero_shifts++;
      if (capture_req) report("shift pulse with the capture request up");
      if (shift_queue.size() == 0 || shift_queue[0].due != cycle) begin
        report("shift pulse with no shift word taken in the cycle before");
      end else begin
        if (scan_in !== shift_queue[0].inputs) report("chain inputs at a shift differ from the ring's phase shifter");
        if (scan_out !== shift_queue[0].tails) report("chain tails at a shift differ from the chains the model expects");
        void'(shift_queue.pop_front());
      end
    end else if (shift_queue.size() != 0 && shift_queue[0].due <= cycle) begin
      report($sformatf("no shift pulse in the cycle after the shift word taken in cycle %0d",
                       shift_queue[0].due - 1));
      void'(shift_queue.pop_front());
    end
    if (quiet && cycle >= quiet_from && (scan_en || shift || capture_req)) begin
      report("scan enable, shift or capture request outside a test or in the error state");
    end
    if (scan_active !== scan_en && cycle != lost_edge + 1) begin
      report("scan active differs from scan enable outside the cycle after scan allow was lost");
    end
    if (rise_due == cycle && !scan_en) report("scan enable not up in the cycle after the first word of a test");
    if (done_check == cycle && (!scan_en || capture_req)) begin
      report("scan enable not up or capture request not down in the cycle after capture done");
    end

    // capture request
    if (capture_pending) begin
      if (cycle > last_shift && scan_en) report("scan enable high after the last shift of a pattern");
      if (cycle == last_shift + longint'(settle) + 1 && !capture_req) begin
        report($sformatf("capture request not up %0d cycles after the last shift", settle + 1));
      end
      if (cycle < last_shift + longint'(settle) + 1 && capture_req) report("capture request up before the fall settle ended");
    end else if (capture_req) begin
      report("capture request with no pattern waiting for its capture");
    end

    // credit: mask and init words never wait, nor any word in the error state
    if (word_valid && !word_ready && owed < QueueEntries) begin
      if (in_error && cycle > error_edge) begin
        report($sformatf("word refused in the error state with %0d responses owed", owed));
      end else if (!word.last && !in_error && scan_free(word)) begin
        report($sformatf("mask or init word refused with %0d responses owed", owed));
      end else if (full_rate && !word.last && !in_error && shift_index(word) > 0) begin
        report($sformatf("shift word %0d of a pattern waited at full rate", shift_index(word)));
      end
    end
    if (word_valid && owed == QueueEntries) full_waits++;

    // the tile captures on this edge, and a shift word taken now shifts on the
    // next. A capture answer left over from a reset is dropped under a shift.
    if (capture_done && !(scan_en && shift)) begin
      pulse_chains(model_chain);
      pulse_chains(model_chain);
    end
    if (word_taken) model_take(word, cycle);

    // scan allow low while scan enable is wanted ends the test on this edge
    if (lost_now) begin
      in_error = 1'b1;
      error_edge = cycle;
      lost_edge = cycle;
      if (!quiet) quiet_from = cycle + 1;
      quiet = 1'b1;
      drops_lost++;
    end else if (!scan_allow) begin
      drops_harmless++;
    end
    if (expect_queue.size() > QueueEntries) begin
      report($sformatf("%0d response words owed, the queue holds %0d", expect_queue.size(), QueueEntries));
    end
    if (expect_queue.size() > max_owed) max_owed = expect_queue.size();

    tile_step();

    // node stand-in: words
    next_offer = word_valid && !word_ready;
    next_word = word;
    if (!next_offer) begin
      if (word_queue.size() == 0 && segments_left != 0) begin
        if (last_was_marker && !settle_pending) settle_pending = rng.percent(settle_change_percent);
        if (!settle_pending) begin
          add_segment();
        end else if (expect_queue.size() == 0 && !capture_pending) begin
          settle <= SettleW'(rng.range(0, settle_max));
          settle_pending = 1'b0;
        end
      end
      if (word_queue.size() != 0 && rng.percent(valid_percent) && !settle_pending) begin
        next_word = word_queue.pop_front();
        next_offer = 1'b1;
      end else begin
        next_word = $bits(core_word_t)'(rng.next());
      end
      word <= next_word;
      word_offer <= next_offer;
    end

    // tile controller stand-in: scan allow drops, in the middle of a
    // pattern's shift words or inside a capture window before the answer
    drop_lossy = !quiet && !in_error && !capture_pending && !fresh
        && position > pattern_masks + InitWords && !(next_offer && (next_word.last || next_word.restart))
        && rng.percent(drop_shift_percent);
    scan_allow <= !(drop_lossy || (capture_pending && occ_busy && occ_due > cycle + 1
                                   && rng.percent(drop_capture_percent)));

    // node stand-in: responses
    if (stall_left != 0) begin
      stall_left--;
      resp_ready <= 1'b0;
    end else if (rng.percent(stall_percent)) begin
      stall_left = rng.range(1, stall_max);
      resp_ready <= 1'b0;
    end else begin
      resp_ready <= rng.percent(ready_percent);
    end
    fail_clear <= rng.percent(clear_percent);
  endfunction

  function automatic bit drained();
    return segments_left == 0 && word_queue.size() == 0 && !(word_valid && !word_ready)
        && expect_queue.size() == 0 && shift_queue.size() == 0 && !capture_pending && !occ_busy;
  endfunction

  always @(posedge clk) begin
    if (running && !finished) begin
      if (rst_n) edge_step();
      else reset_step();
      cycle++;
      if (errors != 0) begin
        finished <= 1'b1;
      end else if (drained()) begin
        if (tail_left == 0) begin
          finished <= 1'b1;
        end else begin
          tail_left--;
        end
      end
    end
  end

  // the reset asserts between edges and is released on an edge
  task automatic bus_resets();
    int unsigned length;
    int unsigned sync_edge;

    if (reset_gap_max == 0) return;
    forever begin
      repeat (reset_rng.range(reset_gap_min, reset_gap_max)) @(posedge clk);
      case (reset_rng.below(3))
        1: for (int n = 0; n < 4000 && !capture_req; n++) @(posedge clk);
        2: for (int n = 0; n < 4000 && expect_queue.size() < QueueEntries - 2; n++) @(posedge clk);
        default: ;
      endcase
      if (segments_left == 0) return;
      length = reset_rng.range(reset_edges_min, reset_edges_max);
      sync_edge = reset_rng.range(1, length);
      if (reset_rng.percent(50)) begin
        #(HalfPeriod / 2);
        rst_n = 1'b0;
      end else begin
        rst_n <= 1'b0;
      end
      for (int unsigned n = 1; n <= length; n++) begin
        @(posedge clk);
        if (n == sync_edge) rst_sync_n <= 1'b0;
      end
      rst_n <= 1'b1;
      if (sync_edge == length) @(posedge clk);
      rst_sync_n <= 1'b1;
    end
  endtask

  function automatic void judge();
    if (errors == 0 && responses_compared < min_responses) begin
      report($sformatf("only %0d responses compared, %0d wanted", responses_compared, min_responses));
    end
    if (errors == 0 && captures_done < min_captures) begin
      report($sformatf("only %0d captures, %0d wanted", captures_done, min_captures));
    end
    if (errors == 0 && capture_errors < min_errors) begin
      report($sformatf("only %0d capture errors, %0d wanted", capture_errors, min_errors));
    end
    if (errors == 0 && full_waits < min_full_waits) begin
      report($sformatf("a word waited at %0d owed responses in %0d cycles, %0d wanted", QueueEntries,
                       full_waits, min_full_waits));
    end
    if (errors == 0 && (drops_lost < min_drops_lost || drops_harmless < min_drops_harmless)) begin
      report($sformatf("scan allow lost %0d times in a shift and %0d times in a capture window, %0d and %0d wanted",
                       drops_lost, drops_harmless, min_drops_lost, min_drops_harmless));
    end
    if (errors == 0 && resets < min_resets) begin
      report($sformatf("only %0d bus resets, %0d wanted", resets, min_resets));
    end
    if (errors == 0 && full_rate && longint'(max_owed) > RespLatency) begin
      report($sformatf("%0d responses owed at full rate, at most %0d expected", max_owed, RespLatency));
    end
  endfunction

  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "random";
    if (!$value$plusargs("seed=%d", seed)) seed = longint'($urandom());
    if (!$value$plusargs("cycles=%d", max_cycles)) max_cycles = 400000;
    rng = new(seed);
    reset_rng = new(~seed);
    trace = $test$plusargs("trace");
    errors = 0;
    cycle = 0;
    if (!configure(test_name)) begin
      $display("TEST %s FAIL no such test", test_name);
      $error("no such test");
      $finish;
    end

    // chains and capture keys of the stand-in tile, known to the model
    for (int i = 0; i < NumChains; i++) begin
      tile_chain[i] = chain_t'(rng.next());
      model_chain[i] = tile_chain[i];
      capture_key[i] = chain_t'(rng.next());
    end
    ring = '0;
    staging_mask = '1;
    staging_known = '1;
    active_mask = '1;
    active_known = '1;
    position = 0;
    fresh = 1'b1;
    in_error = 1'b0;
    error_edge = -1;
    capture_pending = 1'b0;
    last_shift = -1;
    quiet = 1'b1;
    quiet_from = 0;
    rise_due = -1;
    done_check = -1;
    fail_expected = 1'b0;
    fail_unknown = 1'b0;
    hold_pending = 1'b0;
    scan_run = 0;
    segments_left = segments;
    last_was_marker = 1'b1;
    last_mode = ModeStream;
    last_reload = 1'b1;
    settle_pending = 1'b0;
    stall_left = 0;
    occ_busy = 1'b0;
    in_reset = 1'b0;
    occ_stray = 1'b0;
    drop_lossy = 1'b0;
    lost_now = 1'b0;
    lost_edge = -2;
    pattern_masks = 0;
    request_before = 1'b0;
    answer_before = 1'b0;
    tail_left = TailCycles;

    rst_n = 1'b0;
    rst_sync_n = 1'b0;
    scan_allow = 1'b1;
    word = '0;
    word_offer = 1'b0;
    resp_ready = 1'b0;
    capture_done = 1'b0;
    capture_err = 1'b0;
    fail_clear = 1'b0;
    settle = SettleW'(rng.range(0, settle_max));
    repeat (ResetCycles) @(posedge clk);
    rst_n <= 1'b1;
    rst_sync_n <= 1'b1;
    @(posedge clk);
    running <= 1'b1;

    fork
      bus_resets();
    join_none
    while (!finished && cycle < max_cycles) @(posedge clk);
    if (!finished) begin
      $display("TEST %s FAIL watchdog: not finished after %0d cycles", test_name, max_cycles);
      $error("watchdog");
      $finish;
    end
    judge();
    $display("seq: seed %0d, %0d words taken, %0d responses compared, %0d markers, %0d shifts, %0d captures",
             seed, words_taken, responses_compared, markers_taken, shifts_seen, captures_done);
    $display("seq: %0d capture errors, %0d zero words in error, %0d cycles a word waited at full credit",
             capture_errors, error_words, full_waits);
    $display("seq: %0d bus resets, %0d with responses owed, %0d with a capture waiting", resets, resets_owed,
             resets_capture);
    $display("seq: scan allow lost %0d times in a shift and %0d times in a capture window", drops_lost,
             drops_harmless);
    $display("seq: most responses owed %0d, %0d fail sets, %0d shifts at settle 0, %0d words with unknown mask bits",
             max_owed, fail_sets, settle_zero_shifts, unknown_words);
    if (errors != 0) begin
      $display("TEST %s FAIL %s", test_name, first_error);
      $error("test failed");
    end else begin
      $display("TEST %s PASS (%0d cycles)", test_name, cycle);
    end
    $finish;
  end

endmodule

package node_tb_pkg;

  import cpn_pkg::*;

  localparam int unsigned NumNodes = MaxCores;
  localparam int unsigned StreamEpochs = 8;

  // bit positions in stream_evt_t
  localparam int unsigned EventHeader = 0;
  localparam int unsigned EventCrc = 1;
  localparam int unsigned EventConfigReject = 2;
  localparam int unsigned EventConfigEpoch = 3;
  localparam int unsigned EventStale = 4;
  localparam int unsigned EventMismatch = 5;
  localparam int unsigned EventDisagree = 6;
  localparam int unsigned EventLayoutLost = 7;
  localparam int unsigned EventBits = 8;

  function automatic int unsigned pattern_words(mode_e mode, bit mask_reload);
    return (mask_reload ? mask_words(mode) : 0) + InitWords + ShiftWords;
  endfunction

  function automatic int unsigned max_field(mode_e mode);
    return (mode == ModeCompare) ? MaxCompareField : MaxStreamField;
  endfunction

  // the shared generator with a bus word draw
  class prng extends cpn_prng_pkg::prng;
    function new(longint unsigned seed);
      super.new(seed);
    endfunction

    function logic [WordW-1:0] word();
      longint unsigned z;
      z = next();
      return z[WordW-1:0];
    endfunction
  endclass

  // sequencer stand-in response, a function of the word and its index only
  function automatic logic [ShiftWordW-1:0] response_word(longint unsigned seed, int unsigned index,
                                                          logic [ShiftWordW-1:0] data);
    longint unsigned z;
    z = seed ^ (longint'(index) << 24) ^ longint'(data) ^ 64'hD1B5_4A32_D192_ED03;
    z = (z ^ (z >> 30)) * 64'hBF58_476D_1CE4_E5B9;
    z = (z ^ (z >> 27)) * 64'h94D0_49BB_1331_11EB;
    z = z ^ (z >> 31);
    return z[ShiftWordW-1:0];
  endfunction

  // a set that is not valid reads zero, and the field of a set with mode off is free
  function automatic bit layout_eq(layout_t seen, layout_t want);
    if (!want.valid) return seen == '0;
    if (!seen.valid) return 1'b0;
    if (seen.retired != want.retired) return 1'b0;
    if (seen.epoch != want.epoch || seen.frame_len_m1 != want.frame_len_m1) return 1'b0;
    if (seen.mode != want.mode) return 1'b0;
    if (want.mode == ModeOff) return 1'b1;
    return seen.mask_reload == want.mask_reload && seen.offset == want.offset &&
           seen.width == want.width;
  endfunction

  function automatic string layout_str(layout_t set);
    if (!set.valid) return $sformatf("invalid(%0h)", set);
    return $sformatf("%sepoch %0d len %0d mode %0d reload %0d offset %0d width %0d", set.retired ? "retired " : "",
                     set.epoch, set.frame_len_m1 + 1, set.mode, set.mask_reload, set.offset, set.width);
  endfunction

  function automatic string beat_str(beat_t beat);
    return $sformatf("kind %0d sof %0d eof %0d eop %0d crc_ok %0d cfg_ok %0d resync %0d width %0d launched %0d verdict %0d data %08h",
                     beat.tag.kind, beat.tag.sof, beat.tag.eof, beat.tag.eop, beat.tag.crc_ok,
                     beat.tag.cfg_ok, beat.tag.resync, beat.tag.width, beat.tag.launched, beat.tag.verdict, beat.data);
  endfunction

  function automatic string word_str(core_word_t word);
    return $sformatf("last %0d restart %0d mode %0d reload %0d data %06h", word.last, word.restart,
                     word.mode, word.mask_reload, word.data);
  endfunction

  // active and pending sets as a node keeps them, from the beat order alone
  class epoch_sets;
    int unsigned node_id;
    layout_t active;
    layout_t pending;
    layout_t staged;
    int unsigned config_beats;

    function new(int unsigned node_id);
      this.node_id = node_id;
      reset();
    endfunction

    function void reset();
      active = '0;
      pending = '0;
      staged = '0;
      config_beats = 0;
    endfunction

    function void config_header(logic [WordW-1:0] data);
      cfg_hdr_t header;
      header = data;
      staged = '0;
      staged.epoch = header.epoch;
      staged.mode = ModeOff;
      config_beats = 0;
    endfunction

    function void config_word(logic [WordW-1:0] data);
      cfg_record_t record;
      record = data;
      if (config_beats == 0) begin
        staged.frame_len_m1 = data[FrameLenW-1:0];
      end else if (record.node == NodeIdW'(node_id)) begin
        staged.mode = record.mode;
        staged.mask_reload = record.mask_reload;
        staged.offset = record.offset;
        staged.width = record.width;
      end
      config_beats++;
    endfunction

    // Returns 1 for an accepted packet with the active epoch, retired or not. A packet that
    // is not committed is a loss of the source named by its launched flag.
    function bit config_end(bit accepted, bit launched, output bit changed);
      changed = 1'b0;
      if (!accepted) begin
        changed = lost(launched);
        return 1'b0;
      end
      if (active.valid && staged.epoch == active.epoch) begin
        changed = lost(launched);
        return 1'b1;
      end
      pending = staged;
      pending.valid = 1'b1;
      return 1'b0;
    endfunction

    // drops the source's pending set and retires its active set, 1 when either changed
    function bit lost(bit source);
      bit changed;
      changed = 1'b0;
      if (pending.valid && pending.epoch[EpochW-1] == source) begin
        pending = '0;
        changed = 1'b1;
      end
      if (active.valid && !active.retired && active.epoch[EpochW-1] == source) begin
        active.retired = 1'b1;
        changed = 1'b1;
      end
      return changed;
    endfunction

    function verdict_e verdict(logic [WordW-1:0] data, output bit mismatch);
      data_hdr_t header;
      header = data;
      mismatch = 1'b0;
      if (pending.valid && header.epoch == pending.epoch) begin
        if (header.frame_len_m1 == pending.frame_len_m1) return VerdictApply;
        mismatch = 1'b1;
        return VerdictStale;
      end
      if (active.valid && !active.retired && header.epoch == active.epoch) begin
        if (header.frame_len_m1 == active.frame_len_m1) return VerdictActive;
        mismatch = 1'b1;
        return VerdictStale;
      end
      return VerdictStale;
    endfunction

    function void apply();
      active = pending;
      pending = '0;
    endfunction
  endclass

  class expected_beat;
    int unsigned seq;
    beat_t beat;
    bit joining;
    bit insert;
    int unsigned lo;
    int unsigned hi;
    int unsigned first_bit;
    int unsigned base_index;
    int unsigned word_bits;
  endclass

  class expected_word;
    core_word_t word;
    int unsigned index;
  endclass

  class expected_set;
    layout_t value;
    bit has_transient;
    layout_t transient;
  endclass

  class expected_event;
    int unsigned seq;
    int unsigned bit_index;
    longint deadline;
  endclass

  // reference model of one node, fed with the beats in the order the node takes them
  class node_model;
    int unsigned node_id;
    longint unsigned response_seed;
    epoch_sets sets;
    bit refused;
    bit restart_due;
    bit processing;
    bit in_config;
    int unsigned frame_word;
    int unsigned frame_base;
    int unsigned word_count;
    int unsigned pattern_position;
    logic [ShiftWordW-1:0] assembling;
    logic [ShiftWordW-1:0] shift_data[int unsigned];
    int unsigned seq;

    expected_beat beats[$];
    expected_word words[$];
    expected_set active_changes[$];
    expected_set pending_changes[$];
    expected_event events[$];
    layout_t queued_active;
    layout_t queued_pending;
    int unsigned covers[string];

    function new(int unsigned node_id, longint unsigned response_seed);
      this.node_id = node_id;
      this.response_seed = response_seed;
      sets = new(node_id);
      reset();
    endfunction

    function void reset();
      sets.reset();
      refused = 1'b0;
      restart_due = 1'b0;
      processing = 1'b0;
      in_config = 1'b0;
      frame_word = 0;
      frame_base = 0;
      word_count = 0;
      pattern_position = 0;
      assembling = '0;
      shift_data.delete();
      seq = 0;
      beats.delete();
      words.delete();
      active_changes.delete();
      pending_changes.delete();
      events.delete();
      queued_active = '0;
      queued_pending = '0;
    endfunction

    function void count(string name);
      if (covers.exists(name)) covers[name]++;
      else covers[name] = 1;
    endfunction

    function layout_t visible_active();
      layout_t set;
      set = sets.active;
      if (refused) set.mode = ModeOff;
      return set;
    endfunction

    function bit core_on();
      return sets.active.valid && sets.active.mode != ModeOff && !refused;
    endfunction

    function bit pending_names_core();
      return sets.pending.valid && sets.pending.mode != ModeOff;
    endfunction

    function bit is_join(beat_t beat);
      bit mismatch;
      data_hdr_t header;
      header = beat.data;
      if (beat.tag.kind != BeatHeader || header.ptype != PktData) return 1'b0;
      if (sets.verdict(beat.data, mismatch) != VerdictApply) return 1'b0;
      return sets.pending.mode != ModeOff && !core_on();
    endfunction

    function void push_event(int unsigned bit_index);
      expected_event item;
      item = new;
      item.seq = seq;
      item.bit_index = bit_index;
      item.deadline = -1;
      events.push_back(item);
    endfunction

    function void queue_sets(bit refusal);
      expected_set item;
      layout_t set;
      set = visible_active();
      if (!layout_eq(set, queued_active)) begin
        item = new;
        item.value = set;
        item.has_transient = refusal;
        item.transient = sets.active;
        active_changes.push_back(item);
        queued_active = set;
      end
      if (!layout_eq(sets.pending, queued_pending)) begin
        item = new;
        item.value = sets.pending;
        item.has_transient = 1'b0;
        pending_changes.push_back(item);
        queued_pending = sets.pending;
      end
    endfunction

    function void push_word(logic [ShiftWordW-1:0] data);
      expected_word item;
      item = new;
      item.index = word_count;
      item.word = '0;
      item.word.data = data;
      item.word.mode = sets.active.mode;
      item.word.mask_reload = sets.active.mask_reload;
      item.word.restart = restart_due;
      if (restart_due) pattern_position = 0;
      restart_due = 1'b0;
      shift_data[word_count] = data;
      word_count++;
      pattern_position++;
      words.push_back(item);
    endfunction

    function void push_marker(mode_e mode, bit mask_reload);
      expected_word item;
      int unsigned length;
      item = new;
      item.index = word_count;
      item.word = '0;
      item.word.last = 1'b1;
      words.push_back(item);
      length = pattern_words(mode, mask_reload);
      count("end marker");
      if (restart_due) count("end marker before any word");
      else if (pattern_position % length == 0) count("end marker at pattern boundary");
      else count("end marker mid-pattern");
    endfunction

    function void data_header(beat_t beat, bit refuse, expected_beat item);
      bit mismatch;
      bit old_on;
      bit joining;
      mode_e old_mode;
      bit old_reload;
      verdict_e verdict;
      data_hdr_t header;
      header = beat.data;
      joining = is_join(beat);
      verdict = sets.verdict(beat.data, mismatch);
      if (node_id == 0) item.beat.tag.verdict = verdict;
      if (verdict == VerdictStale) begin
        push_event(EventStale);
        count("stale packet");
      end
      if (mismatch) begin
        push_event(EventMismatch);
        count("layout mismatch");
      end
      if (node_id != 0 && beat.tag.verdict != verdict) begin
        push_event(EventDisagree);
        count("disagreement");
      end
      if (header.frame_count == 0) count("zero-frame packet");
      if (verdict == VerdictApply) begin
        old_on = core_on();
        old_mode = sets.active.mode;
        old_reload = sets.active.mask_reload;
        sets.apply();
        if (joining) begin
          refused = refuse;
          restart_due = !refuse;
          item.joining = 1'b1;
          count(refuse ? "join refused" : "join granted");
        end else begin
          refused = 1'b0;
          if (old_on && sets.active.mode != ModeOff) begin
            if (sets.active.mode != old_mode || sets.active.mask_reload != old_reload) begin
              restart_due = 1'b1;
              count("mode or reload change");
            end else begin
              count("stay active");
            end
          end
        end
        if (old_on && sets.active.mode == ModeOff) push_marker(old_mode, old_reload);
        if (header.frame_count == 0) count("zero-frame apply");
        queue_sets(joining && refuse);
      end
      processing = verdict != VerdictStale && core_on();
      if (processing) count("processed packet");
    endfunction

    function void payload(beat_t beat, expected_beat item);
      int unsigned field_start;
      int unsigned field_end;
      int unsigned word_start;
      int unsigned first;
      int unsigned last;
      int unsigned bits;
      int unsigned field_bit;
      if (beat.tag.sof) begin
        frame_word = 0;
        frame_base = word_count;
      end
      if (processing) begin
        bits = shift_word_bits(sets.active.mode);
        field_start = int'(sets.active.offset);
        field_end = int'(sets.active.offset) + int'(sets.active.width);
        word_start = WordW * frame_word;
        first = (field_start > word_start) ? field_start : word_start;
        last = (field_end < word_start + WordW) ? field_end : word_start + WordW;
        if (first < last) begin
          item.insert = 1'b1;
          item.lo = first - word_start;
          item.hi = last - 1 - word_start;
          item.first_bit = first - field_start;
          item.base_index = frame_base;
          item.word_bits = bits;
          for (int unsigned p = first; p < last; p++) begin
            field_bit = p - field_start;
            assembling[field_bit%bits] = beat.data[p-word_start];
            if (field_bit % bits == bits - 1) begin
              if (frame_base + field_bit / bits != word_count) $fatal(1, "model: shift word order");
              push_word(assembling & ((ShiftWordW'(1) << bits) - 1));
              assembling = '0;
            end
          end
          if (first != field_start && last != field_end) count("field word inside");
          if ((first - field_start) % bits != 0) count("shift word straddles two words");
        end
        if (beat.tag.eof && field_end > word_start + WordW) $fatal(1, "model: field past the frame");
      end
      frame_word++;
    endfunction

    // takes one beat as the node accepts it and queues what the node must do with it
    function void lost_event(bit changed, bit launched);
      if (!changed) return;
      push_event(EventLayoutLost);
      count(launched ? "launched layout lost" : "stream layout lost");
      if (sets.active.retired) count("retired set");
    endfunction

    function void accept(beat_t beat, bit refuse);
      expected_beat item;
      cfg_hdr_t header;
      bit changed;
      header = beat.data;
      item = new;
      item.seq = seq;
      item.beat = beat;
      case (beat.tag.kind)
        BeatHeader: begin
          processing = 1'b0;
          in_config = header.ptype == PktConfig;
          if (header.ptype == PktConfig) sets.config_header(beat.data);
          else if (header.ptype == PktData) data_header(beat, refuse, item);
        end
        BeatConfig: begin
          if (in_config) sets.config_word(beat.data);
        end
        BeatCrc: begin
          if (in_config) begin
            in_config = 1'b0;
            if (sets.config_end(beat.tag.cfg_ok, beat.tag.launched, changed)) begin
              push_event(EventConfigEpoch);
              count("configuration with the active epoch");
            end
            if (!beat.tag.cfg_ok) count("rejected configuration");
            lost_event(changed, beat.tag.launched);
            queue_sets(1'b0);
          end
        end
        BeatSync: begin
          if (beat.tag.resync) begin
            count("resync");
            lost_event(sets.lost(1'b0), 1'b0);
            queue_sets(1'b0);
          end
        end
        BeatPayload: payload(beat, item);
        default: ;
      endcase
      beats.push_back(item);
      seq++;
    endfunction

    function logic [ShiftWordW-1:0] response(int unsigned index);
      logic [ShiftWordW-1:0] data;
      data = response_word(response_seed, index, shift_data[index]);
      return data;
    endfunction

    // expected out beat, or 0 when a shift word it needs is not complete yet
    function bit out_beat(expected_beat item, output beat_t beat);
      int unsigned field_bit;
      int unsigned index;
      logic [ShiftWordW-1:0] answer;
      beat = item.beat;
      if (!item.insert) return 1'b1;
      for (int unsigned b = item.lo; b <= item.hi; b++) begin
        field_bit = item.first_bit + b - item.lo;
        index = item.base_index + field_bit / item.word_bits;
        if (!shift_data.exists(index)) return 1'b0;
        answer = response(index);
        beat.data[b] = answer[field_bit%item.word_bits];
      end
      return 1'b1;
    endfunction
  endclass

  // legal beat streams as the ingress forwards them
  class stream_gen;
    int unsigned node_id;
    prng rng;
    epoch_sets track;
    beat_t beats[$];
    int unsigned generated;
    width_e width;
    bit launched;
    int unsigned crc_error_percent;
    cfg_record_t layout[$];

    function new(int unsigned node_id, longint unsigned seed);
      this.node_id = node_id;
      rng = new(seed);
      track = new(0);
      width = Width32;
      launched = 1'b0;
      crc_error_percent = 0;
      reset();
    endfunction

    function void reset();
      beats.delete();
      track.reset();
      generated = 0;
    endfunction

    function beat_t make(beat_kind_e kind, logic [WordW-1:0] data);
      beat_t beat;
      beat = '0;
      beat.tag.kind = kind;
      beat.tag.width = width;
      beat.tag.launched = launched;
      beat.tag.verdict = VerdictNone;
      beat.data = data;
      return beat;
    endfunction

    function void push(beat_t beat);
      beats.push_back(beat);
      generated++;
    endfunction

    function void random_width();
      case (rng.below(3))
        0: width = Width8;
        1: width = Width16;
        default: width = Width32;
      endcase
    endfunction

    // a SYNC beat, with resync when it ends a search after lost packets
    function void sync(bit resync = 1'b0);
      beat_t beat;
      beat = make(BeatSync, SyncWord);
      beat.tag.eop = 1'b1;
      beat.tag.resync = resync && !launched;
      push(beat);
      if (beat.tag.resync) void'(track.lost(1'b0));
    endfunction

    function logic [EpochW-1:0] stream_epoch();
      return EpochW'(rng.below(StreamEpochs));
    endfunction

    // an epoch that selects neither set
    function logic [EpochW-1:0] unused_epoch();
      logic [EpochW-1:0] epoch;
      do begin
        epoch = EpochW'(rng.below(1 << EpochW));
      end while ((track.active.valid && epoch == track.active.epoch) ||
                 (track.pending.valid && epoch == track.pending.epoch));
      return epoch;
    endfunction

    // a stream epoch that differs from the active one
    function logic [EpochW-1:0] fresh_epoch();
      logic [EpochW-1:0] epoch;
      do begin
        epoch = stream_epoch();
      end while ((track.active.valid && epoch == track.active.epoch) ||
                 (track.pending.valid && epoch == track.pending.epoch));
      return epoch;
    endfunction

    function void config_packet(logic [EpochW-1:0] epoch, int unsigned frame_words, bit accept = 1'b1,
                                bit bad_crc = 1'b0);
      cfg_hdr_t header;
      cfg_global_t global_word;
      logic [WordW-1:0] crc;
      beat_t beat;
      bit accepted;
      bit lost;
      header = '0;
      header.ptype = PktConfig;
      header.epoch = epoch;
      header.record_count = RecordCountW'(layout.size());
      header.check = header_check(header[WordW-1:CheckW]);
      global_word = '0;
      global_word.frame_len_m1 = FrameLenW'(frame_words - 1);
      crc = CrcInit;
      crc = crc32_word(crc, header);
      crc = crc32_word(crc, global_word);
      foreach (layout[i]) crc = crc32_word(crc, layout[i]);
      crc = crc ^ CrcXorOut;
      track.config_header(header);
      push(make(BeatHeader, header));
      track.config_word(global_word);
      push(make(BeatConfig, global_word));
      foreach (layout[i]) begin
        track.config_word(layout[i]);
        push(make(BeatConfig, layout[i]));
      end
      accepted = accept && !bad_crc;
      beat = make(BeatCrc, bad_crc ? ~crc : crc);
      beat.tag.eop = 1'b1;
      beat.tag.crc_ok = !bad_crc;
      beat.tag.cfg_ok = accepted;
      push(beat);
      void'(track.config_end(accepted, launched, lost));
    endfunction

    // a fault of -1 tags the header as node 0 would, any other value is written as the verdict
    function void data_packet(logic [EpochW-1:0] epoch, int unsigned frame_words, int unsigned frames,
                              int fault = -1);
      data_hdr_t header;
      beat_t beat;
      logic [WordW-1:0] crc;
      bit mismatch;
      verdict_e verdict;
      header = '0;
      header.ptype = PktData;
      header.epoch = epoch;
      header.frame_len_m1 = FrameLenW'(frame_words - 1);
      header.frame_count = FrameCountW'(frames);
      header.check = header_check(header[WordW-1:CheckW]);
      verdict = track.verdict(header, mismatch);
      if (verdict == VerdictApply) track.apply();
      beat = make(BeatHeader, header);
      beat.tag.eop = frames == 0;
      if (fault >= 0) beat.tag.verdict = verdict_e'(fault);
      else if (node_id != 0) beat.tag.verdict = verdict;
      push(beat);
      for (int unsigned f = 0; f < frames; f++) begin
        crc = CrcInit;
        for (int unsigned w = 0; w < frame_words; w++) begin
          beat = make(BeatPayload, rng.word());
          beat.tag.sof = w == 0;
          beat.tag.eof = w == frame_words - 1;
          crc = crc32_word(crc, beat.data);
          push(beat);
        end
        crc = crc ^ CrcXorOut;
        beat = make(BeatCrc, crc);
        beat.tag.eop = f == frames - 1;
        beat.tag.crc_ok = 1'b1;
        if (rng.percent(crc_error_percent)) begin
          beat.tag.crc_ok = 1'b0;
          beat.data = ~crc;
        end
        push(beat);
      end
    endfunction

    // a wrong verdict for the fault test, never the one the node computes
    function int wrong_verdict(logic [EpochW-1:0] epoch, int unsigned frame_words);
      data_hdr_t header;
      bit mismatch;
      verdict_e verdict;
      int value;
      header = '0;
      header.ptype = PktData;
      header.epoch = epoch;
      header.frame_len_m1 = FrameLenW'(frame_words - 1);
      verdict = track.verdict(header, mismatch);
      do begin
        value = int'(rng.below(4));
      end while (value == int'(verdict));
      return value;
    endfunction

    function cfg_record_t record(int unsigned node, mode_e mode, bit mask_reload, int unsigned offset,
                                 int unsigned width);
      cfg_record_t item;
      item = '0;
      item.node = NodeIdW'(node);
      item.mode = mode;
      item.mask_reload = mask_reload;
      item.offset = BitOffsetW'(offset);
      item.width = FieldWidthW'(width);
      return item;
    endfunction

    function mode_e random_mode();
      return rng.percent(50) ? ModeStream : ModeCompare;
    endfunction

    function int unsigned random_width_bits(mode_e mode, int unsigned room);
      int unsigned bits;
      int unsigned most;
      bits = shift_word_bits(mode);
      most = max_field(mode);
      if (room < most) most = room;
      most = most / bits;
      if (most == 0) return 0;
      if (rng.percent(25)) return most * bits;
      return bits * rng.range(1, most);
    endfunction

    // fields of other nodes in [start, stop), in node order, for nodes first to last - 1
    function void fill_others(int unsigned first, int unsigned last, int unsigned start, int unsigned stop,
                              int unsigned density);
      int unsigned position;
      int unsigned bits;
      mode_e mode;
      position = start;
      for (int unsigned node = first; node < last; node++) begin
        if (!rng.percent(density)) continue;
        mode = random_mode();
        if (position >= stop) break;
        position += rng.percent(50) ? 0 : rng.below(40);
        if (position >= stop) break;
        bits = random_width_bits(mode, stop - position);
        if (bits == 0) continue;
        layout.push_back(record(node, mode, rng.percent(50), position, bits));
        position += bits;
      end
    endfunction

    // the node's own field as given (width 0 for none), and random fields of other nodes around it
    function void build_layout(int unsigned frame_words, mode_e mode, bit mask_reload, int unsigned offset,
                               int unsigned width, int unsigned density = 40);
      int unsigned frame_bits;
      int unsigned split;
      frame_bits = WordW * frame_words;
      layout.delete();
      if (width == 0 || mode == ModeOff) begin
        split = rng.below(frame_bits + 1);
        fill_others(0, node_id, 0, split, density);
        fill_others(node_id + 1, NumNodes, split, frame_bits, density);
      end else begin
        fill_others(0, node_id, 0, offset, density);
        layout.push_back(record(node_id, mode, mask_reload, offset, width));
        fill_others(node_id + 1, NumNodes, offset + width, frame_bits, density);
      end
      if (!layout_legal(frame_words)) $fatal(1, "generator: illegal layout built");
    endfunction

    // a random own field that fits the frame
    function void random_layout(int unsigned frame_words, int unsigned own_percent = 75, int unsigned density = 40);
      mode_e mode;
      int unsigned bits;
      int unsigned frame_bits;
      frame_bits = WordW * frame_words;
      mode = random_mode();
      bits = random_width_bits(mode, frame_bits);
      if (!rng.percent(own_percent) || bits == 0) begin
        build_layout(frame_words, ModeOff, 1'b0, 0, 0, density);
      end else begin
        build_layout(frame_words, mode, rng.percent(50), rng.below(frame_bits - bits + 1), bits, density);
      end
    endfunction

    // the layout rules of the ingress, as an independent check of the builder
    function bit layout_legal(int unsigned frame_words);
      int unsigned end_bit;
      int unsigned bits;
      int unsigned offset;
      int unsigned width;
      end_bit = 0;
      if (layout.size() > NumNodes) return 1'b0;
      foreach (layout[i]) begin
        offset = int'(layout[i].offset);
        width = int'(layout[i].width);
        if (layout[i].mode != ModeStream && layout[i].mode != ModeCompare) return 1'b0;
        bits = shift_word_bits(layout[i].mode);
        if (width == 0 || width % bits != 0) return 1'b0;
        if (width > max_field(layout[i].mode)) return 1'b0;
        if (i > 0 && layout[i].node <= layout[i-1].node) return 1'b0;
        if (i > 0 && offset < end_bit) return 1'b0;
        end_bit = offset + width;
        if (end_bit > WordW * frame_words) return 1'b0;
        if (int'(layout[i].node) >= NumNodes) return 1'b0;
      end
      return 1'b1;
    endfunction

    // breaks one rule of a legal layout, for a packet the ingress rejects
    function void break_layout(int unsigned frame_words);
      int unsigned pick;
      cfg_record_t item;
      if (layout.size() == 0) begin
        layout.push_back(record(node_id, ModeStream, 1'b0, 0, 8));
      end
      pick = rng.below(layout.size());
      case (rng.below(5))
        0: layout[pick].mode = rng.percent(50) ? ModeOff : ModeRsvd;
        1: layout[pick].width = layout[pick].width + 1;
        2: layout[pick].width = FieldWidthW'(max_field(layout[pick].mode) + shift_word_bits(layout[pick].mode));
        3: layout[pick].offset = BitOffsetW'(WordW * frame_words);
        default: begin
          item = layout[pick];
          layout.push_back(item);
        end
      endcase
    endfunction
  endclass

endpackage

package cpn_model_pkg;

  timeunit 1ns;
  timeprecision 1ps;

  import cpn_ring_table_pkg::*;

  localparam int unsigned MaxCores = 24;
  localparam int unsigned NumChains = 256;
  localparam int unsigned ChainLength = 32;
  localparam int unsigned StateW = NumChains * ChainLength;
  localparam int unsigned NumOutputs = 8;
  localparam int unsigned MaxFrameWords = 512;

  localparam bit [31:0] SyncCode = 32'hF4C3_5A96;
  localparam bit [31:0] Crc32Poly = 32'h04C1_1DB7;
  localparam bit [7:0] Crc8Poly = 8'h07;
  localparam bit [2:0] TypeConfig = 3'd1;
  localparam bit [2:0] TypeData = 3'd2;

  // ERR register bits
  localparam int unsigned ErrHeader = 0;
  localparam int unsigned ErrCrc = 1;
  localparam int unsigned ErrCfgReject = 2;
  localparam int unsigned ErrCfgEpoch = 3;
  localparam int unsigned ErrStale = 4;
  localparam int unsigned ErrLayout = 5;
  localparam int unsigned ErrDisagree = 6;
  localparam int unsigned ErrCore = 7;
  localparam int unsigned ErrLbistDone = 8;
  localparam int unsigned ErrLbistRefused = 9;
  localparam int unsigned ErrLaunchRefused = 10;
  localparam int unsigned ErrLayoutLost = 11;
  localparam int unsigned ErrStrayAck = 12;
  localparam int unsigned ErrCaptureRefused = 13;
  localparam int unsigned ErrBits = 14;

  // CORE_STATUS fields
  localparam int unsigned StatusFailBit = 0;
  localparam int unsigned StatusRefusedBit = 1;
  localparam int unsigned StatusOccBit = 2;
  localparam int unsigned StatusRestoreBit = 3;
  localparam int unsigned StatusLbistRefusedBit = 4;
  localparam int unsigned StatusLbistDoneBit = 5;
  localparam int unsigned StatusLbistPassBit = 6;
  localparam int unsigned StatusLbistBusyBit = 7;
  localparam int unsigned StatusGrantedBit = 8;
  localparam int unsigned StatusOwnerLsb = 9;
  localparam int unsigned StatusWriteRefusedBit = 11;
  localparam int unsigned StatusStrayAckBit = 12;
  localparam int unsigned StatusCaptureRefusedBit = 13;
  localparam int unsigned StatusPhaseLsb = 14;
  localparam bit [31:0] StatusSticky = 32'h0000_383E;

  // tile timeouts: a count per wait and a shared prescaler, with the top's default parameters
  localparam int unsigned TimeoutDrain = 0;
  localparam int unsigned TimeoutIso = 1;
  localparam int unsigned TimeoutReset = 2;
  localparam int unsigned TimeoutOcc = 3;
  localparam int unsigned TimeoutSlots = 4;
  localparam bit [15:0] TimeoutDefaults[TimeoutSlots] = '{16'd4096, 16'd1024, 16'd1024, 16'd256};
  localparam bit [15:0] TimeoutMinCount = 16'd2;

  // tile controller phases in CORE_STATUS
  localparam int unsigned PhaseIdle = 0;
  localparam int unsigned PhaseTest = 1;
  localparam int unsigned PhaseRestore = 2;

  typedef bit [StateW-1:0] state_t;

  typedef enum bit [1:0] {
    ModeOff = 2'd0,
    ModeStream = 2'd1,
    ModeCompare = 2'd2
  } mode_e;

  typedef struct {
    mode_e       mode;
    bit          reload;
    int unsigned offset;
    int unsigned width;
  } field_t;

  typedef struct {
    bit          valid;
    bit          retired;
    bit [3:0]    epoch;
    int unsigned frame_words;
    field_t      field[MaxCores];
  } layout_t;

  typedef enum int {
    TileInit,
    TileCapture,
    TileReset,
    TileResync
  } tile_event_e;

  typedef struct {
    tile_event_e kind;
    longint      shifts;
    state_t      prior;
    state_t      after;
    realtime     at;
  } tile_record_t;

  typedef enum int {
    WordMask,
    WordInit,
    WordShift,
    WordEnd
  } word_kind_e;

  typedef struct {
    word_kind_e  kind;
    int unsigned index;
    bit [23:0]   bits;
    int unsigned size;
    mode_e       mode;
    longint      stream_bit;
  } core_word_t;

  typedef enum int {
    VerdictApply,
    VerdictActive,
    VerdictStale
  } verdict_e;

  typedef enum int {
    EntryLiteral,
    EntryPayload,
    EntryFrameCrc
  } entry_kind_e;

  typedef enum int {
    InHeader,
    InConfigGlobal,
    InConfigRecord,
    InConfigCrc,
    InPayload,
    InFrameCrc
  } ingress_state_e;

  typedef struct {
    int unsigned core;
    int unsigned word_bit;
    int unsigned count;
    longint      stream_bit;
  } segment_t;

  typedef struct {
    int unsigned pattern;
    int unsigned shift;
    bit [7:0]    compacted;
    bit [7:0]    mismatch;
  } diag_entry_t;

  localparam int unsigned DiagEntries = 4;
  localparam bit [63:0] MisrFeedback = 64'h1B;

  // error log shared by the model, the scoreboards and the tile models
  int unsigned error_count = 0;
  string first_error = "";

  // messages only, so a run goes on to its verdict line in every simulator
  function automatic void check_fail(string message);
    if (error_count == 0) first_error = message;
    error_count++;
    if (error_count <= 20) $display("ERROR: %0t: %s", $realtime, message);
  endfunction

  function automatic bit [7:0] header_check(bit [31:0] header);
    bit [7:0] crc;
    bit feedback;
    crc = '0;
    for (int i = 31; i >= 8; i--) begin
      feedback = crc[7] ^ header[i];
      crc = crc << 1;
      if (feedback) crc ^= Crc8Poly;
    end
    return crc;
  endfunction

  function automatic bit [31:0] crc32_step(bit [31:0] crc, bit [31:0] word);
    bit feedback;
    for (int i = 31; i >= 0; i--) begin
      feedback = crc[31] ^ word[i];
      crc = crc << 1;
      if (feedback) crc ^= Crc32Poly;
    end
    return crc;
  endfunction

  function automatic bit [31:0] crc32_words(bit [31:0] words[$]);
    bit [31:0] crc;
    crc = 32'hFFFF_FFFF;
    foreach (words[i]) crc = crc32_step(crc, words[i]);
    return ~crc;
  endfunction

  function automatic bit [47:0] ring_step(bit [47:0] ring, bit [7:0] channels);
    bit [47:0] next;
    next[0] = ring[47];
    for (int i = 1; i < RingW; i++) next[i] = ring[i-1] ^ (ring[47] & FeedbackMask[i]);
    for (int k = 0; k < NumInject; k++) begin
      if (channels[k]) next[InjectPos[k]] = ~next[InjectPos[k]];
    end
    return next;
  endfunction

  function automatic bit phase_bit(bit [47:0] ring, int unsigned chain);
    return ring[PhaseTap[chain][0]] ^ ring[PhaseTap[chain][1]] ^ ring[PhaseTap[chain][2]];
  endfunction

  function automatic int unsigned word_bits(mode_e mode);
    return (mode == ModeCompare) ? 24 : 8;
  endfunction

  function automatic int unsigned mask_words(mode_e mode, bit reload);
    if (!reload) return 0;
    return (mode == ModeCompare) ? 11 : 32;
  endfunction

  function automatic int unsigned pattern_words(mode_e mode, bit reload);
    return mask_words(mode, reload) + 6 + ChainLength;
  endfunction

  // chain contents after the 6 init and 32 shift words of one pattern, from a cleared ring
  function automatic state_t pattern_load(bit [23:0] init_words[6], bit [23:0] shift_words[32]);
    bit [47:0] ring;
    state_t chains;
    ring = '0;
    chains = '0;
    foreach (init_words[i]) ring = ring_step(ring, init_words[i][7:0]);
    foreach (shift_words[j]) begin
      ring = ring_step(ring, shift_words[j][7:0]);
      for (int i = 0; i < NumChains; i++) begin
        chains[i*ChainLength+:ChainLength] = {chains[i*ChainLength+:ChainLength-1],
                                              phase_bit(ring, i)};
      end
    end
    return chains;
  endfunction

  function automatic bit [63:0] misr_step(bit [63:0] signature, bit [NumOutputs-1:0] compacted);
    bit [63:0] next;
    next = {signature[62:0], 1'b0} ^ (signature[63] ? MisrFeedback : 64'h0);
    for (int k = 0; k < NumOutputs; k++) next[8*k] ^= compacted[k];
    return next;
  endfunction

  function automatic string state_diff(state_t expected, state_t seen);
    int unsigned count;
    int first;
    count = 0;
    first = -1;
    for (int i = 0; i < StateW; i++) begin
      if (expected[i] != seen[i]) begin
        if (first < 0) first = i;
        count++;
      end
    end
    if (first < 0) return "none";
    return $sformatf("%0d bits differ, first at chain %0d position %0d", count, first / 32,
                     first % 32);
  endfunction

  class core_model;
    int unsigned id;

    // tile side
    state_t chains;
    bit [47:0] ring;
    bit [NumChains-1:0] staging_mask;
    bit [NumChains-1:0] active_mask;
    tile_record_t records[$];
    longint shifts_done;
    bit expect_capture;
    bit lenient_capture;
    bit resync_pending;
    realtime reset_at;

    // knobs set by the test from the environment it builds
    bit capture_dead;
    bit blind;
    longint refuse_capture_at;

    // parse side
    core_word_t words[$];
    longint in_bits;
    mode_e mode;
    bit reload;
    int unsigned pattern_word;
    bit [23:0] partial;
    int unsigned partial_bits;

    // results
    bit out_bits[$];
    bit out_known[$];
    state_t loads[$];
    bit in_error;
    bit fail;
    bit refused;
    bit occ_timeout;
    bit restore_timeout;
    bit stray_ack;
    bit capture_refused;
    bit lbist_refused;
    bit lbist_done;
    bit lbist_pass;
    bit lbist_busy;
    bit write_refused;
    int unsigned phase;
    int unsigned shift_words;
    int unsigned captures_checked;
    int unsigned mismatch_words;
    int unsigned tests_started;

    // first-fail log
    int unsigned diag_pattern;
    int unsigned diag_count;
    diag_entry_t diag_log[$];
    int unsigned lbist_runs;

    function new(int unsigned id);
      this.id = id;
      chains = '0;
      ring = '0;
      staging_mask = '1;
      active_mask = '1;
      shifts_done = 0;
      expect_capture = 1'b0;
      lenient_capture = 1'b0;
      resync_pending = 1'b0;
      reset_at = 0;
      capture_dead = 1'b0;
      blind = 1'b0;
      refuse_capture_at = -1;
      in_bits = 0;
      mode = ModeOff;
      reload = 1'b0;
      pattern_word = 0;
      partial = '0;
      partial_bits = 0;
      in_error = 1'b0;
      fail = 1'b0;
      refused = 1'b0;
      occ_timeout = 1'b0;
      clear_status('1);
      lbist_pass = 1'b0;
      lbist_busy = 1'b0;
      phase = PhaseIdle;
      shift_words = 0;
      captures_checked = 0;
      mismatch_words = 0;
      tests_started = 0;
      diag_pattern = 0;
      diag_count = 0;
      lbist_runs = 0;
    endfunction

    // parse side

    function void start_test(mode_e new_mode, bit new_reload);
      mode = new_mode;
      reload = new_reload;
      pattern_word = 0;
      partial_bits = 0;
      in_error = 1'b0;
      tests_started++;
    endfunction

    function void end_test();
      core_word_t word;
      if (partial_bits != 0) begin
        check_fail($sformatf("model: core %0d ended with a partial shift word", id));
      end
      word.kind = WordEnd;
      word.index = 0;
      word.bits = '0;
      word.size = 0;
      word.mode = mode;
      word.stream_bit = in_bits;
      words.push_back(word);
      mode = ModeOff;
      partial_bits = 0;
    endfunction

    function void push_bit(bit value);
      core_word_t word;
      int unsigned size;
      int unsigned masks;
      size = word_bits(mode);
      partial[partial_bits] = value;
      partial_bits++;
      in_bits++;
      if (partial_bits < size) return;
      masks = mask_words(mode, reload);
      word.bits = partial;
      word.size = size;
      word.mode = mode;
      word.stream_bit = in_bits - size;
      if (pattern_word < masks) begin
        word.kind = WordMask;
        word.index = pattern_word;
      end else if (pattern_word < masks + 6) begin
        word.kind = WordInit;
        word.index = pattern_word - masks;
      end else begin
        word.kind = WordShift;
        word.index = pattern_word - masks - 6;
      end
      words.push_back(word);
      pattern_word = (pattern_word + 1) % pattern_words(mode, reload);
      partial = '0;
      partial_bits = 0;
    endfunction

    // execution side

    function void consume_records();
      tile_record_t record;
      while (resync_pending && records.size() > 0) begin
        record = records.pop_front();
        chains = record.after;
        if (record.kind == TileResync && record.at >= reset_at) begin
          shifts_done = record.shifts;
          resync_pending = 1'b0;
        end
      end
      while (records.size() > 0 && records[0].shifts <= shifts_done) begin
        record = records.pop_front();
        case (record.kind)
          TileCapture: begin
            if (lenient_capture) begin
              lenient_capture = 1'b0;
            end else if (!expect_capture) begin
              check_fail($sformatf("core %0d: capture after %0d shifts at %0t that no pattern asked for",
                                   id, record.shifts, record.at));
            end else if (record.prior != chains) begin
              check_fail($sformatf("core %0d: chain contents at capture after %0d shifts: %s",
                                   id, record.shifts, state_diff(chains, record.prior)));
            end
            if (expect_capture) begin
              captures_checked++;
              loads.push_back(record.prior);
            end
            expect_capture = 1'b0;
            chains = record.after;
          end
          default: chains = record.after;
        endcase
      end
    endfunction

    function void execute_word();
      core_word_t word;
      bit [NumOutputs-1:0] compacted;
      bit [NumOutputs-1:0] mismatch;
      bit [23:0] out;
      bit [NumChains-1:0] scan_in;
      int unsigned chain;
      word = words.pop_front();
      out = '0;
      if (word.stream_bit != out_bits.size() && word.kind != WordEnd) begin
        check_fail($sformatf("model: core %0d word at bit %0d, %0d out bits so far", id,
                             word.stream_bit, out_bits.size()));
      end
      case (word.kind)
        WordMask: begin
          for (int b = 0; b < word.size; b++) begin
            chain = word.size * word.index + b;
            if (chain < NumChains) staging_mask[chain] = word.bits[b];
          end
        end
        WordInit: begin
          if (word.index == 0) ring = '0;
          ring = ring_step(ring, word.bits[7:0]);
        end
        WordShift: begin
          if (word.index == 0) active_mask = staging_mask;
          ring = ring_step(ring, word.bits[7:0]);
          if (blind) begin
            // the tile may not follow the stream, so its responses are not predicted
            shifts_done++;
            shift_words++;
          end else if (!in_error) begin
            consume_records();
            if (expect_capture) begin
              check_fail($sformatf("core %0d: no capture prior shift %0d", id, shifts_done));
              expect_capture = 1'b0;
            end
            lenient_capture = 1'b0;
            for (int i = 0; i < NumChains; i++) scan_in[i] = phase_bit(ring, i);
            compacted = '0;
            for (int i = 0; i < NumChains; i++) begin
              if (active_mask[i]) compacted[i/32] ^= chains[i*ChainLength+ChainLength-1];
            end
            for (int i = 0; i < NumChains; i++) begin
              chains[i*ChainLength+:ChainLength] = {chains[i*ChainLength+:ChainLength-1],
                                                    scan_in[i]};
            end
            shifts_done++;
            shift_words++;
            out[7:0] = compacted;
            if (word.mode == ModeCompare) begin
              mismatch = (compacted ^ word.bits[15:8]) & ~word.bits[23:16];
              out[15:8] = mismatch;
              if (mismatch != 0) begin
                fail = 1'b1;
                mismatch_words++;
                diag_record(word.index, compacted, mismatch);
              end
            end
            if (word.index == ChainLength - 1) begin
              if (capture_dead) begin
                in_error = 1'b1;
                occ_timeout = 1'b1;
                fail = 1'b1;
                lenient_capture = 1'b1;
              end else if (shifts_done == refuse_capture_at) begin
                // the isolation acknowledge is low when the capture is asked for
                in_error = 1'b1;
                capture_refused = 1'b1;
                fail = 1'b1;
                refuse_capture_at = -1;
              end else begin
                expect_capture = 1'b1;
              end
            end
          end
        end
        default: begin
        end
      endcase
      if (word.kind == WordEnd) diag_pattern = 0;
      if (word.kind == WordShift && word.index == ChainLength - 1) diag_pattern = (diag_pattern + 1) % 65536;
      if (word.kind != WordEnd) begin
        for (int b = 0; b < word.size; b++) begin
          out_bits.push_back(out[b]);
          out_known.push_back(!(blind && word.kind == WordShift));
        end
      end
    endfunction

    function bit out_bit(longint index);
      while (out_bits.size() <= index) begin
        if (words.size() == 0) begin
          check_fail($sformatf("model: core %0d has no word for out bit %0d", id, index));
          return 1'b0;
        end
        execute_word();
      end
      return out_bits[index];
    endfunction

    function void diag_record(int unsigned shift, bit [7:0] compacted, bit [7:0] mismatch);
      diag_entry_t entry;
      if (diag_count < 65535) diag_count++;
      if (diag_log.size() >= DiagEntries) return;
      entry.pattern = diag_pattern;
      entry.shift = shift;
      entry.compacted = compacted;
      entry.mismatch = mismatch;
      diag_log.push_back(entry);
    endfunction

    function void diag_clear();
      diag_log.delete();
      diag_count = 0;
    endfunction

    // One logic BIST run after it has ended, from the tile's own capture records: every
    // load must be the prpg bits, and the signature folds the tile's responses.
    function bit [63:0] lbist_run(bit [47:0] seed, int unsigned patterns,
                                  bit [NumChains-1:0] mask);
      bit [63:0] signature;
      bit [NumOutputs-1:0] compacted;
      bit [NumChains-1:0] scan_in;
      signature = '0;
      consume_records();
      if (expect_capture && !lenient_capture) begin
        check_fail($sformatf("core %0d: capture after %0d shifts missing before lbist", id,
                             shifts_done));
      end
      ring = seed;
      active_mask = mask;
      expect_capture = 1'b0;
      lenient_capture = 1'b0;
      for (int unload = 0; unload <= patterns; unload++) begin
        for (int shift = 0; shift < ChainLength; shift++) begin
          consume_records();
          if (expect_capture) begin
            check_fail($sformatf("core %0d: no capture before lbist shift %0d", id, shifts_done));
            expect_capture = 1'b0;
          end
          ring = ring_step(ring, '0);
          for (int i = 0; i < NumChains; i++) scan_in[i] = phase_bit(ring, i);
          compacted = '0;
          for (int i = 0; i < NumChains; i++) begin
            if (mask[i]) compacted[i/32] ^= chains[i*ChainLength+ChainLength-1];
          end
          for (int i = 0; i < NumChains; i++) begin
            chains[i*ChainLength+:ChainLength] = {chains[i*ChainLength+:ChainLength-1],
                                                  scan_in[i]};
          end
          shifts_done++;
          if (unload > 0) signature = misr_step(signature, compacted);
        end
        if (unload < patterns) expect_capture = 1'b1;
      end
      consume_records();
      lbist_runs++;
      return signature;
    endfunction

    // A run that ended early leaves its chains unpredicted. Once its tile has been reset,
    // the chains and the shift count are taken from the tile's records.
    function void take_tile_state(longint tile_shifts);
      tile_record_t record;
      while (records.size() > 0) begin
        record = records.pop_front();
        chains = record.after;
      end
      shifts_done = tile_shifts;
      expect_capture = 1'b0;
      lenient_capture = 1'b0;
    endfunction

    // the tile's chains are taken again at its next resync record
    function void resync_from_tile();
      resync_pending = 1'b1;
      reset_at = $realtime;
      lenient_capture = 1'b1;
      expect_capture = 1'b0;
    endfunction

    function void finish();
      while (words.size() > 0) execute_word();
      consume_records();
      if (expect_capture && !lenient_capture) begin
        check_fail($sformatf("core %0d: final capture after %0d shifts missing", id,
                             shifts_done));
      end
      if (records.size() > 0) begin
        check_fail($sformatf("core %0d: %0d tile events past the last shift (first %s at %0d)",
                             id, records.size(), records[0].kind.name(), records[0].shifts));
      end
    endfunction

    // a bus reset drops every queued word, and the tile state is taken from the tile
    function void bus_reset();
      words.delete();
      while (out_bits.size() < in_bits) begin
        out_bits.push_back(1'b0);
        out_known.push_back(1'b1);
      end
      mode = ModeOff;
      partial_bits = 0;
      pattern_word = 0;
      in_error = 1'b0;
      staging_mask = '1;
      active_mask = '1;
      lenient_capture = 1'b1;
      resync_pending = 1'b1;
      reset_at = $realtime;
      expect_capture = 1'b0;
      fail = 1'b0;
      refused = 1'b0;
      occ_timeout = 1'b0;
      clear_status('1);
      lbist_pass = 1'b0;
      lbist_busy = 1'b0;
      diag_pattern = 0;
      diag_clear();
    endfunction

    // a write of 1 to the sticky bits of CORE_STATUS, FAIL included
    function void clear_status(bit [31:0] data);
      if (data[StatusFailBit]) fail = 1'b0;
      if (data[StatusRefusedBit]) refused = 1'b0;
      if (data[StatusOccBit]) occ_timeout = 1'b0;
      if (data[StatusRestoreBit]) restore_timeout = 1'b0;
      if (data[StatusLbistRefusedBit]) lbist_refused = 1'b0;
      if (data[StatusLbistDoneBit]) lbist_done = 1'b0;
      if (data[StatusWriteRefusedBit]) write_refused = 1'b0;
      if (data[StatusStrayAckBit]) stray_ack = 1'b0;
      if (data[StatusCaptureRefusedBit]) capture_refused = 1'b0;
    endfunction
  endclass

  // outcome of a register access made near a reset, as the specification bounds it
  typedef enum int {
    AccessEither,
    AccessError,
    AccessServed
  } access_outcome_e;

  localparam realtime EdgeMargin = 0.005;

  // Windows of register access near a bus reset, counted in edges of each port's clock from
  // the clk_i edges at which the bus domain enters and leaves reset. An edge that comes
  // within EdgeMargin after the event it is counted from may be taken or passed over, so
  // both readings are computed and an outcome they disagree on is left open.
  class access_model;
    realtime clk_period;
    realtime pclk_period;
    realtime tck_period;

    // rst_ni, and the clk_i edges at which the domain enters and leaves reset
    bit bus_low;
    realtime bus_fall_at;
    realtime bus_rise_at;
    realtime bus_enter_at;
    realtime bus_leave_at;
    int unsigned edges_after_fall;
    int unsigned edges_after_rise;
    bit bus_taken;

    // port clock edges since shortly before the last fall of rst_ni
    realtime pclk_edges[$];
    realtime tck_edges[$];

    // an apb transfer with its request up after the domain left reset
    realtime apb_busy_end;
    realtime apb_rise_at;
    realtime apb_taken_at;

    function new();
      clk_period = 2.5;
      pclk_period = 7.3;
      tck_period = 20;
      bus_low = 1'b0;
      bus_fall_at = -1;
      bus_rise_at = -1;
      bus_enter_at = -1;
      bus_leave_at = -1;
      edges_after_fall = 0;
      edges_after_rise = 0;
      bus_taken = 1'b0;
      apb_busy_end = -1;
      apb_rise_at = -1;
      apb_taken_at = -1;
    endfunction

    // port events

    function void rst_changed(logic level);
      if (level === 1'b0 && !bus_low) begin
        bus_low = 1'b1;
        bus_fall_at = $realtime;
        bus_rise_at = -1;
        bus_enter_at = -1;
        bus_leave_at = -1;
        edges_after_fall = 0;
        edges_after_rise = 0;
        bus_taken = 1'b0;
        apb_busy_end = -1;
        while (pclk_edges.size() > 8) void'(pclk_edges.pop_front());
        while (tck_edges.size() > 8) void'(tck_edges.pop_front());
      end else if (level === 1'b1 && bus_low) begin
        bus_low = 1'b0;
        bus_rise_at = $realtime;
        edges_after_rise = 0;
      end
    endfunction

    function void clk_edge();
      if (bus_fall_at < 0) return;
      if (edges_after_fall < 2) begin
        edges_after_fall++;
        if (edges_after_fall == 1 && bus_low) bus_taken = 1'b1;
        if (edges_after_fall == 1 && !bus_low) begin
          bus_fall_at = -1;
          return;
        end
        if (edges_after_fall == 2 && bus_taken) bus_enter_at = $realtime;
      end
      if (bus_rise_at >= 0 && edges_after_rise < 2) begin
        edges_after_rise++;
        if (edges_after_rise == 2 && bus_taken) bus_leave_at = $realtime;
      end
    endfunction

    function void presetn_changed(logic level);
      if (level === 1'b1) apb_rise_at = $realtime;
    endfunction

    function void pclk_edge();
      pclk_edges.push_back($realtime);
    endfunction

    function void tck_edge();
      tck_edges.push_back($realtime);
    endfunction

    // The n-th edge after time t, with an edge close behind t passed over when late is set.
    // Edges past the record are predicted from the last one. The record holds every edge
    // since shortly before the last fall of rst_ni.
    function realtime edge_after(ref realtime edges[$], input realtime period, realtime t,
                                 int unsigned n, bit late);
      realtime limit;
      realtime next;
      int low;
      int high;
      int middle;
      limit = late ? t + EdgeMargin : t;
      low = 0;
      high = edges.size();
      while (low < high) begin
        middle = (low + high) / 2;
        if (edges[middle] <= limit) low = middle + 1;
        else high = middle;
      end
      if (low + int'(n) - 1 < edges.size()) return edges[low+n-1];
      if (edges.size() == 0) next = limit;
      else next = edges[edges.size()-1];
      while (next <= limit) next += period;
      if (low < edges.size()) next += period * (n - (edges.size() - low));
      else next += period * (n - 1);
      return next;
    endfunction

    // a pulse that no clk_i edge saw low resets nothing
    function bit bus_reset_seen();
      return bus_fall_at >= 0 && bus_taken;
    endfunction

    // apb

    // the APB clearing edge, or the end of a transfer whose request was up before it
    function realtime apb_clearing_edge(bit late);
      if (bus_leave_at < 0) return -1;
      if (apb_busy_end > bus_leave_at) return apb_busy_end;
      return edge_after(pclk_edges, pclk_period, bus_leave_at, 1, late);
    endfunction

    // first start edge from which a transfer is surely served
    function realtime apb_served_from();
      realtime start;
      realtime latest;
      if (!bus_reset_seen()) return 0;
      if (bus_leave_at < 0) return bus_rise_at + 3 * clk_period + 4 * pclk_period;
      latest = 0;
      for (int late = 0; late < 2; late++) begin
        start = edge_after(pclk_edges, pclk_period, apb_clearing_edge(late), 3, 1'b0);
        if (start > latest) latest = start;
      end
      return latest;
    endfunction

    function access_outcome_e apb_outcome_at(realtime start_at, bit late);
      realtime third;
      realtime clearing;
      if (start_at <= bus_enter_at) return AccessEither;
      third = edge_after(pclk_edges, pclk_period, bus_enter_at, 3, late);
      clearing = apb_clearing_edge(late);
      if (clearing >= 0 &&
          start_at >= edge_after(pclk_edges, pclk_period, clearing, 3, 1'b0)) begin
        return AccessServed;
      end
      if (start_at < third) return AccessEither;
      return AccessError;
    endfunction

    // A transfer held by an APB reset is decided as if it started at the third pclk_i edge
    // after presetn_i rose.
    function access_outcome_e apb_outcome(realtime start_at);
      access_outcome_e early;
      access_outcome_e late;
      realtime taken_at;
      realtime held_until;
      if (bus_fall_at >= 0 && !bus_taken) return AccessEither;
      if (!bus_reset_seen()) return AccessServed;
      taken_at = start_at;
      if (apb_rise_at >= 0) begin
        held_until = edge_after(pclk_edges, pclk_period, apb_rise_at, 3, 1'b0);
        if (taken_at < held_until) taken_at = held_until;
      end
      apb_taken_at = taken_at;
      early = apb_outcome_at(taken_at, 1'b0);
      late = apb_outcome_at(taken_at, 1'b1);
      return (early == late) ? early : AccessEither;
    endfunction

    // Judges one transfer from its start edge, its end, its access cycles and its result,
    // and gives a reason when the result breaks the window. A transfer that the register
    // file may refuse on its own is judged only inside the reset.
    function string apb_judge(realtime start_at, realtime end_at, int unsigned waits,
                              bit error, bit may_refuse);
      access_outcome_e outcome;
      apb_taken_at = start_at;
      outcome = apb_outcome(start_at);
      // A request raised before the bus domain left reset holds the flag until its transfer
      // ends. One raised at the first edge after that does not.
      if (waits > 1 && bus_reset_seen() && (bus_leave_at < 0 || end_at > bus_leave_at) &&
          (bus_leave_at < 0 || apb_taken_at < bus_leave_at)) begin
        apb_busy_end = end_at;
      end
      case (outcome)
        AccessError: begin
          if (!error || end_at > apb_taken_at + pclk_period + EdgeMargin) begin
            return $sformatf({"started at %0t in the error window of a bus reset (rst_ni fell ",
                              "at %0t, domain in reset at %0t, left it at %0t): expected PSLVERR ",
                              "in the first access cycle, seen PSLVERR %0b after %0d access ",
                              "cycles"}, start_at, bus_fall_at, bus_enter_at, bus_leave_at,
                             error, waits);
          end
        end
        AccessServed: begin
          if (error && !may_refuse) begin
            return $sformatf({"started at %0t, served from %0t (rst_ni rose at %0t, domain ",
                              "left reset at %0t): expected to be served, seen PSLVERR"},
                             start_at, apb_served_from(), bus_rise_at, bus_leave_at);
          end
        end
        default: begin
        end
      endcase
      return "";
    endfunction

    // tap, with no access in flight across the reset

    function access_outcome_e tap_outcome_at(realtime launch_at, bit late);
      realtime third;
      realtime clearing;
      third = edge_after(tck_edges, tck_period, bus_enter_at, 3, late);
      if (launch_at < third) return AccessEither;
      if (bus_leave_at < 0) return AccessError;
      clearing = edge_after(tck_edges, tck_period, bus_leave_at, 1, late);
      if (clearing < third) clearing = third;
      if (launch_at >= edge_after(tck_edges, tck_period, clearing, 3, 1'b0)) return AccessServed;
      return AccessError;
    endfunction

    function string tap_window(realtime launch_at);
      return $sformatf("rst_ni fell at %0t, rose at %0t, domain in reset %0t to %0t, third TCK edge %0t, clearing edge %0t",
                       bus_fall_at, bus_rise_at, bus_enter_at, bus_leave_at,
                       edge_after(tck_edges, tck_period, bus_enter_at, 3, 1'b0),
                       edge_after(tck_edges, tck_period, bus_leave_at, 1, 1'b0));
    endfunction

    function access_outcome_e tap_outcome(realtime launch_at);
      access_outcome_e early;
      access_outcome_e late;
      if (bus_fall_at >= 0 && !bus_taken) return AccessEither;
      if (!bus_reset_seen()) return AccessServed;
      if (launch_at <= bus_enter_at) return AccessEither;
      early = tap_outcome_at(launch_at, 1'b0);
      late = tap_outcome_at(launch_at, 1'b1);
      return (early == late) ? early : AccessEither;
    endfunction
  endclass

  class egress_entry;
    entry_kind_e kind;
    bit [31:0] word;
    int unsigned width;
    bit sof;
    bit crc_bad;
    string what;
    segment_t segments[$];

    function new(entry_kind_e kind, bit [31:0] word, int unsigned width, string what);
      this.kind = kind;
      this.word = word;
      this.width = width;
      this.what = what;
      this.sof = 1'b0;
      this.crc_bad = 1'b0;
    endfunction
  endclass

  class ref_model;
    int unsigned num_cores;
    core_model core[MaxCores];

    // ingress
    bit synced;
    bit [31:0] window;
    bit [31:0] assembly;
    int unsigned assembled_bits;
    ingress_state_e state;
    bit [31:0] running_crc;
    bit [3:0] packet_epoch;
    int unsigned records_left;
    int unsigned record_index;
    bit content_ok;
    int last_node;
    int unsigned last_end;
    layout_t staged;
    int unsigned frame_words;
    int unsigned frames_left;
    int unsigned word_in_frame;
    verdict_e verdict;
    int unsigned packet_count;
    int unsigned frame_count;

    // layout sets
    layout_t active;
    layout_t pending;
    bit core_on[MaxCores];

    // registers
    bit [7:0] err;
    bit launch_refused;
    bit layout_lost;
    bit config_accepted;
    bit launching;
    int unsigned stale_count;
    int unsigned crc_count;
    bit [1:0] timeout_scale;
    bit [15:0] timeout_count[TimeoutSlots];
    bit [1:0] timeout_reset_scale;
    bit [15:0] timeout_reset_count[TimeoutSlots];

    // knobs
    bit refuse_join[MaxCores];

    // register access near resets
    access_model access;

    // egress
    egress_entry entries[$];
    bit [31:0] egress_crc;
    bit egress_crc_known;
    bit [31:0] last_care;
    int unsigned words_expected;
    int unsigned applies;
    int unsigned joins;
    int unsigned leaves;
    int unsigned losses;
    int unsigned retirements;
    int unsigned drops;

    function new(int unsigned num_cores);
      this.num_cores = num_cores;
      for (int c = 0; c < MaxCores; c++) begin
        core[c] = new(c);
        refuse_join[c] = 1'b0;
        core_on[c] = 1'b0;
      end
      words_expected = 0;
      applies = 0;
      joins = 0;
      leaves = 0;
      losses = 0;
      retirements = 0;
      drops = 0;
      packet_count = 0;
      frame_count = 0;
      access = new();
      timeout_reset_scale = '0;
      timeout_reset_count = TimeoutDefaults;
      reset_state();
    endfunction

    function void clear_layout(ref layout_t layout);
      layout.valid = 1'b0;
      layout.retired = 1'b0;
      layout.epoch = '0;
      layout.frame_words = 0;
      for (int c = 0; c < MaxCores; c++) begin
        layout.field[c].mode = ModeOff;
        layout.field[c].reload = 1'b0;
        layout.field[c].offset = 0;
        layout.field[c].width = 0;
      end
    endfunction

    function void reset_state();
      synced = 1'b0;
      window = '0;
      assembly = '0;
      assembled_bits = 0;
      state = InHeader;
      clear_layout(active);
      clear_layout(pending);
      clear_layout(staged);
      err = '0;
      launch_refused = 1'b0;
      layout_lost = 1'b0;
      config_accepted = 1'b0;
      launching = 1'b0;
      stale_count = 0;
      crc_count = 0;
      timeout_scale = timeout_reset_scale;
      timeout_count = timeout_reset_count;
      entries.delete();
      egress_crc = 32'hFFFF_FFFF;
      egress_crc_known = 1'b1;
      last_care = '1;
      for (int c = 0; c < MaxCores; c++) core_on[c] = 1'b0;
    endfunction

    function void bus_reset();
      for (int c = 0; c < num_cores; c++) begin
        if (core_on[c]) leaves++;
        core[c].bus_reset();
      end
      reset_state();
    endfunction

    // lane transfers accepted at the ingress, in order
    function void ingress_transfer(bit [31:0] lanes, int unsigned width);
      bit [31:0] data;
      data = (width == 32) ? lanes : (lanes & ((32'd1 << width) - 1));
      if (width == 32) window = data;
      else window = (window >> width) | (data << (32 - width));
      if (!synced) begin
        if (window == SyncCode) begin
          synced = 1'b1;
          assembled_bits = 0;
          assembly = '0;
          ingress_word(SyncCode, width);
          // the SYNC that ends a search carries resync
          source_lost(1'b0);
        end
        return;
      end
      assembly = (width == 32) ? data : (assembly | (data << assembled_bits));
      assembled_bits += width;
      if (assembled_bits == 32) begin
        assembled_bits = 0;
        ingress_word(assembly, width);
        assembly = '0;
      end
    endfunction

    function void push_entry(egress_entry entry);
      entries.push_back(entry);
      words_expected++;
    endfunction

    function void literal(bit [31:0] word, int unsigned width, string what);
      egress_entry entry;
      if (launching) return;
      entry = new(EntryLiteral, word, width, what);
      push_entry(entry);
    endfunction

    function bit field_rules(int unsigned node, mode_e mode, int unsigned offset,
                             int unsigned width);
      if (node >= num_cores) return 1'b0;
      if (last_node >= 0 && int'(node) <= last_node) return 1'b0;
      if (mode == ModeStream) begin
        if (width < 8 || width > 64 || width % 8 != 0) return 1'b0;
      end else if (mode == ModeCompare) begin
        if (width < 24 || width > 240 || width % 24 != 0) return 1'b0;
      end else begin
        return 1'b0;
      end
      if (last_node >= 0 && offset < last_end) return 1'b0;
      if (offset + width > 32 * staged.frame_words) return 1'b0;
      return 1'b1;
    endfunction

    function void ingress_word(bit [31:0] word, int unsigned width);
      case (state)
        InHeader: header_word(word, width);
        InConfigGlobal: begin
          running_crc = crc32_step(running_crc, word);
          staged.frame_words = word[8:0] + 1;
          literal(word, width, "config global");
          state = (records_left == 0) ? InConfigCrc : InConfigRecord;
        end
        InConfigRecord: begin
          int unsigned node;
          mode_e mode;
          running_crc = crc32_step(running_crc, word);
          node = word[31:27];
          mode = mode_e'(word[26:25]);
          if (!field_rules(node, mode, word[21:8], word[7:0])) begin
            content_ok = 1'b0;
          end else begin
            staged.field[node].mode = mode;
            staged.field[node].reload = word[24];
            staged.field[node].offset = word[21:8];
            staged.field[node].width = word[7:0];
          end
          last_node = node;
          last_end = word[21:8] + word[7:0];
          literal(word, width, $sformatf("config record %0d", record_index));
          record_index++;
          records_left--;
          if (records_left == 0) state = InConfigCrc;
        end
        InConfigCrc: begin
          literal(word, width, "config crc");
          config_end(word == ~running_crc && content_ok);
          state = InHeader;
        end
        InPayload: payload_word(word, width);
        InFrameCrc: frame_crc_word(word, width);
        default: state = InHeader;
      endcase
    endfunction

    function void header_word(bit [31:0] word, int unsigned width);
      bit [2:0] kind;
      if (word == SyncCode) begin
        literal(word, width, "sync");
        return;
      end
      kind = word[31:29];
      if (word[7:0] != header_check(word) || (kind != TypeConfig && kind != TypeData)) begin
        err[ErrHeader] = 1'b1;
        synced = 1'b0;
        return;
      end
      packet_count++;
      if (kind == TypeConfig) begin
        running_crc = crc32_step(32'hFFFF_FFFF, word);
        packet_epoch = word[28:25];
        records_left = word[24:20];
        record_index = 0;
        content_ok = (word[28] == launching) && (word[24:20] <= num_cores);
        last_node = -1;
        last_end = 0;
        clear_layout(staged);
        staged.epoch = word[28:25];
        literal(word, width, "config header");
        state = InConfigGlobal;
      end else begin
        data_header(word, width);
      end
    endfunction

    // A CONFIG that is not committed is a loss of the source it came from, which is the
    // launched flag and not the epoch's top bit: a bus CONFIG with bit 28 set is a stream loss.
    function void config_end(bit accepted);
      config_accepted = accepted && !(active.valid && active.epoch == staged.epoch);
      if (!accepted) begin
        err[ErrCfgReject] = 1'b1;
        source_lost(launching);
      end else if (active.valid && active.epoch == staged.epoch) begin
        err[ErrCfgEpoch] = 1'b1;
        source_lost(launching);
      end else begin
        pending = staged;
        pending.valid = 1'b1;
        pending.retired = 1'b0;
      end
    endfunction

    // loss of a source: its pending set is dropped and its active set retired
    function void source_lost(bit source);
      bit changed;
      changed = 1'b0;
      losses++;
      if (pending.valid && pending.epoch[3] == source) begin
        clear_layout(pending);
        drops++;
        changed = 1'b1;
      end
      if (active.valid && !active.retired && active.epoch[3] == source) begin
        active.retired = 1'b1;
        retirements++;
        changed = 1'b1;
      end
      if (changed) layout_lost = 1'b1;
    endfunction

    function void data_header(bit [31:0] word, int unsigned width);
      bit [3:0] epoch;
      int unsigned length;
      epoch = word[28:25];
      length = word[24:16] + 1;
      frames_left = word[15:8];
      frame_words = length;
      word_in_frame = 0;
      if (pending.valid && epoch == pending.epoch) begin
        if (length == pending.frame_words) verdict = VerdictApply;
        else begin
          verdict = VerdictStale;
          err[ErrLayout] = 1'b1;
        end
      end else if (active.valid && !active.retired && epoch == active.epoch) begin
        if (length == active.frame_words) verdict = VerdictActive;
        else begin
          verdict = VerdictStale;
          err[ErrLayout] = 1'b1;
        end
      end else begin
        verdict = VerdictStale;
      end
      if (verdict == VerdictStale) begin
        err[ErrStale] = 1'b1;
        if (stale_count < 32'hFFFF) stale_count++;
      end else begin
        if (verdict == VerdictApply) apply_pending();
        literal(word, width, $sformatf("data header %0d", packet_count));
      end
      state = (frames_left == 0) ? InHeader : InPayload;
      running_crc = 32'hFFFF_FFFF;
    endfunction

    function void apply_pending();
      field_t old_field;
      field_t new_field;
      bit was_on;
      bit refused_now[MaxCores];
      applies++;
      for (int c = 0; c < num_cores; c++) begin
        refused_now[c] = 1'b0;
      end
      for (int c = 0; c < num_cores; c++) begin
        old_field = active.field[c];
        new_field = pending.field[c];
        was_on = core_on[c];
        if (new_field.mode == ModeOff) begin
          if (was_on) begin
            core[c].end_test();
            leaves++;
          end
          core_on[c] = 1'b0;
        end else if (old_field.mode == ModeOff || !active.valid) begin
          if (refuse_join[c]) begin
            core[c].refused = 1'b1;
            core[c].fail = 1'b1;
            core_on[c] = 1'b0;
            refused_now[c] = 1'b1;
          end else begin
            core[c].start_test(new_field.mode, new_field.reload);
            core_on[c] = 1'b1;
            joins++;
          end
        end else if (was_on) begin
          if (old_field.mode != new_field.mode || old_field.reload != new_field.reload) begin
            core[c].end_test();
            core[c].start_test(new_field.mode, new_field.reload);
          end
        end
      end
      // a refused core reads off for the whole epoch, so the next layout naming it joins again
      active = pending;
      for (int c = 0; c < num_cores; c++) begin
        if (refused_now[c]) active.field[c].mode = ModeOff;
      end
      clear_layout(pending);
    endfunction

    // a launched packet enters between packets, moves the layout sets like any other and is
    // dropped by the egress. The result is the expected LAUNCH_STATUS once the launch is done.
    function bit [31:0] launch(bit [31:0] words[$]);
      bit [3:0] epoch;
      if (state != InHeader) check_fail("model: launch inserted inside a packet");
      epoch = words[0][28:25];
      if (pending.valid || (active.valid && active.epoch == epoch)) begin
        launch_refused = 1'b1;
        return 32'h4;
      end
      launching = 1'b1;
      foreach (words[i]) ingress_word(words[i], 32);
      launching = 1'b0;
      return config_accepted ? 32'h2 : 32'h8;
    endfunction

    function void payload_word(bit [31:0] word, int unsigned width);
      egress_entry entry;
      segment_t segment;
      int unsigned low;
      int unsigned high;
      int unsigned base;
      field_t field;
      running_crc = crc32_step(running_crc, word);
      if (verdict != VerdictStale) begin
        entry = new(EntryPayload, word, width,
                    $sformatf("packet %0d frame %0d word %0d", packet_count, frame_count,
                              word_in_frame));
        entry.sof = (word_in_frame == 0);
        base = 32 * word_in_frame;
        for (int c = 0; c < num_cores; c++) begin
          field = active.field[c];
          if (!core_on[c]) continue;
          low = (field.offset > base) ? field.offset : base;
          high = (field.offset + field.width < base + 32) ? field.offset + field.width : base + 32;
          if (low >= high) continue;
          segment.core = c;
          segment.word_bit = low - base;
          segment.count = high - low;
          segment.stream_bit = core[c].in_bits;
          entry.segments.push_back(segment);
          for (int b = low - base; b < high - base; b++) core[c].push_bit(word[b]);
        end
        push_entry(entry);
      end
      word_in_frame++;
      if (word_in_frame == frame_words) state = InFrameCrc;
    endfunction

    function void frame_crc_word(bit [31:0] word, int unsigned width);
      egress_entry entry;
      bit bad;
      bad = (word != ~running_crc);
      if (bad) begin
        err[ErrCrc] = 1'b1;
        if (crc_count < 32'hFFFF) crc_count++;
      end
      if (verdict != VerdictStale) begin
        entry = new(EntryFrameCrc, word, width, $sformatf("packet %0d frame %0d crc",
                                                          packet_count, frame_count));
        entry.crc_bad = bad;
        push_entry(entry);
      end
      frame_count++;
      frames_left--;
      word_in_frame = 0;
      running_crc = 32'hFFFF_FFFF;
      state = (frames_left == 0) ? InHeader : InPayload;
    endfunction

    // expected egress word, resolved when the egress presents it. last_care marks the bits
    // that the model predicts.
    function bit [31:0] resolve(egress_entry entry);
      bit [31:0] word;
      core_model owner;
      longint index;
      last_care = '1;
      case (entry.kind)
        EntryPayload: begin
          word = entry.word;
          if (entry.sof) begin
            egress_crc = 32'hFFFF_FFFF;
            egress_crc_known = 1'b1;
          end
          foreach (entry.segments[s]) begin
            owner = core[entry.segments[s].core];
            for (int b = 0; b < entry.segments[s].count; b++) begin
              index = entry.segments[s].stream_bit + b;
              word[entry.segments[s].word_bit+b] = owner.out_bit(index);
              if (index < owner.out_known.size() && !owner.out_known[index]) begin
                last_care[entry.segments[s].word_bit+b] = 1'b0;
                egress_crc_known = 1'b0;
              end
            end
          end
          egress_crc = crc32_step(egress_crc, word);
        end
        EntryFrameCrc: begin
          word = entry.crc_bad ? egress_crc : ~egress_crc;
          if (!egress_crc_known) last_care = '0;
          egress_crc = 32'hFFFF_FFFF;
          egress_crc_known = 1'b1;
        end
        default: word = entry.word;
      endcase
      return word;
    endfunction

    function void finish();
      for (int c = 0; c < num_cores; c++) core[c].finish();
    endfunction

    function bit [31:0] err_register();
      bit [31:0] value;
      value = {24'd0, err};
      value[ErrLaunchRefused] = launch_refused;
      value[ErrLayoutLost] = layout_lost;
      value[ErrCore] = 1'b0;
      for (int c = 0; c < num_cores; c++) begin
        value[ErrCore] |= core[c].refused | core[c].occ_timeout | core[c].restore_timeout |
                          core[c].lbist_refused;
        value[ErrLbistDone] |= core[c].lbist_done;
        value[ErrLbistRefused] |= core[c].lbist_refused;
        value[ErrStrayAck] |= core[c].stray_ack;
        value[ErrCaptureRefused] |= core[c].capture_refused;
      end
      return value;
    endfunction

    // reset values of the timeout registers, the top's parameters
    function void timeout_parameters(int unsigned scale, bit [15:0] counts[TimeoutSlots]);
      timeout_reset_scale = 2'(scale);
      timeout_reset_count = counts;
      timeout_scale = timeout_reset_scale;
      timeout_count = timeout_reset_count;
    endfunction

    // a wait's timeout in bus cycles
    function int unsigned timeout_cycles(int unsigned slot);
      return int'(timeout_count[slot]) << timeout_scale;
    endfunction

    // a write to a count register, refused below the minimum count; returns the refusal
    function bit timeout_write(int unsigned slot, bit [31:0] data);
      if (data[15:0] < TimeoutMinCount) return 1'b1;
      timeout_count[slot] = data[15:0];
      return 1'b0;
    endfunction

    // a write of 1 to the sticky bits of ERR
    function void clear_err(bit [31:0] data);
      err &= ~data[6:0];
      if (data[ErrLaunchRefused]) launch_refused = 1'b0;
      if (data[ErrLayoutLost]) layout_lost = 1'b0;
    endfunction

    // the stream claims a core while the pending or the active set names it
    function bit stream_claim(int unsigned c);
      return core_on[c] || (pending.valid && pending.field[c].mode != ModeOff);
    endfunction

    function bit [31:0] status_register(int unsigned c);
      bit [31:0] value;
      bit claim;
      claim = stream_claim(c);
      value = '0;
      value[StatusFailBit] = core[c].fail;
      value[StatusRefusedBit] = core[c].refused;
      value[StatusOccBit] = core[c].occ_timeout;
      value[StatusRestoreBit] = core[c].restore_timeout;
      value[StatusLbistRefusedBit] = core[c].lbist_refused;
      value[StatusLbistDoneBit] = core[c].lbist_done;
      value[StatusLbistPassBit] = core[c].lbist_pass;
      value[StatusLbistBusyBit] = core[c].lbist_busy;
      value[StatusGrantedBit] = claim && !refuse_join[c];
      value[StatusOwnerLsb+:2] = claim ? 2'd1 : core[c].lbist_busy ? 2'd2 : 2'd0;
      value[StatusWriteRefusedBit] = core[c].write_refused;
      value[StatusStrayAckBit] = core[c].stray_ack;
      value[StatusCaptureRefusedBit] = core[c].capture_refused;
      value[StatusPhaseLsb+:2] = (claim && !refuse_join[c]) ? 2'(PhaseTest) : 2'(core[c].phase);
      return value;
    endfunction

    function bit [31:0] epoch_register();
      bit [31:0] value;
      value = '0;
      value[3:0] = active.valid ? active.epoch : 4'd0;
      value[4] = active.valid;
      value[5] = active.valid && active.retired;
      value[11:8] = pending.valid ? pending.epoch : 4'd0;
      value[12] = pending.valid;
      return value;
    endfunction
  endclass

endpackage

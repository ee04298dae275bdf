package cpn_tb_pkg;

  timeunit 1ns;
  timeprecision 1ps;

  import cpn_model_pkg::*;

  typedef struct {
    bit [31:0]   lanes;
    int unsigned width;
    bit [7:0]    mark;
    bit          idle;
  } transfer_t;

  typedef struct {
    int unsigned drain_min;
    int unsigned drain_max;
    bit          drain_never;
    int unsigned iso_min;
    int unsigned iso_max;
    int unsigned reset_min;
    int unsigned reset_max;
    bit          occ_dead;
    bit          xheavy;
    bit          iso_hold;
    bit          drain_hold;
    bit          drain_drop;
    bit          reset_hold;
    bit          reset_drop;
    bit          occ_hold;
    bit          occ_drop;
    // a fall delay below zero takes the rise range, and the OCC delays add cycles before each edge
    int          drain_fall;
    int          iso_fall;
    int          reset_fall;
    int unsigned occ_rise;
    int unsigned occ_fall;
  } tile_knobs_t;

  typedef struct {
    mode_e       mode;
    bit          reload;
    int unsigned patterns;
    bit          xheavy;
    bit [23:0]   in_word[$];
    bit [23:0]   out_word[$];
    bit [23:0]   care[$];
  } pattern_set_t;

  localparam int unsigned RegAddrW = 13;
  localparam bit [RegAddrW-1:0] RegId = 13'h000;
  localparam bit [RegAddrW-1:0] RegCtrl = 13'h004;
  localparam bit [RegAddrW-1:0] RegWidth = 13'h008;
  localparam bit [RegAddrW-1:0] RegErr = 13'h00C;
  localparam bit [RegAddrW-1:0] RegIrqEn = 13'h010;
  localparam bit [RegAddrW-1:0] RegStaleCount = 13'h014;
  localparam bit [RegAddrW-1:0] RegCrcCount = 13'h018;
  localparam bit [RegAddrW-1:0] RegEpoch = 13'h01C;
  localparam bit [RegAddrW-1:0] RegTimeoutScale = 13'h020;
  localparam bit [RegAddrW-1:0] RegDrainTimeout = 13'h024;
  localparam bit [RegAddrW-1:0] RegIsoTimeout = 13'h028;
  localparam bit [RegAddrW-1:0] RegResetTimeout = 13'h02C;
  localparam bit [RegAddrW-1:0] RegOccTimeout = 13'h030;
  localparam bit [RegAddrW-1:0] RegCoreBase = 13'h400;
  localparam bit [RegAddrW-1:0] CoreStatus = 13'h000;
  localparam bit [RegAddrW-1:0] CoreSettle = 13'h004;
  localparam bit [RegAddrW-1:0] CoreLbistCtrl = 13'h008;
  localparam bit [RegAddrW-1:0] CoreLbistPatterns = 13'h00C;
  localparam bit [RegAddrW-1:0] CoreLbistSeedLo = 13'h010;
  localparam bit [RegAddrW-1:0] CoreLbistSeedHi = 13'h014;
  localparam bit [RegAddrW-1:0] CoreLbistExpectedLo = 13'h018;
  localparam bit [RegAddrW-1:0] CoreLbistExpectedHi = 13'h01C;
  localparam bit [RegAddrW-1:0] CoreLbistSignatureLo = 13'h020;
  localparam bit [RegAddrW-1:0] CoreLbistSignatureHi = 13'h024;
  localparam bit [RegAddrW-1:0] CoreDiagCtrl = 13'h028;
  localparam bit [RegAddrW-1:0] CoreDiagCount = 13'h02C;
  localparam bit [RegAddrW-1:0] CoreDiagEntryA = 13'h030;
  localparam bit [RegAddrW-1:0] CoreDiagEntryB = 13'h034;
  localparam bit [RegAddrW-1:0] CoreLbistMask = 13'h060;

  // CORE_STATUS fields of logic BIST
  localparam int unsigned StatusLbistRefused = 4;
  localparam int unsigned StatusLbistDone = 5;
  localparam int unsigned StatusLbistPass = 6;
  localparam int unsigned StatusLbistBusy = 7;
  localparam int unsigned StatusOwnerLow = 9;
  localparam int unsigned StatusWriteRefused = 11;

  typedef struct {
    bit [47:0]          seed;
    int unsigned        patterns;
    bit [NumChains-1:0] mask;
    bit [63:0]          signature;
  } lbist_case_t;

  ref_model model;
  tile_knobs_t tile_knobs[MaxCores];

  // tester driver
  transfer_t tx_queue[$];
  bit tx_holding = 1'b0;
  int unsigned current_width = 32;
  int unsigned ready_percent = 100;
  int unsigned valid_percent = 100;

  // egress scoreboard
  bit rx_busy = 1'b0;
  bit rx_flush = 1'b0;
  int unsigned words_checked = 0;
  int unsigned payload_words_checked = 0;
  int unsigned crc_words_checked = 0;
  int unsigned inverted_crc_seen = 0;
  bit keep_actual = 1'b0;
  bit actual_out[MaxCores][$];

  // set by a test to make a tile report its chains and shift count to the model
  bit tile_resync_request[MaxCores];

  // set by a test to pull a tile's isolation acknowledge low, as a faulty power controller would
  bit iso_ack_drop[MaxCores];

  // verdict tag fault between node 0 and node 1
  bit fault_verdict_force = 1'b0;
  bit verdict_apply_known = 1'b0;

  // tile reset acknowledge as the tile drives it, which the test interface does not carry
  bit tile_rst_ack_now[MaxCores];

  // tile activity seen by the tile models
  longint tile_shifts[MaxCores];
  int unsigned tile_captures[MaxCores];
  int unsigned tile_resets[MaxCores];
  int unsigned tile_isolations[MaxCores];

  function automatic void default_knobs();
    for (int c = 0; c < MaxCores; c++) begin
      tile_knobs[c].drain_min = 2;
      tile_knobs[c].drain_max = 12;
      tile_knobs[c].drain_never = 1'b0;
      tile_knobs[c].iso_min = 1;
      tile_knobs[c].iso_max = 10;
      tile_knobs[c].reset_min = 1;
      tile_knobs[c].reset_max = 8;
      tile_knobs[c].occ_dead = 1'b0;
      tile_knobs[c].xheavy = 1'b0;
      tile_knobs[c].iso_hold = 1'b0;
      tile_knobs[c].drain_hold = 1'b0;
      tile_knobs[c].drain_drop = 1'b0;
      tile_knobs[c].reset_hold = 1'b0;
      tile_knobs[c].reset_drop = 1'b0;
      tile_knobs[c].occ_hold = 1'b0;
      tile_knobs[c].occ_drop = 1'b0;
      tile_knobs[c].drain_fall = -1;
      tile_knobs[c].iso_fall = -1;
      tile_knobs[c].reset_fall = -1;
      tile_knobs[c].occ_rise = 0;
      tile_knobs[c].occ_fall = 0;
    end
  endfunction

  function automatic int unsigned random_range(int unsigned low, int unsigned high);
    if (high <= low) return low;
    return low + ($urandom % (high - low + 1));
  endfunction

  function automatic state_t random_state();
    state_t value;
    for (int i = 0; i < StateW / 32; i++) value[i*32+:32] = $urandom;
    return value;
  endfunction

  // packets

  function automatic bit [31:0] with_check(bit [31:0] header);
    header[7:0] = header_check(header);
    return header;
  endfunction

  function automatic bit [31:0] data_header(bit [3:0] epoch, int unsigned frame_words,
                                            int unsigned frames);
    bit [31:0] header;
    header = '0;
    header[31:29] = TypeData;
    header[28:25] = epoch;
    header[24:16] = frame_words - 1;
    header[15:8] = frames;
    return with_check(header);
  endfunction

  function automatic bit [31:0] config_record(int unsigned node, field_t field);
    bit [31:0] record;
    record = '0;
    record[31:27] = node;
    record[26:25] = field.mode;
    record[24] = field.reload;
    record[21:8] = field.offset;
    record[7:0] = field.width;
    return record;
  endfunction

  // the records of a layout, in node order
  function automatic void layout_records(ref bit [31:0] records[$], input layout_t layout,
                                         input int unsigned num_cores);
    records.delete();
    for (int c = 0; c < num_cores; c++) begin
      if (layout.field[c].mode != ModeOff) records.push_back(config_record(c, layout.field[c]));
    end
  endfunction

  // any list of records, packed with the header's count and the CRC word
  function automatic void pack_config(ref bit [31:0] words[$], input bit [3:0] epoch,
                                       input int unsigned frame_words,
                                       input bit [31:0] records[$], input bit bad_crc = 1'b0);
    bit [31:0] header;
    bit [31:0] body[$];
    header = '0;
    header[31:29] = TypeConfig;
    header[28:25] = epoch;
    header[24:20] = 5'(records.size());
    body.push_back(with_check(header));
    body.push_back(32'(frame_words - 1));
    foreach (records[i]) body.push_back(records[i]);
    body.push_back(crc32_words(body) ^ (bad_crc ? 32'h0000_0100 : 32'h0));
    foreach (body[i]) words.push_back(body[i]);
  endfunction

  function automatic void config_packet(ref bit [31:0] words[$], input layout_t layout,
                                        input int unsigned num_cores, input bit bad_crc = 1'b0);
    bit [31:0] records[$];
    layout_records(records, layout, num_cores);
    pack_config(words, layout.epoch, layout.frame_words, records, bad_crc);
  endfunction

  function automatic void data_packet(ref bit [31:0] words[$], input bit [3:0] epoch,
                                      input int unsigned frame_words,
                                      input bit [31:0] payload[$], input int bad_frame = -1);
    int unsigned frames;
    bit [31:0] frame[$];
    frames = payload.size() / frame_words;
    words.push_back(data_header(epoch, frame_words, frames));
    for (int f = 0; f < frames; f++) begin
      frame.delete();
      for (int w = 0; w < frame_words; w++) begin
        frame.push_back(payload[f*frame_words+w]);
        words.push_back(payload[f*frame_words+w]);
      end
      words.push_back(crc32_words(frame) ^ ((f == bad_frame) ? 32'h0001_0000 : 32'h0));
    end
  endfunction

  // per-core in streams

  class core_stream;
    mode_e mode;
    bit reload;
    bit [23:0] words[$];
    int unsigned compare_mask_percent;
    int unsigned mask_one_percent;

    function new(mode_e mode, bit reload);
      this.mode = mode;
      this.reload = reload;
      compare_mask_percent = 50;
      mask_one_percent = 75;
    endfunction

    function bit [23:0] random_word(word_kind_e kind);
      bit [23:0] word;
      int unsigned size;
      size = word_bits(mode);
      word = '0;
      for (int b = 0; b < size; b++) begin
        if (kind == WordMask) word[b] = ($urandom % 100) < mask_one_percent;
        else word[b] = $urandom;
      end
      if (kind == WordShift && mode == ModeCompare) begin
        for (int b = 16; b < 24; b++) word[b] = ($urandom % 100) < compare_mask_percent;
      end
      return word;
    endfunction

    function void add_patterns(int unsigned count);
      int unsigned masks;
      masks = mask_words(mode, reload);
      for (int p = 0; p < count; p++) begin
        for (int i = 0; i < masks; i++) words.push_back(random_word(WordMask));
        for (int i = 0; i < 6; i++) words.push_back(random_word(WordInit));
        for (int i = 0; i < ChainLength; i++) words.push_back(random_word(WordShift));
      end
    endfunction

    function void add_words(int unsigned count);
      int unsigned length;
      int unsigned masks;
      int unsigned position;
      word_kind_e kind;
      length = pattern_words(mode, reload);
      masks = mask_words(mode, reload);
      for (int i = 0; i < count; i++) begin
        position = words.size() % length;
        kind = (position < masks) ? WordMask : (position < masks + 6) ? WordInit : WordShift;
        words.push_back(random_word(kind));
      end
    endfunction
  endclass

  // the tester's own frame packer
  function automatic void pack_frames(ref bit [31:0] payload[$], input layout_t layout,
                                      input int unsigned num_cores, input int unsigned frames,
                                      ref core_stream streams[MaxCores]);
    bit frame_bits[];
    int unsigned size;
    int unsigned per_frame;
    bit [23:0] word;
    bit [31:0] packed_word;
    frame_bits = new[32 * layout.frame_words];
    for (int f = 0; f < frames; f++) begin
      foreach (frame_bits[i]) frame_bits[i] = $urandom;
      for (int c = 0; c < num_cores; c++) begin
        if (layout.field[c].mode == ModeOff) continue;
        size = word_bits(layout.field[c].mode);
        per_frame = layout.field[c].width / size;
        for (int k = 0; k < per_frame; k++) begin
          if (streams[c].words.size() == 0) streams[c].add_words(1);
          word = streams[c].words.pop_front();
          for (int b = 0; b < size; b++) frame_bits[layout.field[c].offset+k*size+b] = word[b];
        end
      end
      for (int w = 0; w < layout.frame_words; w++) begin
        for (int b = 0; b < 32; b++) packed_word[b] = frame_bits[32*w+b];
        payload.push_back(packed_word);
      end
    end
  endfunction

  function automatic int unsigned frames_for(layout_t layout, int unsigned num_cores,
                                             ref core_stream streams[MaxCores]);
    int unsigned frames;
    int unsigned per_frame;
    int unsigned need;
    frames = 0;
    for (int c = 0; c < num_cores; c++) begin
      if (layout.field[c].mode == ModeOff) continue;
      per_frame = layout.field[c].width / word_bits(layout.field[c].mode);
      need = (streams[c].words.size() + per_frame - 1) / per_frame;
      if (need > frames) frames = need;
    end
    return frames;
  endfunction

  function automatic void set_field(ref layout_t layout, input int unsigned core,
                                    input mode_e mode, input bit reload,
                                    input int unsigned offset, input int unsigned width);
    layout.field[core].mode = mode;
    layout.field[core].reload = reload;
    layout.field[core].offset = offset;
    layout.field[core].width = width;
  endfunction

  function automatic layout_t empty_layout(bit [3:0] epoch, int unsigned frame_words);
    layout_t layout;
    layout.valid = 1'b1;
    layout.epoch = epoch;
    layout.frame_words = frame_words;
    for (int c = 0; c < MaxCores; c++) set_field(layout, c, ModeOff, 1'b0, 0, 0);
    return layout;
  endfunction

  // logic bist cases written by the pattern tool
  function automatic bit read_lbist_cases(string path, output lbist_case_t cases[$],
                                          output bit xheavy);
    int fd;
    int code;
    string line;
    lbist_case_t one;
    cases.delete();
    xheavy = 1'b0;
    fd = $fopen(path, "r");
    if (fd == 0) begin
      check_fail($sformatf("lbist cases %s cannot be opened", path));
      return 1'b0;
    end
    while ($fgets(line, fd) != 0) begin
      if (line.substr(0, 16) == "# capture xheavy ") xheavy = (line[17] == "1");
      if (line.len() == 0 || line[0] == "#" || line[0] == "\n") continue;
      code = $sscanf(line, "lbist %h %d %h %h", one.seed, one.patterns, one.mask, one.signature);
      if (code != 4) begin
        check_fail($sformatf("lbist cases %s: unparsed line '%s'", path, line));
        $fclose(fd);
        return 1'b0;
      end
      cases.push_back(one);
    end
    $fclose(fd);
    if (cases.size() == 0) begin
      check_fail($sformatf("lbist cases %s holds no case", path));
      return 1'b0;
    end
    return 1'b1;
  endfunction

  // pattern set files written by the pattern tool
  function automatic bit read_pattern_set(string path, output pattern_set_t set);
    int fd;
    int code;
    string line;
    string key;
    string value;
    bit [23:0] in_word;
    bit [23:0] out_word;
    bit [23:0] care;
    set.mode = ModeOff;
    set.reload = 1'b0;
    set.patterns = 0;
    fd = $fopen(path, "r");
    if (fd == 0) begin
      check_fail($sformatf("pattern set %s cannot be opened", path));
      return 1'b0;
    end
    set.xheavy = 1'b0;
    while ($fgets(line, fd) != 0) begin
      if (line.substr(0, 16) == "# capture xheavy ") set.xheavy = (line[17] == "1");
      if (line.len() == 0 || line[0] == "#" || line[0] == "\n") continue;
      if (line[0] == "w" && line[1] == " ") begin
        code = $sscanf(line, "w %h %h %h", in_word, out_word, care);
        if (code != 3) begin
          check_fail($sformatf("pattern set %s: unparsed line '%s'", path, line));
          $fclose(fd);
          return 1'b0;
        end
        set.in_word.push_back(in_word);
        set.out_word.push_back(out_word);
        set.care.push_back(care);
      end else begin
        code = $sscanf(line, "%s %s", key, value);
        if (code != 2) begin
          check_fail($sformatf("pattern set %s: unparsed line '%s'", path, line));
          $fclose(fd);
          return 1'b0;
        end
        if (key == "mode" && value == "stream") set.mode = ModeStream;
        else if (key == "mode" && value == "compare") set.mode = ModeCompare;
        else if (key == "mask_reload") set.reload = (value == "1");
        else if (key == "patterns") set.patterns = value.atoi();
        else begin
          check_fail($sformatf("pattern set %s: unknown key '%s'", path, key));
          $fclose(fd);
          return 1'b0;
        end
      end
    end
    $fclose(fd);
    if (set.mode == ModeOff || set.in_word.size() == 0) begin
      check_fail($sformatf("pattern set %s has no mode or no words", path));
      return 1'b0;
    end
    if (set.in_word.size() != (set.patterns + 1) * pattern_words(set.mode, set.reload)) begin
      check_fail($sformatf("pattern set %s: %0d words for %0d patterns", path,
                           set.in_word.size(), set.patterns));
      return 1'b0;
    end
    return 1'b1;
  endfunction

endpackage

package cpn_sched_model_pkg;

  import cpn_sched_pkg::*;

  localparam logic [31:0] SyncCode = 32'hF4C3_5A96;
  localparam logic [2:0] TypeConfig = 3'd1;
  localparam logic [2:0] TypeData = 3'd2;
  localparam int unsigned CommandLimit = 4095;

  // packet kinds
  localparam int unsigned KindSync = 0;
  localparam int unsigned KindConfig = 1;
  localparam int unsigned KindData = 2;

  // header check code: remainder of bits 31:8 times x^8 by x^8 + x^2 + x + 1
  function automatic logic [7:0] check_code(input logic [23:0] bits);
    logic [31:0] remainder;
    remainder = {bits, 8'h00};
    for (int i = 31; i >= 8; i--) begin
      if (remainder[i]) remainder[i-:9] = remainder[i-:9] ^ 9'h107;
    end
    return remainder[7:0];
  endfunction

  function automatic logic [31:0] with_check(input logic [31:0] word);
    return {word[31:8], check_code(word[31:8])};
  endfunction

  function automatic bit check_ok(input logic [31:0] word);
    return check_code(word[31:8]) == word[7:0];
  endfunction

  function automatic logic [31:0] config_header(input logic [3:0] epoch, input int unsigned records);
    return with_check({TypeConfig, epoch, 5'(records), 12'h000, 8'h00});
  endfunction

  // frame_words is the payload length of a frame, 1 to 512
  function automatic logic [31:0] data_header(input logic [3:0] epoch, input int unsigned frame_words,
                                              input int unsigned frames);
    return with_check({TypeData, epoch, 9'(frame_words - 1), 8'(frames), 8'h00});
  endfunction

  // crc-32, table driven, most significant byte first
  class crc32;
    static logic [31:0] lookup[256];
    static bit built = 1'b0;

    static function void build();
      logic [31:0] remainder;
      for (int b = 0; b < 256; b++) begin
        remainder = {b[7:0], 24'h000000};
        for (int k = 0; k < 8; k++) begin
          remainder = remainder[31] ? ((remainder << 1) ^ 32'h04C1_1DB7) : (remainder << 1);
        end
        lookup[b] = remainder;
      end
      built = 1'b1;
    endfunction

    // running state starts at all ones, and the crc value is its inverse
    static function logic [31:0] step(input logic [31:0] state, input logic [31:0] word);
      logic [7:0] index;
      if (!built) build();
      for (int k = 3; k >= 0; k--) begin
        index = state[31:24] ^ word[8*k+:8];
        state = (state << 8) ^ lookup[index];
      end
      return state;
    endfunction

    static function logic [31:0] of(input logic [31:0] words[$]);
      logic [31:0] state;
      state = 32'hFFFF_FFFF;
      foreach (words[i]) state = step(state, words[i]);
      return ~state;
    endfunction
  endclass

  // flash contents as the read port returns them
  class sched_flash;
    int unsigned beat_bytes;
    logic [31:0] mem[int unsigned];
    logic [31:0] flips[int unsigned];
    logic [1:0] resps[int unsigned];

    function new(int unsigned beat_bytes);
      this.beat_bytes = beat_bytes;
    endfunction

    function void clear_faults();
      flips.delete();
      resps.delete();
    endfunction

    function void put(int unsigned addr, logic [31:0] value);
      mem[addr>>2] = value;
    endfunction

    function void put_words(int unsigned addr, logic [31:0] words[$]);
      foreach (words[i]) put(addr + 4 * i, words[i]);
    endfunction

    function logic [31:0] stored(int unsigned addr);
      logic [31:0] byte_addr;
      if (mem.exists(addr >> 2)) return mem[addr>>2];
      byte_addr = addr;
      return {16'hF1A5, byte_addr[17:2]};
    endfunction

    function logic [31:0] word(int unsigned addr);
      logic [31:0] value;
      value = stored(addr);
      if (flips.exists(addr >> 2)) value = value ^ flips[addr>>2];
      return value;
    endfunction

    // a response belongs to the whole beat
    function logic [1:0] resp(int unsigned addr);
      if (resps.exists(addr / beat_bytes)) return resps[addr/beat_bytes];
      return AxiRespOkay;
    endfunction

    function void set_resp(int unsigned addr, logic [1:0] value);
      resps[addr/beat_bytes] = value;
    endfunction

    function void set_flip(int unsigned addr, logic [31:0] mask);
      flips[addr>>2] = mask;
    endfunction
  endclass

  // what the network stand-in does, set by the test
  typedef enum int {
    RetPass,
    RetDrop,
    RetHeader,
    RetCrc,
    RetExtraSync,
    RetExtraData
  } ret_fault_e;

  typedef enum int {
    ApbOkay,
    ApbSlvErr,
    ApbHang
  } apb_answer_e;

  class sched_net_plan;
    logic [31:0] regs[int unsigned];
    logic [31:0] script[int unsigned][$];
    bit slverr[int unsigned];
    bit hang[int unsigned];
    ret_fault_e faults[int unsigned];
    int unsigned delay = 6;
    int unsigned gap_percent = 0;
    int unsigned wait_max = 2;
    bit scramble = 1'b1;

    function sched_net_plan copy();
      sched_net_plan other;
      other = new();
      foreach (regs[a]) other.regs[a] = regs[a];
      foreach (script[a]) other.script[a] = script[a];
      foreach (slverr[a]) other.slverr[a] = slverr[a];
      foreach (hang[a]) other.hang[a] = hang[a];
      foreach (faults[i]) other.faults[i] = faults[i];
      other.delay = delay;
      other.gap_percent = gap_percent;
      other.wait_max = wait_max;
      other.scramble = scramble;
      return other;
    endfunction

    function void clear_faults();
      slverr.delete();
      hang.delete();
      faults.delete();
      script.delete();
    endfunction

    function void push_script(int unsigned addr, logic [31:0] value);
      logic [31:0] values[$];
      if (script.exists(addr)) values = script[addr];
      values.push_back(value);
      script[addr] = values;
    endfunction

    function logic [31:0] peek(int unsigned addr);
      if (regs.exists(addr)) return regs[addr];
      return '0;
    endfunction

    function bit scripted(int unsigned addr);
      return script.exists(addr) && script[addr].size() > 0;
    endfunction

    function apb_answer_e access(input bit write, input logic [15:0] addr, input logic [31:0] wdata,
                                 output logic [31:0] rdata);
      int unsigned key;
      key = addr;
      rdata = '0;
      if (hang.exists(key)) return ApbHang;
      if (slverr.exists(key)) return ApbSlvErr;
      if (write) begin
        regs[key] = wdata;
        return ApbOkay;
      end
      if (scripted(key)) rdata = script[key].pop_front();
      else rdata = peek(key);
      return ApbOkay;
    endfunction
  endclass

  // register values a run takes at its start
  typedef struct {
    logic [31:0] prog;
    logic [15:0] stride;
    logic [15:0] epoch_addr;
    logic [23:0] return_timeout;
    logic [23:0] poll_timeout;
    logic [15:0] apb_timeout;
  } run_config_t;

  typedef struct {
    bit write;
    logic [15:0] addr;
    logic [31:0] wdata;
    bit repeated;
    int unsigned min_count;
  } apb_expect_t;

  // where an abort is taken
  typedef enum int {
    AbortNone,
    AbortAfterEpoch,
    AbortAfterReset,
    AbortAtFetch,
    AbortInCommand
  } abort_stage_e;

  typedef struct {
    abort_stage_e stage;
    int unsigned index;
    int offset;
  } abort_point_t;

  // what the ports showed during a run, in cycles of the bench
  class sched_observation;
    longint unsigned sent_cycles[$];
    logic [31:0] back_words[$];
    longint unsigned back_cycles[$];
    longint unsigned apb_starts[$];
    longint unsigned apb_answers[$];
  endclass

  // index of the read that ends a POLL whose reads all mismatch
  function automatic int unsigned poll_end_read(longint unsigned starts[$], longint unsigned answers[$],
                                                logic [23:0] timeout);
    for (int unsigned i = 0; i < answers.size(); i++) begin
      if (answers[i] - starts[0] >= longint'(timeout)) return i;
    end
    return answers.size();
  endfunction

  // return checker: marker search, then framing, checks and counts
  class sched_return_checker;
    typedef enum int {
      FrameHeader,
      FrameGlobal,
      FrameRecord,
      FrameConfigCrc,
      FramePayload,
      FrameDataCrc,
      FrameDiscard
    } frame_e;

    logic [15:0] run_number;
    bit marked;
    int unsigned ignored;
    int unsigned search;
    logic [31:0] search_header;
    frame_e frame;
    logic [31:0] crc;
    int unsigned records;
    int unsigned frame_words;
    int unsigned frames;
    int unsigned frame_index;
    int unsigned position;
    int unsigned counts[3];
    // since the command began
    bit fault;
    bit word_seen;

    function new(logic [15:0] run_number);
      this.run_number = run_number;
      marked = 1'b0;
      ignored = 0;
      search = 0;
      frame = FrameHeader;
      foreach (counts[k]) counts[k] = 0;
      fault = 1'b0;
      word_seen = 1'b0;
    endfunction

    function void command_begin();
      fault = 1'b0;
      word_seen = 1'b0;
    endfunction

    function bit marker_header(logic [31:0] word);
      return check_ok(word) && word[31:29] == TypeConfig && word[24:20] == 5'd0;
    endfunction

    function void search_word(logic [31:0] word);
      ignored++;
      if (search == 1 && marker_header(word)) begin
        search = 2;
        search_header = word;
        return;
      end
      if (search == 2 && word[31:16] == run_number) begin
        // the marker's sync and its config so far are the first words counted
        marked = 1'b1;
        ignored -= 3;
        counts[KindSync] = 1;
        word_seen = 1'b1;
        crc = crc32::step(crc32::step(32'hFFFF_FFFF, search_header), word);
        records = 0;
        frame = FrameConfigCrc;
        return;
      end
      search = word == SyncCode ? 1 : 0;
    endfunction

    function void take(logic [31:0] word);
      if (!marked) begin
        search_word(word);
        return;
      end
      word_seen = 1'b1;
      case (frame)
        FrameHeader: begin
          if (word == SyncCode) begin
            counts[KindSync]++;
          end else if (!check_ok(word) || (word[31:29] != TypeConfig && word[31:29] != TypeData)) begin
            fault = 1'b1;
            frame = FrameDiscard;
          end else if (word[31:29] == TypeConfig) begin
            records = word[24:20];
            crc = crc32::step(32'hFFFF_FFFF, word);
            frame = FrameGlobal;
          end else begin
            frames = word[15:8];
            frame_words = int'(word[24:16]) + 1;
            frame_index = 0;
            position = 0;
            crc = 32'hFFFF_FFFF;
            if (frames == 0) counts[KindData]++;
            else frame = FramePayload;
          end
        end
        FrameGlobal: begin
          crc = crc32::step(crc, word);
          frame = records > 0 ? FrameRecord : FrameConfigCrc;
        end
        FrameRecord: begin
          crc = crc32::step(crc, word);
          records--;
          if (records == 0) frame = FrameConfigCrc;
        end
        FrameConfigCrc: begin
          if (word != ~crc) fault = 1'b1;
          counts[KindConfig]++;
          frame = FrameHeader;
        end
        FramePayload: begin
          crc = crc32::step(crc, word);
          position++;
          if (position == frame_words) frame = FrameDataCrc;
        end
        FrameDataCrc: begin
          if (word != ~crc) fault = 1'b1;
          frame_index++;
          position = 0;
          crc = 32'hFFFF_FFFF;
          if (frame_index == frames) begin
            counts[KindData]++;
            frame = FrameHeader;
          end else begin
            frame = FramePayload;
          end
        end
        default: begin
          if (word == SyncCode) begin
            counts[KindSync]++;
            frame = FrameHeader;
          end
        end
      endcase
    endfunction
  endclass

  class sched_prediction;
    logic [31:0] words[$];
    apb_expect_t apb[$];
    run_result_t result;
    // stream words sent before the error or abort was taken
    int unsigned prefix_words;
    int unsigned prefix_apb;
    bit has_error;
    // first and last packet index of each command, for placing return faults
    int unsigned cmd_first_packet[int unsigned];
    int unsigned cmd_last_packet[int unsigned];
    int unsigned cmd_opcode[int unsigned];
    int unsigned packets;
    int unsigned stream_words;
    longint unsigned wait_ticks;
    // return words before the run's marker, and whether the marker came
    int unsigned ignored_words;
    bit reset_waited;
    bit marker_seen;
    // return waits whose end was too close to RETURN_TIMEOUT to call
    int unsigned timing_forks;
    // answer of the read that ended a POLL, in cycles after the setup cycle of its first read
    longint poll_end_offset = -1;
    // last epoch that the run allocated
    bit allocated;
    logic [2:0] last_epoch;
  endclass

  class sched_predictor;
    int unsigned tile;
    run_config_t cfg;
    sched_flash flash;
    sched_net_plan net;
    abort_point_t abort;
    logic [15:0] run_number;

    // last epoch of the runs since reset, set by the bench before each run
    bit carry_valid;
    logic [2:0] carry_epoch;

    // port timing of the run, when known
    sched_observation obs;
    sched_return_checker back;
    int unsigned back_at;
    int unsigned timing_choice;

    // rewriter state
    logic [2:0] next_epoch;
    bit skip[8];
    logic [3:0] map_stored[2];
    logic [2:0] map_alloc[2];
    bit map_valid[2];
    int unsigned map_newest;

    // packets of the run
    int unsigned pkt_kind[$];
    int unsigned pkt_frames[$];

    sched_prediction p;
    bit ended;
    bit marked;

    // open packet of the rewriter
    typedef enum int {
      InHeader,
      InGlobal,
      InRecord,
      InConfigCrc,
      InPayload,
      InFrameCrc
    } parse_e;
    parse_e parse;
    int unsigned records;
    int unsigned records_done;
    logic [31:0] crc_stored;
    logic [31:0] crc_sent;
    int unsigned frame_words;
    int unsigned frames;
    int unsigned frame;
    int unsigned position;

    function new(sched_flash flash);
      this.flash = flash;
    endfunction

    function void setup_epochs(logic [31:0] value);
      foreach (skip[i]) skip[i] = 1'b0;
      next_epoch = carry_valid ? carry_epoch + 3'd1 : value[2:0] + 3'd1;
      if (value[EpochActiveValidBit] && !value[3]) skip[value[2:0]] = 1'b1;
      if (value[EpochPendingValidBit] && !value[11]) skip[value[10:8]] = 1'b1;
      map_valid[0] = 1'b0;
      map_valid[1] = 1'b0;
      map_newest = 1;
    endfunction

    function logic [2:0] allocate();
      logic [2:0] epoch;
      epoch = next_epoch;
      for (int i = 0; i < 8; i++) begin
        if (!skip[epoch]) break;
        epoch = epoch + 3'd1;
      end
      next_epoch = epoch + 3'd1;
      p.allocated = 1'b1;
      p.last_epoch = epoch;
      return epoch;
    endfunction

    function void map_enter(logic [3:0] stored, logic [2:0] allocated);
      map_newest = 1 - map_newest;
      map_stored[map_newest] = stored;
      map_alloc[map_newest] = allocated;
      map_valid[map_newest] = 1'b1;
    endfunction

    function bit map_find(logic [3:0] stored, output logic [2:0] allocated);
      int unsigned older;
      older = 1 - map_newest;
      allocated = '0;
      if (map_valid[map_newest] && map_stored[map_newest] == stored) begin
        allocated = map_alloc[map_newest];
        return 1'b1;
      end
      if (map_valid[older] && map_stored[older] == stored) begin
        allocated = map_alloc[older];
        return 1'b1;
      end
      return 1'b0;
    endfunction

    function void send(logic [31:0] word);
      p.words.push_back(word);
    endfunction

    function void new_packet(int unsigned kind, int unsigned frame_count);
      pkt_kind.push_back(kind);
      pkt_frames.push_back(frame_count);
    endfunction

    function void mark();
      if (marked) return;
      marked = 1'b1;
      p.prefix_words = p.words.size();
      p.prefix_apb = p.apb.size();
    endfunction

    function void finish(result_e result, error_e error, int unsigned index, logic [31:0] value);
      if (ended) return;
      ended = 1'b1;
      mark();
      p.result.tile = TileIdW'(tile);
      p.result.result = result;
      p.result.error = error;
      p.result.index = CmdIndexW'(index);
      p.result.value = value;
      p.has_error = result == ResultError;
    endfunction

    function void fail(error_e error, int unsigned index, logic [31:0] value);
      finish(ResultError, error, index, value);
    endfunction

    function apb_answer_e apb(bit write, logic [15:0] addr, logic [31:0] wdata, output logic [31:0] rdata);
      apb_expect_t item;
      item.write = write;
      item.addr = addr;
      item.wdata = write ? wdata : '0;
      item.repeated = 1'b0;
      item.min_count = 1;
      p.apb.push_back(item);
      return net.access(write, addr, wdata, rdata);
    endfunction

    function void reset_sequence();
      logic [2:0] epoch;
      logic [31:0] header;
      logic [31:0] global_word;
      logic [31:0] q[$];
      epoch = allocate();
      header = config_header({1'b0, epoch}, 0);
      global_word = {run_number, 16'h0000};
      q.push_back(header);
      q.push_back(global_word);
      send(SyncCode);
      new_packet(KindSync, 0);
      send(header);
      new_packet(KindConfig, 0);
      send(global_word);
      send(crc32::of(q));
      send(data_header({1'b0, epoch}, 1, 0));
      new_packet(KindData, 0);
    endfunction

    // outcome of a return wait over packets first to last - 1
    function error_e return_outcome(int unsigned first, int unsigned last);
      bit bad;
      bit extra;
      int unsigned drops;
      bad = 1'b0;
      extra = 1'b0;
      drops = 0;
      for (int unsigned i = first; i < last; i++) begin
        if (!net.faults.exists(i)) continue;
        case (net.faults[i])
          RetDrop: drops++;
          RetHeader: bad = 1'b1;
          RetCrc: if (pkt_kind[i] == KindConfig || (pkt_kind[i] == KindData && pkt_frames[i] > 0)) bad = 1'b1;
          RetExtraSync, RetExtraData: extra = 1'b1;
          default: ;
        endcase
      end
      if (bad) return ErrReturnCrc;
      if (extra) return ErrReturnExtra;
      if (drops == 0) return ErrNone;
      if (drops == last - first) return ErrReturnTimeout;
      return ErrReturnMissing;
    endfunction

    // A return wait whose next word comes this close to RETURN_TIMEOUT may end either way, because the
    // specification gives the timer no cycle rule against the port.
    localparam int unsigned TimerSlack = 4;

    function int unsigned sent_of(int unsigned kind);
      int unsigned count;
      count = 0;
      foreach (pkt_kind[i]) if (pkt_kind[i] == kind) count++;
      return count;
    endfunction

    // returned words up to a cycle
    function void take_back_until(longint unsigned last_cycle);
      while (back_at < obs.back_words.size() && obs.back_cycles[back_at] <= last_cycle) begin
        back.take(obs.back_words[back_at]);
        back_at++;
      end
    endfunction

    function longint unsigned sent_cycle(int unsigned index);
      if (index < obs.sent_cycles.size()) return obs.sent_cycles[index];
      if (obs.sent_cycles.size() > 0) return obs.sent_cycles[obs.sent_cycles.size()-1];
      return 0;
    endfunction

    // words returned before a command's first word belong to the command before it
    function void wait_command_begin();
      if (obs == null) return;
      if (p.words.size() > 0) take_back_until(sent_cycle(p.words.size()) - 1);
      back.command_begin();
    endfunction

    // outcome of a return wait from the returned words and their cycles
    function error_e timed_outcome();
      longint unsigned timer;
      longint unsigned gap;
      bit equal;
      timer = sent_cycle(p.words.size() - 1);
      take_back_until(timer);
      forever begin
        if (back.fault) return ErrReturnCrc;
        equal = 1'b1;
        for (int unsigned k = KindSync; k <= KindData; k++) begin
          if (back.counts[k] > sent_of(k)) return ErrReturnExtra;
          if (back.counts[k] != sent_of(k)) equal = 1'b0;
        end
        if (equal) return ErrNone;
        if (back_at >= obs.back_words.size()) break;
        gap = obs.back_cycles[back_at] - timer;
        if (gap > cfg.return_timeout + TimerSlack) break;
        if (gap + TimerSlack >= cfg.return_timeout) begin
          p.timing_forks++;
          if (timing_choice[p.timing_forks-1]) break;
        end
        timer = obs.back_cycles[back_at];
        back.take(obs.back_words[back_at]);
        back_at++;
      end
      return back.word_seen ? ErrReturnMissing : ErrReturnTimeout;
    endfunction

    function error_e wait_outcome(int unsigned first, int unsigned last);
      if (obs == null) return return_outcome(first, last);
      return timed_outcome();
    endfunction

    // filler for the open packet
    function void filler();
      logic [31:0] state;
      case (parse)
        InGlobal, InRecord, InConfigCrc: begin
          if (parse == InGlobal) begin
            send('0);
            crc_sent = crc32::step(crc_sent, '0);
            records_done = 0;
          end
          if (parse != InConfigCrc) begin
            for (int unsigned r = records_done; r < records; r++) begin
              send('0);
              crc_sent = crc32::step(crc_sent, '0);
            end
          end
          send(crc_sent);
        end
        InPayload, InFrameCrc: begin
          state = crc_sent;
          if (parse == InPayload) begin
            for (int unsigned w = position; w < frame_words; w++) begin
              send('0);
              state = crc32::step(state, '0);
            end
          end
          send(state);
          for (int unsigned f = frame + 1; f < frames; f++) begin
            state = 32'hFFFF_FFFF;
            for (int unsigned w = 0; w < frame_words; w++) begin
              send('0);
              state = crc32::step(state, '0);
            end
            send(state);
          end
        end
        default: ;
      endcase
      parse = InHeader;
    endfunction

    // one stream command through the rewriter, returns 1 when the run goes on
    function bit rewrite(int unsigned index, int unsigned length, logic [31:0] base, bit retarget);
      logic [31:0] addr;
      logic [31:0] word;
      logic [31:0] out;
      logic [1:0] resp;
      logic [2:0] epoch;
      bit abort_here;
      parse = InHeader;
      abort_here = abort.stage == AbortInCommand && abort.index == index;
      for (int unsigned w = 0; w < length; w++) begin
        addr = base + 4 * w;
        if (abort_here && abort.offset == int'(w)) begin
          mark();
          filler();
          fail(ErrAbort, index, '0);
          return 1'b0;
        end
        resp = flash.resp(addr);
        word = flash.word(addr);
        if (resp == AxiRespSlvErr || resp == AxiRespDecErr) begin
          mark();
          filler();
          fail(resp == AxiRespSlvErr ? ErrAxiSlvErr : ErrAxiDecErr, index, addr);
          return 1'b0;
        end
        case (parse)
          InHeader: begin
            if (word == SyncCode) begin
              send(word);
              new_packet(KindSync, 0);
              continue;
            end
            if (!check_ok(word)) begin
              fail(ErrFlashData, index, addr);
              return 1'b0;
            end
            if (word[31:29] == TypeConfig) begin
              if (word[28] || word[24:20] > 5'd1) begin
                fail(ErrFormat, index, addr);
                return 1'b0;
              end
              epoch = allocate();
              map_enter(word[28:25], epoch);
              out = with_check({word[31:29], 1'b0, epoch, word[24:8], 8'h00});
              send(out);
              new_packet(KindConfig, 0);
              records = word[24:20];
              records_done = 0;
              crc_stored = crc32::step(32'hFFFF_FFFF, word);
              crc_sent = crc32::step(32'hFFFF_FFFF, out);
              parse = InGlobal;
            end else if (word[31:29] == TypeData) begin
              if (!map_find(word[28:25], epoch)) begin
                fail(ErrFormat, index, addr);
                return 1'b0;
              end
              out = with_check({word[31:29], 1'b0, epoch, word[24:8], 8'h00});
              send(out);
              frame_words = int'(word[24:16]) + 1;
              frames = word[15:8];
              new_packet(KindData, frames);
              frame = 0;
              position = 0;
              crc_sent = 32'hFFFF_FFFF;
              parse = frames == 0 ? InHeader : InPayload;
            end else begin
              fail(ErrFormat, index, addr);
              return 1'b0;
            end
          end
          InGlobal: begin
            if (word[31:16] != 16'h0000) begin
              mark();
              filler();
              fail(ErrFormat, index, addr);
              return 1'b0;
            end
            send(word);
            crc_stored = crc32::step(crc_stored, word);
            crc_sent = crc32::step(crc_sent, word);
            parse = records > 0 ? InRecord : InConfigCrc;
          end
          InRecord: begin
            if (retarget) begin
              out = {5'(tile), word[26:0]};
            end else if (word[31:27] != 5'(tile)) begin
              mark();
              filler();
              fail(ErrFormat, index, addr);
              return 1'b0;
            end else begin
              out = word;
            end
            send(out);
            crc_stored = crc32::step(crc_stored, word);
            crc_sent = crc32::step(crc_sent, out);
            records_done++;
            if (records_done == records) parse = InConfigCrc;
          end
          InConfigCrc: begin
            parse = InHeader;
            if (word != ~crc_stored) begin
              send(crc_sent);
              fail(ErrFlashData, index, addr);
              return 1'b0;
            end
            send(~crc_sent);
          end
          InPayload: begin
            send(word);
            crc_sent = crc32::step(crc_sent, word);
            position++;
            if (position == frame_words) parse = InFrameCrc;
          end
          InFrameCrc: begin
            send(word);
            if (word != ~crc_sent) begin
              mark();
              filler_after_frame();
              parse = InHeader;
              fail(ErrFlashData, index, addr);
              return 1'b0;
            end
            frame++;
            position = 0;
            crc_sent = 32'hFFFF_FFFF;
            parse = frame == frames ? InHeader : InPayload;
          end
          default: ;
        endcase
      end
      if (parse != InHeader) begin
        mark();
        filler();
        fail(ErrFormat, index, base + 4 * length);
        return 1'b0;
      end
      if (abort_here && abort.offset == int'(length)) begin
        fail(ErrAbort, index, '0);
        return 1'b0;
      end
      return 1'b1;
    endfunction

    // zero frames after a frame whose stored crc failed
    function void filler_after_frame();
      logic [31:0] state;
      for (int unsigned f = frame + 1; f < frames; f++) begin
        state = 32'hFFFF_FFFF;
        for (int unsigned w = 0; w < frame_words; w++) begin
          send('0);
          state = crc32::step(state, '0);
        end
        send(state);
      end
    endfunction

    function bit fetch(int unsigned index, logic [31:0] addr, output logic [31:0] word);
      logic [1:0] resp;
      resp = flash.resp(addr);
      word = flash.word(addr);
      if (resp == AxiRespSlvErr || resp == AxiRespDecErr) begin
        fail(resp == AxiRespSlvErr ? ErrAxiSlvErr : ErrAxiDecErr, index, addr);
        return 1'b0;
      end
      return 1'b1;
    endfunction

    function void error_sequence();
      reset_sequence();
    endfunction

    function logic [15:0] target(bit relative, logic [15:0] addr);
      logic [31:0] offset;
      offset = tile * cfg.stride;
      return relative ? addr + offset[15:0] : addr;
    endfunction

    // reads of a POLL until one matches or a mismatching read is answered POLL_TIMEOUT or more cycles
    // after the setup cycle of the first, returns 1 when the run goes on
    function bit timed_poll(int unsigned index, logic [15:0] where, logic [31:0] w0, logic [31:0] w1,
                            logic [31:0] w2);
      int unsigned first;
      int unsigned at;
      longint offset;
      logic [31:0] rdata;
      first = p.apb.size();
      forever begin
        at = p.apb.size();
        void'(apb(1'b0, where, '0, rdata));
        if ((rdata & w1) == (w2 & w1)) return 1'b1;
        // with no answer seen the run cannot go on as the port showed it, so the prediction ends here
        offset = at < obs.apb_answers.size() && first < obs.apb_starts.size() ?
            longint'(obs.apb_answers[at] - obs.apb_starts[first]) : -1;
        if (offset < 0 || offset >= longint'(cfg.poll_timeout)) begin
          p.poll_end_offset = offset;
          finish(w0[26] ? ResultNotRun : ResultFail, ErrNone, index, rdata);
          return 1'b0;
        end
      end
    endfunction

    // the program, returns when the run has ended
    function void run_program();
      logic [31:0] addr;
      logic [31:0] w0;
      logic [31:0] w1;
      logic [31:0] w2;
      logic [31:0] rdata;
      logic [15:0] where;
      apb_answer_e answer;
      apb_expect_t item;
      bit in_command;
      bit mismatch;
      int unsigned first;
      addr = {cfg.prog[31:2], 2'b00};
      for (int unsigned index = 0; ; index++) begin
        in_command = abort.stage == AbortInCommand && abort.index == index;
        if (abort.stage == AbortAtFetch && abort.index == index) begin
          fail(ErrAbort, index, '0);
          return;
        end
        if (index >= CommandLimit) begin
          fail(ErrFormat, index, addr);
          return;
        end
        if (!fetch(index, addr, w0)) return;
        p.cmd_opcode[index] = w0[31:28];
        p.cmd_first_packet[index] = pkt_kind.size();
        case (w0[31:28])
          OpEnd: begin
            finish(ResultPass, ErrNone, index, '0);
            return;
          end
          OpStream: begin
            if (!fetch(index, addr + 4, w1)) return;
            if (w1[1:0] != 2'b00) begin
              fail(ErrFormat, index, addr + 4);
              return;
            end
            first = pkt_kind.size();
            if (w0[19:0] != 0) begin
              if (w0[19:0] > 20'd4000) p.stream_words += w0[19:0];
              wait_command_begin();
              if (!rewrite(index, w0[19:0], w1, w0[27])) begin
                p.cmd_last_packet[index] = pkt_kind.size();
                return;
              end
              p.cmd_last_packet[index] = pkt_kind.size();
              p.stream_words += w0[19:0];
              begin
                error_e error;
                error = wait_outcome(first, pkt_kind.size());
                if (error != ErrNone) begin
                  fail(error, index, '0);
                  return;
                end
              end
            end else if (in_command) begin
              fail(ErrAbort, index, '0);
              return;
            end
            addr += 8;
          end
          OpWrite: begin
            if (!fetch(index, addr + 4, w1)) return;
            where = target(w0[27], w0[15:0]);
            answer = apb(1'b1, where, w1, rdata);
            if (answer != ApbOkay) begin
              fail(answer == ApbHang ? ErrApbTimeout : ErrApb, index, where);
              return;
            end
            if (in_command) begin
              fail(ErrAbort, index, '0);
              return;
            end
            addr += 8;
          end
          OpCheck: begin
            if (!fetch(index, addr + 4, w1)) return;
            if (!fetch(index, addr + 8, w2)) return;
            where = target(w0[27], w0[15:0]);
            answer = apb(1'b0, where, '0, rdata);
            if (answer != ApbOkay) begin
              fail(answer == ApbHang ? ErrApbTimeout : ErrApb, index, where);
              return;
            end
            if ((rdata & w1) != (w2 & w1)) begin
              finish(w0[26] ? ResultNotRun : ResultFail, ErrNone, index, rdata);
              return;
            end
            if (in_command) begin
              fail(ErrAbort, index, '0);
              return;
            end
            addr += 12;
          end
          OpPoll: begin
            if (!fetch(index, addr + 4, w1)) return;
            if (!fetch(index, addr + 8, w2)) return;
            where = target(w0[27], w0[15:0]);
            if (in_command) begin
              // reads up to the abort can be any number, none of them matching
              item.write = 1'b0;
              item.addr = where;
              item.wdata = '0;
              item.repeated = 1'b1;
              item.min_count = 0;
              p.apb.push_back(item);
              fail(ErrAbort, index, '0);
              return;
            end
            if (obs != null && !net.hang.exists(where) && !net.slverr.exists(where)) begin
              if (!timed_poll(index, where, w0, w1, w2)) return;
              addr += 12;
              continue;
            end
            mismatch = 1'b1;
            while (net.scripted(where) && !net.hang.exists(where) && !net.slverr.exists(where)) begin
              answer = apb(1'b0, where, '0, rdata);
              if ((rdata & w1) == (w2 & w1)) begin
                mismatch = 1'b0;
                break;
              end
            end
            if (mismatch) begin
              if (net.hang.exists(where) || net.slverr.exists(where)) begin
                answer = apb(1'b0, where, '0, rdata);
                fail(answer == ApbHang ? ErrApbTimeout : ErrApb, index, where);
                return;
              end
              rdata = net.peek(where);
              if ((rdata & w1) != (w2 & w1)) begin
                item.write = 1'b0;
                item.addr = where;
                item.wdata = '0;
                item.repeated = 1'b1;
                item.min_count = 1;
                p.apb.push_back(item);
                finish(w0[26] ? ResultNotRun : ResultFail, ErrNone, index, rdata);
                return;
              end
              answer = apb(1'b0, where, '0, rdata);
            end
            addr += 12;
          end
          OpWait: begin
            p.wait_ticks += w0[23:0];
            if (in_command) begin
              fail(ErrAbort, index, '0);
              return;
            end
            addr += 4;
          end
          default: begin
            fail(ErrFormat, index, addr);
            return;
          end
        endcase
      end
    endfunction

    // The whole run. Without an observation the return waits follow the stand-in's faults alone and a POLL
    // that never matches may read any number of times, which serves a prediction made before the run.
    function sched_prediction predict(int unsigned tile, run_config_t cfg, sched_net_plan net,
                                      abort_point_t abort, logic [15:0] run_number = 16'd1, sched_observation obs = null,
                                      int unsigned timing_choice = 0);
      logic [31:0] value;
      apb_answer_e answer;
      error_e error;
      this.tile = tile;
      this.cfg = cfg;
      this.net = net;
      this.abort = abort;
      this.run_number = run_number;
      this.obs = obs;
      this.timing_choice = timing_choice;
      back = new(run_number);
      back_at = 0;
      p = new();
      ended = 1'b0;
      marked = 1'b0;
      pkt_kind.delete();
      pkt_frames.delete();
      parse = InHeader;

      // run start
      answer = apb(1'b0, cfg.epoch_addr, '0, value);
      if (answer != ApbOkay) begin
        fail(answer == ApbHang ? ErrApbTimeout : ErrApb, RunStartIndex, cfg.epoch_addr);
        setup_epochs('0);
        error_sequence();
        p.packets = pkt_kind.size();
        return p;
      end
      setup_epochs(value);
      if (abort.stage == AbortAfterEpoch) begin
        fail(ErrAbort, RunStartIndex, '0);
        error_sequence();
        p.packets = pkt_kind.size();
        return p;
      end

      // reset sequence
      reset_sequence();
      error = wait_outcome(0, pkt_kind.size());
      p.reset_waited = obs != null;
      p.marker_seen = back.marked;
      if (error != ErrNone) fail(error, RunStartIndex, '0);
      else if (abort.stage == AbortAfterReset) fail(ErrAbort, RunStartIndex, '0);
      if (!ended) run_program();
      if (p.has_error) error_sequence();
      p.packets = pkt_kind.size();
      p.ignored_words = back.ignored;
      return p;
    endfunction
  endclass

  // register file and scheduler state
  class sched_state;
    int unsigned num_tiles;
    bit ctrl_enable;
    logic [IrqW-1:0] irq_status;
    logic [IrqW-1:0] irq_en;
    logic [15:0] prescale;
    logic [15:0] grace;
    logic [15:0] stride;
    logic [15:0] epoch_addr;
    logic [23:0] return_timeout;
    logic [23:0] poll_timeout;
    logic [15:0] apb_timeout;
    logic [31:0] prog[MaxTiles];
    logic [23:0] period[MaxTiles];
    bit tile_enable[MaxTiles];
    logic [7:0] result_reg[MaxTiles];
    bit run_now[MaxTiles];
    bit run_now_unsure[MaxTiles];
    bit hold[MaxTiles];
    bit overdue[MaxTiles];
    bit due[MaxTiles];
    longint unsigned countdown[MaxTiles];
    longint unsigned grace_count[MaxTiles];
    bit overdue_fired[MaxTiles];
    logic [15:0] run_cnt;
    logic [15:0] pass_cnt;
    logic [15:0] fail_cnt;
    logic [15:0] not_run_cnt;
    logic [15:0] error_cnt;
    logic [15:0] overdue_cnt;
    logic [15:0] log_count;
    int unsigned log_kept;
    logic [31:0] log_a[LogEntries];
    logic [31:0] log_b[LogEntries];
    bit stopped;
    bit busy;
    int unsigned last_pick;
    int unsigned status_tile;

    function new(int unsigned num_tiles);
      this.num_tiles = num_tiles;
      reset();
    endfunction

    function void reset();
      ctrl_enable = 1'b0;
      irq_status = '0;
      irq_en = '0;
      prescale = 16'h018F;
      grace = 16'h0010;
      stride = 16'h0100;
      epoch_addr = 16'h001C;
      return_timeout = 24'h01_0000;
      poll_timeout = 24'h10_0000;
      apb_timeout = 16'h0400;
      for (int t = 0; t < MaxTiles; t++) begin
        prog[t] = '0;
        period[t] = '0;
        tile_enable[t] = 1'b0;
        result_reg[t] = '0;
        run_now[t] = 1'b0;
        run_now_unsure[t] = 1'b0;
        hold[t] = 1'b0;
        overdue[t] = 1'b0;
        due[t] = 1'b0;
        countdown[t] = 0;
        grace_count[t] = 0;
        overdue_fired[t] = 1'b0;
      end
      run_cnt = '0;
      pass_cnt = '0;
      fail_cnt = '0;
      not_run_cnt = '0;
      error_cnt = '0;
      overdue_cnt = '0;
      log_count = '0;
      log_kept = 0;
      for (int n = 0; n < LogEntries; n++) begin
        log_a[n] = '0;
        log_b[n] = '0;
      end
      stopped = 1'b0;
      busy = 1'b0;
      last_pick = num_tiles - 1;
      status_tile = 0;
    endfunction

    function logic [15:0] bump(logic [15:0] count);
      return count == 16'hFFFF ? count : count + 16'd1;
    endfunction

    function logic [31:0] mask_of(bit bits[MaxTiles]);
      logic [31:0] value;
      value = '0;
      for (int t = 0; t < num_tiles; t++) value[t] = bits[t];
      return value;
    endfunction

    // 1 when the address is a register of this configuration
    function bit mapped(logic [11:0] addr);
      int unsigned window;
      if (addr[1:0] != 2'b00) return 1'b0;
      if (addr <= RegLogCount) return 1'b1;
      if (addr >= RegLogBase && addr < RegLogBase + 8 * LogEntries) return 1'b1;
      if (addr >= RegTileBase) begin
        window = (addr - RegTileBase) / TileWindowBytes;
        return window < num_tiles;
      end
      return 1'b0;
    endfunction

    function run_config_t run_config(int unsigned tile);
      run_config_t cfg;
      cfg.prog = prog[tile];
      cfg.stride = stride;
      cfg.epoch_addr = epoch_addr;
      cfg.return_timeout = return_timeout;
      cfg.poll_timeout = poll_timeout;
      cfg.apb_timeout = apb_timeout;
      return cfg;
    endfunction

    function logic [31:0] read(logic [11:0] addr);
      int unsigned tile;
      int unsigned entry;
      if (!mapped(addr)) return '0;
      if (addr >= RegTileBase) begin
        tile = (addr - RegTileBase) / TileWindowBytes;
        case (addr[3:0])
          TileProg: return {prog[tile][31:2], 2'b00};
          TilePeriod: return {8'h00, period[tile]};
          TileCtrl: return {31'h0, tile_enable[tile]};
          default: return {24'h0, result_reg[tile]};
        endcase
      end
      if (addr >= RegLogBase) begin
        entry = (addr - RegLogBase) / 8;
        return addr[2] ? log_b[entry] : log_a[entry];
      end
      case (addr)
        RegId: return {IdCode, IdVersion, 8'(num_tiles)};
        RegCtrl: return {31'h0, ctrl_enable};
        RegStatus: return {19'h0, 5'(status_tile), 4'h0, 2'b00, stopped, busy};
        RegIrqStatus: return {28'h0, irq_status};
        RegIrqEnable: return {28'h0, irq_en};
        RegPrescale: return {16'h0, prescale};
        RegGrace: return {16'h0, grace};
        RegTileStride: return {16'h0, stride};
        RegEpochAddr: return {16'h0, epoch_addr};
        RegReturnTimeout: return {8'h0, return_timeout};
        RegPollTimeout: return {8'h0, poll_timeout};
        RegApbTimeout: return {16'h0, apb_timeout};
        RegRunNow: return mask_of(run_now);
        RegHold: return mask_of(hold);
        RegOverdue: return mask_of(overdue);
        RegDue: return mask_of(due);
        RegRunCount: return {16'h0, run_cnt};
        RegPassCount: return {16'h0, pass_cnt};
        RegFailCount: return {16'h0, fail_cnt};
        RegNotRunCount: return {16'h0, not_run_cnt};
        RegErrorCount: return {16'h0, error_cnt};
        RegOverdueCount: return {16'h0, overdue_cnt};
        RegLogCount: return {13'h0, 3'(log_kept), log_count};
        default: return '0;
      endcase
    endfunction

    function void write(logic [11:0] addr, logic [31:0] data);
      int unsigned tile;
      if (!mapped(addr)) return;
      if (addr >= RegTileBase) begin
        tile = (addr - RegTileBase) / TileWindowBytes;
        case (addr[3:0])
          TileProg: prog[tile] = {data[31:2], 2'b00};
          TilePeriod: period[tile] = data[23:0];
          TileCtrl: begin
            if (data[0] && !tile_enable[tile]) begin
              countdown[tile] = period[tile];
              due[tile] = 1'b0;
              grace_count[tile] = 0;
              overdue_fired[tile] = 1'b0;
            end
            if (!data[0]) begin
              due[tile] = 1'b0;
              grace_count[tile] = 0;
              overdue_fired[tile] = 1'b0;
            end
            tile_enable[tile] = data[0];
          end
          default: ;
        endcase
        return;
      end
      case (addr)
        RegCtrl: begin
          ctrl_enable = data[CtrlEnableBit];
          if (data[CtrlCounterClearBit]) begin
            run_cnt = '0;
            pass_cnt = '0;
            fail_cnt = '0;
            not_run_cnt = '0;
            error_cnt = '0;
            overdue_cnt = '0;
          end
          if (data[CtrlLogClearBit]) begin
            log_count = '0;
            log_kept = 0;
            for (int n = 0; n < LogEntries; n++) begin
              log_a[n] = '0;
              log_b[n] = '0;
            end
          end
        end
        RegStatus: if (data[1]) stopped = 1'b0;
        RegIrqStatus: irq_status = irq_status & ~data[IrqW-1:0];
        RegIrqEnable: irq_en = data[IrqW-1:0];
        RegPrescale: prescale = data[15:0];
        RegGrace: grace = data[15:0];
        RegTileStride: stride = data[15:0];
        RegEpochAddr: epoch_addr = data[15:0];
        RegReturnTimeout: return_timeout = data[23:0];
        RegPollTimeout: poll_timeout = data[23:0];
        RegApbTimeout: apb_timeout = data[15:0];
        RegRunNow: for (int t = 0; t < num_tiles; t++) if (data[t]) run_now[t] = 1'b1;
        RegHold: for (int t = 0; t < num_tiles; t++) if (data[t]) hold[t] = 1'b0;
        RegOverdue: for (int t = 0; t < num_tiles; t++) if (data[t]) overdue[t] = 1'b0;
        default: ;
      endcase
    endfunction

    function bit irq();
      return |(irq_status & irq_en);
    endfunction

    function void tick_tile(int t);
      if (!ctrl_enable || !tile_enable[t]) return;
      if (due[t]) begin
        grace_count[t]++;
        if (grace_count[t] > grace && !overdue_fired[t]) begin
          overdue_fired[t] = 1'b1;
          overdue[t] = 1'b1;
          overdue_cnt = bump(overdue_cnt);
          irq_status[IrqOverdueBit] = 1'b1;
        end
      end else if (countdown[t] == 0) begin
        due[t] = 1'b1;
        grace_count[t] = 0;
      end else begin
        countdown[t]--;
      end
    endfunction

    function void tick();
      for (int t = 0; t < num_tiles; t++) tick_tile(t);
    endfunction

    // a pick known only some ticks after it was made
    function void take_pick_late(int unsigned tile, int unsigned ticks_since, logic [23:0] period_at_pick,
                                 bit enable_at_pick);
      take_pick(tile);
      if (enable_at_pick && tile_enable[tile]) countdown[tile] = period_at_pick;
      repeat (ticks_since) tick_tile(tile);
    endfunction

    // a tick at the edge of a pick does not count the picked tile's grace
    function void undo_overdue(int unsigned tile, sched_state earlier);
      if (earlier == null || earlier.overdue_fired[tile] || !overdue_fired[tile]) return;
      overdue[tile] = earlier.overdue[tile];
      if (overdue_cnt != 16'hFFFF) overdue_cnt--;
      if (overdue_cnt == earlier.overdue_cnt) irq_status[IrqOverdueBit] = earlier.irq_status[IrqOverdueBit];
    endfunction

    // every tile that may be picked when the idle inputs in maybe_idle are unknown
    function void pick_options(logic [MaxTiles-1:0] sure_idle, logic [MaxTiles-1:0] maybe_idle, ref int options[$]);
      logic [MaxTiles-1:0] run_now_sure;
      logic [MaxTiles-1:0] run_now_maybe;
      logic [MaxTiles-1:0] due_sure;
      logic [MaxTiles-1:0] due_maybe;
      int unsigned t;
      if (busy || stopped) return;
      run_now_sure = '0;
      run_now_maybe = '0;
      due_sure = '0;
      due_maybe = '0;
      for (int i = 0; i < num_tiles; i++) begin
        run_now_sure[i] = run_now[i] && sure_idle[i] && !hold[i];
        run_now_maybe[i] = (run_now[i] || run_now_unsure[i]) && (sure_idle[i] || maybe_idle[i]) && !hold[i];
        due_sure[i] = ctrl_enable && due[i] && sure_idle[i] && !hold[i];
        due_maybe[i] = ctrl_enable && due[i] && (sure_idle[i] || maybe_idle[i]) && !hold[i];
      end
      for (int k = 1; k <= num_tiles; k++) begin
        t = (last_pick + k) % num_tiles;
        if (run_now_maybe[t] && !(t inside {options})) options.push_back(t);
        if (run_now_sure[t]) break;
      end
      if (run_now_sure != 0) return;
      for (int k = 1; k <= num_tiles; k++) begin
        t = (last_pick + k) % num_tiles;
        if (due_maybe[t] && !(t inside {options})) options.push_back(t);
        if (due_sure[t]) break;
      end
    endfunction

    function void take_pick(int unsigned tile);
      run_now[tile] = 1'b0;
      run_now_unsure[tile] = 1'b0;
      due[tile] = 1'b0;
      grace_count[tile] = 0;
      overdue_fired[tile] = 1'b0;
      if (tile_enable[tile]) countdown[tile] = period[tile];
      last_pick = tile;
      busy = 1'b1;
      status_tile = tile;
    endfunction

    function void finish(run_result_t r);
      log_word_t entry;
      busy = 1'b0;
      status_tile = r.tile;
      result_reg[r.tile] = {r.error, 1'b0, r.result};
      run_cnt = bump(run_cnt);
      case (r.result)
        ResultPass: pass_cnt = bump(pass_cnt);
        ResultFail: fail_cnt = bump(fail_cnt);
        ResultNotRun: not_run_cnt = bump(not_run_cnt);
        default: error_cnt = bump(error_cnt);
      endcase
      if (r.result != ResultPass) begin
        entry = '0;
        entry.tile = r.tile;
        entry.result = r.result;
        entry.error = r.error;
        entry.index = r.index;
        if (log_kept < LogEntries) begin
          log_a[log_kept] = entry;
          log_b[log_kept] = r.value;
          log_kept++;
        end
        log_count = bump(log_count);
        case (r.result)
          ResultFail: irq_status[IrqFailBit] = 1'b1;
          ResultNotRun: irq_status[IrqNotRunBit] = 1'b1;
          default: irq_status[IrqErrorBit] = 1'b1;
        endcase
      end
      if (r.result == ResultError) begin
        hold[r.tile] = 1'b1;
        if (r.error == ErrApbTimeout) stopped = 1'b1;
      end
    endfunction

    function sched_state copy();
      sched_state other;
      other = new(num_tiles);
      other.ctrl_enable = ctrl_enable;
      other.irq_status = irq_status;
      other.irq_en = irq_en;
      other.prescale = prescale;
      other.grace = grace;
      other.stride = stride;
      other.epoch_addr = epoch_addr;
      other.return_timeout = return_timeout;
      other.poll_timeout = poll_timeout;
      other.apb_timeout = apb_timeout;
      other.prog = prog;
      other.period = period;
      other.tile_enable = tile_enable;
      other.result_reg = result_reg;
      other.run_now = run_now;
      other.run_now_unsure = run_now_unsure;
      other.hold = hold;
      other.overdue = overdue;
      other.due = due;
      other.countdown = countdown;
      other.grace_count = grace_count;
      other.overdue_fired = overdue_fired;
      other.run_cnt = run_cnt;
      other.pass_cnt = pass_cnt;
      other.fail_cnt = fail_cnt;
      other.not_run_cnt = not_run_cnt;
      other.error_cnt = error_cnt;
      other.overdue_cnt = overdue_cnt;
      other.log_count = log_count;
      other.log_kept = log_kept;
      other.log_a = log_a;
      other.log_b = log_b;
      other.stopped = stopped;
      other.busy = busy;
      other.last_pick = last_pick;
      other.status_tile = status_tile;
      return other;
    endfunction
  endclass

  // image and program builders
  class sched_image;
    logic [31:0] words[$];

    function void sync();
      words.push_back(SyncCode);
    endfunction

    function void config_packet(logic [3:0] epoch, logic [31:0] records[$], logic [31:0] global_word = 32'h0000_0007);
      logic [31:0] covered[$];
      covered.push_back(config_header(epoch, records.size()));
      covered.push_back(global_word);
      foreach (records[i]) covered.push_back(records[i]);
      foreach (covered[i]) words.push_back(covered[i]);
      words.push_back(crc32::of(covered));
    endfunction

    function void data_packet(logic [3:0] epoch, int unsigned frame_words, logic [31:0] payload[$]);
      int unsigned frames;
      logic [31:0] frame_q[$];
      frames = payload.size() / frame_words;
      words.push_back(data_header(epoch, frame_words, frames));
      for (int unsigned f = 0; f < frames; f++) begin
        frame_q.delete();
        for (int unsigned w = 0; w < frame_words; w++) frame_q.push_back(payload[f*frame_words+w]);
        foreach (frame_q[i]) words.push_back(frame_q[i]);
        words.push_back(crc32::of(frame_q));
      end
    endfunction
  endclass

  class sched_program;
    logic [31:0] words[$];

    function void end_cmd();
      words.push_back({4'(OpEnd), 28'h0});
    endfunction

    function void stream(int unsigned length, logic [31:0] image, bit retarget = 1'b0);
      words.push_back({4'(OpStream), retarget, 7'h0, 20'(length)});
      words.push_back(image);
    endfunction

    function void write(logic [15:0] addr, logic [31:0] value, bit relative = 1'b0);
      words.push_back({4'(OpWrite), relative, 11'h0, addr});
      words.push_back(value);
    endfunction

    function void check(logic [15:0] addr, logic [31:0] mask, logic [31:0] expected, bit relative = 1'b0,
                        bit not_run = 1'b0);
      words.push_back({4'(OpCheck), relative, not_run, 10'h0, addr});
      words.push_back(mask);
      words.push_back(expected);
    endfunction

    function void poll(logic [15:0] addr, logic [31:0] mask, logic [31:0] expected, bit relative = 1'b0,
                       bit not_run = 1'b0);
      words.push_back({4'(OpPoll), relative, not_run, 10'h0, addr});
      words.push_back(mask);
      words.push_back(expected);
    endfunction

    function void wait_ticks(int unsigned ticks);
      words.push_back({4'(OpWait), 4'h0, 24'(ticks)});
    endfunction

    function void raw(logic [31:0] word);
      words.push_back(word);
    endfunction
  endclass

endpackage

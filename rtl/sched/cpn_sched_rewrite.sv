`include "cpn_assert.svh"

module cpn_sched_rewrite
  import cpn_pkg::*;
  import cpn_sched_pkg::*;
(
  input  logic               clk_i,
  input  logic               rst_ni,

  // run setup
  input  logic               start_i,
  input  logic [TileIdW-1:0] tile_i,
  input  logic [RunNumberW-1:0] run_i,
  /* verilator lint_off UNUSEDSIGNAL */  // only the epoch fields of EPOCH
  input  logic [WordW-1:0]   epoch_i,
  /* verilator lint_on UNUSEDSIGNAL */

  // operation
  input  logic               cmd_valid_i,
  input  rw_cmd_t            cmd_i,
  output logic               cmd_ready_o,
  input  logic               abort_i,
  output logic               done_o,
  output rw_status_t         status_o,

  // image words
  input  logic               word_valid_i,
  /* verilator lint_off UNUSEDSIGNAL */  // the image ends by the operation's length
  input  dma_word_t          word_i,
  /* verilator lint_on UNUSEDSIGNAL */
  output logic               word_ready_o,

  // stream out
  output logic [WordW-1:0]   out_data_o,
  output logic               out_valid_o,
  input  logic               out_ready_i,
  output pkt_count_t         sent_o
);

  localparam int unsigned EpochLsb = 25;
  localparam int unsigned TypeLsb = 29;
  localparam int unsigned SourceBit = EpochLsb + EpochW - 1;
  localparam int unsigned NodeLsb = WordW - NodeIdW;
  localparam int unsigned RecordsLsb = 20;
  localparam int unsigned FrameLenLsb = 16;
  localparam int unsigned FrameCountLsb = CheckW;
  localparam int unsigned ResetWords = 5;
  localparam int unsigned StepW = $clog2(ResetWords);
  localparam int unsigned MapEntries = 2;

  localparam check_matrix_t CheckMatrix = header_check_matrix();
  localparam logic [CheckInW-1:0] EpochMask = CheckInW'({EpochW{1'b1}}) << (EpochLsb - CheckW);

  typedef logic [StreamEpochW-1:0] stream_epoch_t;

  typedef enum logic [2:0] {
    StateIdle,
    StateStream,
    StateReset,
    StateFill,
    StateDrain
  } state_e;

  typedef enum logic [2:0] {
    SecIdle,
    SecGlobal,
    SecRecord,
    SecCfgCrc,
    SecPayload,
    SecDataCrc
  } section_e;

  typedef enum logic [2:0] {
    WordSync,
    WordHeader,
    WordGlobal,
    WordRecord,
    WordCfgCrc,
    WordPayload,
    WordDataCrc
  } word_class_e;

  typedef enum logic [1:0] {
    SendWord,
    SendCrc,
    SendCrcInverted
  } send_e;

  // position in the packet after a word
  typedef struct packed {
    section_e                section;
    logic                    sof;
    logic [RecordCountW-1:0] records;
    logic [FrameLenW-1:0]    words;
    logic [FrameCountW-1:0]  frames;
    logic [FrameLenW-1:0]    frame_len_m1;
  } parse_t;

  localparam parse_t ParseIdle = '{section: SecIdle, default: '0};

  typedef struct packed {
    logic                  gen;
    logic                  filler;
    logic [1:0]            resp;
    logic [FlashAddrW-1:0] addr;
    logic [WordW-1:0]      data;
  } in_word_t;

  typedef struct packed {
    in_word_t    word;
    word_class_e cls;
    logic        sof;
    parse_t      after;
  } b_word_t;

  typedef struct packed {
    b_word_t           base;
    logic [CheckW-1:0] check_stored;
    logic [CheckW-1:0] check_base;
    logic              crc_match;
    logic              map_hit;
    stream_epoch_t     map_epoch;
    logic              node_match;
  } c_word_t;

  typedef struct packed {
    logic                  gen;
    logic                  filler;
    error_e                err;
    logic [FlashAddrW-1:0] addr;
    word_class_e           cls;
    logic                  sof;
    parse_t                after;
    logic [EpochW-1:0]     key;
    logic [WordW-1:0]      data;
  } d_word_t;

  typedef struct packed {
    word_class_e      cls;
    logic             sof;
    send_e            send;
    logic             bad;
    logic             filler;
    logic [WordW-1:0] data;
  } f_word_t;

  // the tags ride along for the sent counts and the output checks
  typedef struct packed {
    beat_kind_e       kind;
    logic             bad;
    logic             filler;
    logic [WordW-1:0] data;
  } out_beat_t;

  function automatic logic [CheckW-1:0] epoch_check(input logic [EpochW-1:0] epoch);
    logic [CheckInW-1:0] bits;
    logic [CheckW-1:0]   code;
    bits = CheckInW'(epoch) << (EpochLsb - CheckW);
    for (int unsigned i = 0; i < CheckW; i++) begin
      code[i] = ^(bits & CheckMatrix[i]);
    end
    return code;
  endfunction

  function automatic stream_epoch_t skip_past(input stream_epoch_t epoch,
                                              input logic [MapEntries-1:0] skip_valid,
                                              input stream_epoch_t [MapEntries-1:0] skip);
    stream_epoch_t next;
    next = epoch;
    for (int unsigned n = 0; n < MapEntries; n++) begin
      if ((skip_valid[0] && next == skip[0]) || (skip_valid[1] && next == skip[1])) begin
        next = next + 1'b1;
      end
    end
    return next;
  endfunction

  // run state
  logic [TileIdW-1:0]                    tile_q;
  logic                                  retarget_q;
  logic [MapEntries-1:0]                 skip_valid_q;
  stream_epoch_t [MapEntries-1:0]        skip_q;
  stream_epoch_t                         alloc_q;
  stream_epoch_t                         last_alloc_q;
  logic                                  allocated_q;
  logic [MapEntries-1:0]                 map_valid_q;
  logic [MapEntries-1:0][EpochW-1:0]     map_key_q;
  stream_epoch_t [MapEntries-1:0]        map_value_q;
  logic                                  map_newest_q;

  // operation state
  state_e                                state_q;
  state_e                                state_d;
  logic                                  abort_q;
  logic                                  take_q;
  logic [DmaLenW-1:0]                    count_q;
  logic                                  count_zero_q;
  logic                                  count_one_q;
  logic [FlashAddrW-1:0]                 addr_q;
  logic [FlashAddrW-1:0]                 addr_plus_q;
  logic                                  more;
  logic [FlashAddrW-1:0]                 take_addr;
  logic [StepW-1:0]                      step_q;
  rw_status_t                            status_q;
  parse_t                                parse_q;
  parse_t                                parse_next;

  // pipeline
  logic                                  advance;
  logic                                  a_valid_q;
  in_word_t                              a_q;
  word_class_e                           a_cls;
  logic                                  a_sof;
  logic                                  b_valid_q;
  b_word_t                               b_q;
  logic                                  c_valid_q;
  c_word_t                               c_q;
  logic                                  d_valid_q;
  d_word_t                               d_q;
  logic                                  f_valid_q;
  f_word_t                               f_q;

  logic                                  op_start;
  logic                                  take_word;
  logic                                  inject;
  in_word_t                              inject_word;
  logic                                  pipe_busy;
  logic                                  all_empty;
  logic                                  fill_more;
  logic                                  stream_end;

  // operation control

  assign op_start = cmd_valid_i && cmd_ready_o;

  // The image count and address step one cycle after each word taken, so
  // their adders do not sit behind the skid buffer's ready.
  assign more = !count_zero_q && !(count_one_q && take_q);
  assign take_addr = take_q ? addr_plus_q : addr_q;

  assign cmd_ready_o = (state_q == StateIdle);
  assign pipe_busy = a_valid_q || b_valid_q || c_valid_q || d_valid_q;
  assign all_empty = !pipe_busy && !f_valid_q && !out_valid_o;
  assign fill_more = (a_valid_q ? parse_next.section : parse_q.section) != SecIdle;
  assign stream_end = (state_q == StateStream) && (!more || abort_q) && !pipe_busy;

  logic d_error;
  logic d_drop;
  logic commit_error;

  assign d_error = (d_q.err != ErrNone);
  assign d_drop = d_error && (d_q.cls == WordSync || d_q.cls == WordHeader);
  assign commit_error = advance && d_valid_q && d_error;

  assign word_ready_o = advance && (state_q == StateStream) && !abort_q && more
      && !(d_valid_q && d_error);
  assign take_word = word_valid_i && word_ready_o;

  always_comb begin
    state_d = state_q;
    inject = 1'b0;
    unique case (state_q)
      StateIdle: begin
        if (op_start) begin
          state_d = (cmd_i.op == RwOpStream) ? StateStream : StateReset;
        end
      end
      StateReset: begin
        if (advance) begin
          inject = 1'b1;
          if (step_q == StepW'(ResetWords - 1)) begin
            state_d = StateDrain;
          end
        end
      end
      StateStream: begin
        if (commit_error) begin
          state_d = StateFill;
        end else if (stream_end) begin
          state_d = (more || parse_q.section != SecIdle) ? StateFill : StateDrain;
        end
      end
      StateFill: begin
        if (!fill_more) begin
          state_d = StateDrain;
        end else if (advance) begin
          inject = 1'b1;
        end
      end
      StateDrain: begin
        if (all_empty) begin
          state_d = StateIdle;
        end
      end
      default: state_d = StateIdle;
    endcase
  end

  always_comb begin
    inject_word = '0;
    inject_word.gen = 1'b1;
    inject_word.filler = (state_q == StateFill);
    if (state_q == StateReset) begin
      unique case (step_q)
        StepW'(0): inject_word.data = SyncWord;
        StepW'(1): inject_word.data = {PktConfig, {TypeLsb{1'b0}}};
        StepW'(2): inject_word.data = {run_i, {(WordW - RunNumberW){1'b0}}};
        StepW'(4): inject_word.data = {PktData, {TypeLsb{1'b0}}};
        default:   inject_word.data = '0;
      endcase
    end
  end

  assign done_o = (state_q == StateDrain) && all_empty;
  assign status_o = status_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= StateIdle;
      abort_q <= 1'b0;
      take_q <= 1'b0;
      count_q <= '0;
      count_zero_q <= 1'b1;
      count_one_q <= 1'b0;
      addr_q <= '0;
      addr_plus_q <= '0;
      step_q <= '0;
      retarget_q <= 1'b0;
      status_q <= '{error: ErrNone, addr: '0};
    end else begin
      state_q <= state_d;

      if (op_start) begin
        abort_q <= 1'b0;
        take_q <= 1'b0;
        count_q <= cmd_i.length;
        count_zero_q <= (cmd_i.op != RwOpStream) || (cmd_i.length == '0);
        count_one_q <= (cmd_i.op == RwOpStream) && (cmd_i.length == DmaLenW'(1));
        addr_q <= cmd_i.base;
        addr_plus_q <= cmd_i.base + FlashAddrW'(WordW / 8);
        step_q <= '0;
        retarget_q <= cmd_i.retarget;
      end else begin
        if (abort_i && state_q == StateStream) begin
          abort_q <= 1'b1;
        end
        take_q <= take_word;
        if (take_q) begin
          count_q <= count_q - 1'b1;
          count_zero_q <= count_one_q;
          count_one_q <= (count_q == DmaLenW'(2));
          addr_q <= addr_plus_q;
          addr_plus_q <= addr_plus_q + FlashAddrW'(WordW / 8);
        end
        if (state_q == StateReset && advance) begin
          step_q <= step_q + 1'b1;
        end
      end

      // first error of the operation
      if (op_start) begin
        status_q <= '{error: ErrNone, addr: '0};
      end else if (commit_error) begin
        status_q <= '{error: d_q.err, addr: d_q.addr};
      end else if (stream_end && more) begin
        status_q <= '{error: ErrAbort, addr: '0};
      end else if (stream_end && parse_q.section != SecIdle) begin
        status_q <= '{error: ErrFormat, addr: addr_q};
      end
    end
  end

  // epochs

  stream_epoch_t                  start_last;
  stream_epoch_t                  start_next;
  logic [MapEntries-1:0]          start_skip_valid;
  stream_epoch_t [MapEntries-1:0] start_skip;
  logic                           d_alloc;

  assign start_skip_valid[0] = epoch_i[EpochActiveValidBit]
      && !epoch_i[EpochActiveLsb + StreamEpochW];
  assign start_skip_valid[1] = epoch_i[EpochPendingValidBit]
      && !epoch_i[EpochPendingLsb + StreamEpochW];
  assign start_skip[0] = epoch_i[EpochActiveLsb +: StreamEpochW];
  assign start_skip[1] = epoch_i[EpochPendingLsb +: StreamEpochW];

  // A run continues after the last epoch of the run before, whose words can
  // still be queued in the network behind what EPOCH shows.
  assign start_last = allocated_q ? last_alloc_q : epoch_i[EpochActiveLsb +: StreamEpochW];
  assign start_next = skip_past(start_last + 1'b1, start_skip_valid, start_skip);

  assign d_alloc = advance && d_valid_q && !d_error && d_q.cls == WordHeader
      && d_q.data[WordW-1:TypeLsb] == PktConfig;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tile_q <= '0;
      skip_valid_q <= '0;
      skip_q <= '0;
      alloc_q <= '0;
      last_alloc_q <= '0;
      allocated_q <= 1'b0;
      map_valid_q <= '0;
      map_key_q <= '0;
      map_value_q <= '0;
      map_newest_q <= 1'b0;
    end else if (start_i) begin
      tile_q <= tile_i;
      skip_valid_q <= start_skip_valid;
      skip_q <= start_skip;
      alloc_q <= start_next;
      map_valid_q <= '0;
    end else if (d_alloc) begin
      alloc_q <= skip_past(alloc_q + 1'b1, skip_valid_q, skip_q);
      last_alloc_q <= alloc_q;
      allocated_q <= 1'b1;
      if (!d_q.gen) begin
        map_valid_q[!map_newest_q] <= 1'b1;
        map_key_q[!map_newest_q] <= d_q.key;
        map_value_q[!map_newest_q] <= alloc_q;
        map_newest_q <= !map_newest_q;
      end
    end
  end

  // stage a: input word and packet parser

  always_comb begin
    pkt_type_e                a_type;
    logic [RecordCountW-1:0]  a_records;
    logic [FrameLenW-1:0]     a_frame_len;
    logic [FrameCountW-1:0]   a_frames;
    a_type = pkt_type_e'(a_q.data[WordW-1:TypeLsb]);
    a_records = a_q.data[RecordsLsb+:RecordCountW];
    a_frame_len = a_q.data[FrameLenLsb+:FrameLenW];
    a_frames = a_q.data[FrameCountLsb+:FrameCountW];
    a_cls = WordPayload;
    a_sof = 1'b0;
    parse_next = parse_q;
    unique case (parse_q.section)
      SecIdle: begin
        if (a_q.data == SyncWord) begin
          a_cls = WordSync;
        end else begin
          a_cls = WordHeader;
          if (a_type == PktConfig) begin
            parse_next.section = SecGlobal;
            parse_next.records = a_records;
          end else if (a_type == PktData && a_frames != '0) begin
            parse_next.section = SecPayload;
            parse_next.sof = 1'b1;
            parse_next.words = a_frame_len;
            parse_next.frame_len_m1 = a_frame_len;
            parse_next.frames = a_frames - 1'b1;
          end
        end
      end
      SecGlobal: begin
        a_cls = WordGlobal;
        parse_next.section = (parse_q.records != '0) ? SecRecord : SecCfgCrc;
      end
      SecRecord: begin
        a_cls = WordRecord;
        parse_next.records = parse_q.records - 1'b1;
        if (parse_q.records == RecordCountW'(1)) begin
          parse_next.section = SecCfgCrc;
        end
      end
      SecCfgCrc: begin
        a_cls = WordCfgCrc;
        parse_next.section = SecIdle;
      end
      SecPayload: begin
        a_cls = WordPayload;
        a_sof = parse_q.sof;
        parse_next.sof = 1'b0;
        parse_next.words = parse_q.words - 1'b1;
        if (parse_q.words == '0) begin
          parse_next.section = SecDataCrc;
        end
      end
      SecDataCrc: begin
        a_cls = WordDataCrc;
        if (parse_q.frames == '0) begin
          parse_next.section = SecIdle;
        end else begin
          parse_next.section = SecPayload;
          parse_next.sof = 1'b1;
          parse_next.words = parse_q.frame_len_m1;
          parse_next.frames = parse_q.frames - 1'b1;
        end
      end
      default: parse_next = ParseIdle;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      parse_q <= ParseIdle;
    end else if (commit_error) begin
      parse_q <= d_drop ? ParseIdle : d_q.after;
    end else if (op_start) begin
      parse_q <= ParseIdle;
    end else if (advance && a_valid_q) begin
      parse_q <= parse_next;
    end
  end

  // stage b: check codes, stored crc, epoch map, node

  logic [CheckW-1:0] b_check_stored;
  logic [CheckW-1:0] b_check_base;
  logic [WordW-1:0]  check_crc_q;
  logic [WordW-1:0]  b_crc_next;
  logic              b_crc_covered;
  logic              b_crc_init;
  logic [EpochW-1:0] b_epoch;
  logic [MapEntries-1:0] b_map_match;

  for (genvar i = 0; i < CheckW; i++) begin : g_check
    assign b_check_stored[i] = ^(b_q.word.data[WordW-1:CheckW] & CheckMatrix[i]);
    assign b_check_base[i] = ^(b_q.word.data[WordW-1:CheckW] & ~EpochMask & CheckMatrix[i]);
  end

  assign b_crc_covered = (b_q.cls == WordHeader) || (b_q.cls == WordGlobal)
      || (b_q.cls == WordRecord) || (b_q.cls == WordPayload);
  assign b_crc_init = (b_q.cls == WordHeader) || (b_q.cls == WordPayload && b_q.sof);

  cpn_crc32 u_check_crc (
    .crc_i (b_crc_init ? CrcInit : check_crc_q),
    .word_i(b_q.word.data),
    .crc_o (b_crc_next)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      check_crc_q <= CrcInit;
    end else if (advance && b_valid_q && b_crc_covered) begin
      check_crc_q <= b_crc_next;
    end
  end

  assign b_epoch = b_q.word.data[EpochLsb+:EpochW];
  for (genvar n = 0; n < MapEntries; n++) begin : g_map
    assign b_map_match[n] = map_valid_q[n] && (map_key_q[n] == b_epoch);
  end

  // stage c: verdict and rewritten word

  logic [WordW-1:0]  c_data;
  pkt_type_e         c_type;
  logic [RecordCountW-1:0] c_records;
  stream_epoch_t     c_epoch;
  logic [WordW-1:0]  c_header;
  error_e            c_err;

  assign c_type = pkt_type_e'(c_q.base.word.data[WordW-1:TypeLsb]);
  assign c_records = c_q.base.word.data[RecordsLsb+:RecordCountW];

  always_comb begin
    if (c_type == PktConfig) begin
      c_epoch = alloc_q;
    end else if (c_q.base.word.gen) begin
      c_epoch = last_alloc_q;
    end else begin
      c_epoch = c_q.map_epoch;
    end
  end

  assign c_header = {c_q.base.word.data[WordW-1:SourceBit+1], 1'b0, c_epoch,
                     c_q.base.word.data[EpochLsb-1:CheckW],
                     c_q.check_base ^ epoch_check({1'b0, c_epoch})};

  always_comb begin
    unique case (c_q.base.cls)
      WordHeader: c_data = c_header;
      WordRecord: c_data = {tile_q, c_q.base.word.data[NodeLsb-1:0]};
      default:    c_data = c_q.base.word.data;
    endcase
  end

  always_comb begin
    c_err = ErrNone;
    if (c_q.base.word.gen) begin
      c_err = ErrNone;
    end else if (c_q.base.word.resp == AxiRespSlvErr) begin
      c_err = ErrAxiSlvErr;
    end else if (c_q.base.word.resp == AxiRespDecErr) begin
      c_err = ErrAxiDecErr;
    end else begin
      unique case (c_q.base.cls)
        WordHeader: begin
          if (c_q.check_stored != c_q.base.word.data[CheckW-1:0]) begin
            c_err = ErrFlashData;
          end else if (c_type != PktConfig && c_type != PktData) begin
            c_err = ErrFormat;
          end else if (c_type == PktConfig
                       && (c_q.base.word.data[SourceBit] || c_records > RecordCountW'(1))) begin
            c_err = ErrFormat;
          end else if (c_type == PktData && !c_q.map_hit) begin
            c_err = ErrFormat;
          end
        end
        WordGlobal: begin
          if (c_q.base.word.data[WordW-1-:RunNumberW] != '0) begin
            c_err = ErrFormat;
          end
        end
        WordRecord: begin
          if (!retarget_q && !c_q.node_match) begin
            c_err = ErrFormat;
          end
        end
        WordCfgCrc, WordDataCrc: begin
          if (!c_q.crc_match) begin
            c_err = ErrFlashData;
          end
        end
        default: c_err = ErrNone;
      endcase
    end
  end

  // stage d: commit, first error and filler

  logic    d_zero;
  send_e   d_send;
  f_word_t d_next;

  assign d_zero = d_q.filler || (d_error && (d_q.cls == WordGlobal || d_q.cls == WordRecord
      || d_q.cls == WordPayload));

  always_comb begin
    unique case (d_q.cls)
      WordCfgCrc: d_send = (d_q.filler || d_error) ? SendCrcInverted : SendCrc;
      WordDataCrc: begin
        d_send = (d_q.filler || (d_error && d_q.err != ErrFlashData)) ? SendCrcInverted : SendWord;
      end
      default: d_send = SendWord;
    endcase
  end

  always_comb begin
    d_next.cls = d_q.cls;
    d_next.sof = d_q.sof;
    d_next.send = d_send;
    d_next.bad = (d_send == SendCrcInverted) || (d_error && d_q.err == ErrFlashData);
    d_next.filler = d_zero || d_q.filler;
    d_next.data = d_zero ? '0 : d_q.data;
  end

  // stage f: sent crc and the word that leaves

  logic [WordW-1:0] send_crc_q;
  logic [WordW-1:0] f_crc_next;
  logic             f_crc_covered;
  logic             f_crc_init;
  out_beat_t        f_beat;

  assign f_crc_covered = (f_q.cls == WordHeader) || (f_q.cls == WordGlobal)
      || (f_q.cls == WordRecord) || (f_q.cls == WordPayload);
  assign f_crc_init = (f_q.cls == WordHeader) || (f_q.cls == WordPayload && f_q.sof);

  cpn_crc32 u_send_crc (
    .crc_i (f_crc_init ? CrcInit : send_crc_q),
    .word_i(f_q.data),
    .crc_o (f_crc_next)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      send_crc_q <= CrcInit;
    end else if (advance && f_valid_q && f_crc_covered) begin
      send_crc_q <= f_crc_next;
    end
  end

  always_comb begin
    f_beat.bad = f_q.bad;
    f_beat.filler = f_q.filler;
    unique case (f_q.send)
      SendCrc:         f_beat.data = ~send_crc_q;
      SendCrcInverted: f_beat.data = send_crc_q;
      default:         f_beat.data = f_q.data;
    endcase
    unique case (f_q.cls)
      WordSync:                f_beat.kind = BeatSync;
      WordHeader:              f_beat.kind = BeatHeader;
      WordGlobal, WordRecord:  f_beat.kind = BeatConfig;
      WordPayload:             f_beat.kind = BeatPayload;
      default:                 f_beat.kind = BeatCrc;
    endcase
  end

  // pipeline registers

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      a_valid_q <= 1'b0;
      b_valid_q <= 1'b0;
      c_valid_q <= 1'b0;
      d_valid_q <= 1'b0;
      f_valid_q <= 1'b0;
      a_q <= '0;
      b_q <= '0;
      c_q <= '0;
      d_q <= '0;
      f_q <= '0;
    end else if (advance) begin
      a_valid_q <= (take_word || inject) && !commit_error;
      b_valid_q <= a_valid_q && !commit_error;
      c_valid_q <= b_valid_q && !commit_error;
      d_valid_q <= c_valid_q && !commit_error;
      f_valid_q <= d_valid_q && !d_drop;

      if (inject) begin
        a_q <= inject_word;
      end else begin
        a_q <= '{gen: 1'b0, filler: 1'b0, resp: word_i.resp, addr: take_addr, data: word_i.data};
      end

      b_q.word <= a_q;
      b_q.cls <= a_cls;
      b_q.sof <= a_sof;
      b_q.after <= parse_next;

      c_q.base <= b_q;
      c_q.check_stored <= b_check_stored;
      c_q.check_base <= b_check_base;
      c_q.crc_match <= (b_q.word.data == ~check_crc_q);
      c_q.map_hit <= |b_map_match;
      c_q.map_epoch <= (b_map_match[map_newest_q] || !b_map_match[!map_newest_q])
          ? map_value_q[map_newest_q] : map_value_q[!map_newest_q];
      c_q.node_match <= (b_q.word.data[WordW-1:NodeLsb] == tile_q);

      d_q.gen <= c_q.base.word.gen;
      d_q.filler <= c_q.base.word.filler;
      d_q.err <= c_err;
      d_q.addr <= c_q.base.word.addr;
      d_q.cls <= c_q.base.cls;
      d_q.sof <= c_q.base.sof;
      d_q.after <= c_q.base.after;
      d_q.key <= c_q.base.word.data[EpochLsb+:EpochW];
      d_q.data <= c_data;

      f_q <= d_next;
    end
  end

  // output

  out_beat_t out_beat;

  cpn_skid #(
    .T(out_beat_t)
  ) u_skid (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .in_data_i  (f_beat),
    .in_valid_i (f_valid_q),
    .in_ready_o (advance),
    .out_data_o (out_beat),
    .out_valid_o(out_valid_o),
    .out_ready_i(out_ready_i)
  );

  logic out_fire;
  logic out_header;

  assign out_data_o = out_beat.data;
  assign out_fire = out_valid_o && out_ready_i;
  assign out_header = out_fire && out_beat.kind == BeatHeader;
  assign sent_o.sync = out_fire && out_beat.kind == BeatSync;
  assign sent_o.cfg = out_header && out_beat.data[WordW-1:TypeLsb] == PktConfig;
  assign sent_o.data = out_header && out_beat.data[WordW-1:TypeLsb] == PktData;

  // The output checks are built for simulation and for the proof tools,
  // which read the design with SYNTHESIS defined.
`ifdef FORMAL
`define CPN_REWRITE_CHECKS
`elsif SYNTHESIS
`else
`define CPN_REWRITE_CHECKS
`endif

`ifdef CPN_REWRITE_CHECKS
  /* verilator coverage_off */  // assertion bookkeeping, never synthesized
  // independent framer of the output stream
  section_e                mon_section_q;
  logic [RecordCountW-1:0] mon_records_q;
  logic [FrameLenW-1:0]    mon_words_q;
  logic [FrameCountW-1:0]  mon_frames_q;
  logic [FrameLenW-1:0]    mon_len_q;
  logic                    mon_sof_q;
  logic [WordW-1:0]        mon_crc_q;
  logic                    held_q;
  logic [WordW-1:0]        held_data_q;
  beat_kind_e              mon_kind;
  logic                    mon_first;
  pkt_type_e               out_type;

  assign out_type = pkt_type_e'(out_data_o[WordW-1:TypeLsb]);
  assign mon_first = out_valid_o && mon_section_q == SecIdle;

  always_comb begin
    unique case (mon_section_q)
      SecIdle:              mon_kind = (out_data_o == SyncWord) ? BeatSync : BeatHeader;
      SecGlobal, SecRecord: mon_kind = BeatConfig;
      SecPayload:           mon_kind = BeatPayload;
      default:              mon_kind = BeatCrc;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mon_section_q <= SecIdle;
      mon_records_q <= '0;
      mon_words_q <= '0;
      mon_frames_q <= '0;
      mon_len_q <= '0;
      mon_sof_q <= 1'b0;
      mon_crc_q <= CrcInit;
      held_q <= 1'b0;
      held_data_q <= '0;
    end else begin
      held_q <= out_valid_o && !out_ready_i;
      held_data_q <= out_data_o;
      if (out_fire) begin
        unique case (mon_section_q)
          SecIdle: begin
            if (out_data_o != SyncWord) begin
              mon_crc_q <= crc32_word(CrcInit, out_data_o);
              if (out_type == PktConfig) begin
                mon_section_q <= SecGlobal;
                mon_records_q <= out_data_o[RecordsLsb+:RecordCountW];
              end else if (out_data_o[FrameCountLsb+:FrameCountW] != '0) begin
                mon_section_q <= SecPayload;
                mon_sof_q <= 1'b1;
                mon_len_q <= out_data_o[FrameLenLsb+:FrameLenW];
                mon_words_q <= out_data_o[FrameLenLsb+:FrameLenW];
                mon_frames_q <= out_data_o[FrameCountLsb+:FrameCountW] - 1'b1;
              end
            end
          end
          SecGlobal: begin
            mon_crc_q <= crc32_word(mon_crc_q, out_data_o);
            mon_section_q <= (mon_records_q == '0) ? SecCfgCrc : SecRecord;
          end
          SecRecord: begin
            mon_crc_q <= crc32_word(mon_crc_q, out_data_o);
            mon_records_q <= mon_records_q - 1'b1;
            if (mon_records_q == RecordCountW'(1)) begin
              mon_section_q <= SecCfgCrc;
            end
          end
          SecCfgCrc: mon_section_q <= SecIdle;
          SecPayload: begin
            mon_crc_q <= crc32_word(mon_sof_q ? CrcInit : mon_crc_q, out_data_o);
            mon_sof_q <= 1'b0;
            mon_words_q <= mon_words_q - 1'b1;
            if (mon_words_q == '0) begin
              mon_section_q <= SecDataCrc;
            end
          end
          default: begin
            if (mon_frames_q == '0) begin
              mon_section_q <= SecIdle;
            end else begin
              mon_section_q <= SecPayload;
              mon_sof_q <= 1'b1;
              mon_words_q <= mon_len_q;
              mon_frames_q <= mon_frames_q - 1'b1;
            end
          end
        endcase
      end
    end
  end
  /* verilator coverage_on */

  // Every check is one expression of the present cycle, so the proof tools,
  // which take immediate assertions only, reuse the same signals below.
  logic ok_out_stable;
  logic ok_out_kind;
  logic ok_header_code;
  logic ok_one_record;
  logic ok_record_tile;
  logic ok_done_boundary;
  logic ok_bad_header;
  logic ok_crc;
  logic ok_filler_zero;
  logic ok_filler_crc;
  logic ok_sent_once;
  logic ok_sent_sync;
  logic ok_sent_config;
  logic ok_sent_data;
  logic out_header_word;

  assign out_header_word = mon_first && out_data_o != SyncWord;

  // output handshake and structure
  assign ok_out_stable = !held_q || (out_valid_o && out_data_o == held_data_q);
  assign ok_out_kind = !out_valid_o || out_beat.kind == mon_kind;
  assign ok_header_code = !out_header_word
      || (header_check(out_data_o[WordW-1:CheckW]) == out_data_o[CheckW-1:0]
          && (out_type == PktConfig || out_type == PktData) && !out_data_o[SourceBit]);
  assign ok_one_record = !(out_header_word && out_type == PktConfig)
      || out_data_o[RecordsLsb+:RecordCountW] <= RecordCountW'(1);
  assign ok_record_tile = !(out_valid_o && mon_section_q == SecRecord && !out_beat.filler)
      || out_data_o[WordW-1:NodeLsb] == tile_q;
  assign ok_done_boundary = !done_o || mon_section_q == SecIdle;

  // stored checks and filler
  assign ok_bad_header = !(out_valid_o && out_beat.kind == BeatHeader && out_beat.bad);
  assign ok_crc = !(out_valid_o && out_beat.kind == BeatCrc)
      || ((out_data_o == ~mon_crc_q) == !out_beat.bad);
  assign ok_filler_zero = !(out_valid_o && out_beat.filler && out_beat.kind != BeatCrc)
      || out_data_o == '0;
  assign ok_filler_crc = !(out_valid_o && out_beat.filler && out_beat.kind == BeatCrc)
      || out_beat.bad;

  // sent counts
  assign ok_sent_once = (sent_o & (sent_o - 1'b1)) == '0;
  assign ok_sent_sync = sent_o.sync == (out_fire && mon_first && out_data_o == SyncWord);
  assign ok_sent_config = sent_o.cfg == (out_fire && out_header_word && out_type == PktConfig);
  assign ok_sent_data = sent_o.data == (out_fire && out_header_word && out_type == PktData);

  `CPN_ASSERT(OutStable, ok_out_stable, clk_i, rst_ni)
  `CPN_ASSERT(OutKind, ok_out_kind, clk_i, rst_ni)
  `CPN_ASSERT(OutHeaderCode, ok_header_code, clk_i, rst_ni)
  `CPN_ASSERT(OutOneRecord, ok_one_record, clk_i, rst_ni)
  `CPN_ASSERT(OutRecordTile, ok_record_tile, clk_i, rst_ni)
  `CPN_ASSERT(DoneAtBoundary, ok_done_boundary, clk_i, rst_ni)
  `CPN_ASSERT(BadHeaderNotSent, ok_bad_header, clk_i, rst_ni)
  `CPN_ASSERT(CrcGoodUnlessBad, ok_crc, clk_i, rst_ni)
  `CPN_ASSERT(FillerZero, ok_filler_zero, clk_i, rst_ni)
  `CPN_ASSERT(FillerCrcBad, ok_filler_crc, clk_i, rst_ni)
  `CPN_ASSERT(SentOnePerStart, ok_sent_once, clk_i, rst_ni)
  `CPN_ASSERT(SentSync, ok_sent_sync, clk_i, rst_ni)
  `CPN_ASSERT(SentConfig, ok_sent_config, clk_i, rst_ni)
  `CPN_ASSERT(SentData, ok_sent_data, clk_i, rst_ni)

`ifdef FORMAL
  always_comb begin
    if (rst_ni) begin
      assume (!start_i || state_q == StateIdle);
      assert (ok_out_stable);
      assert (ok_out_kind);
      assert (ok_header_code);
      assert (ok_one_record);
      assert (ok_record_tile);
      assert (ok_done_boundary);
      assert (ok_bad_header);
      assert (ok_crc);
      assert (ok_filler_zero);
      assert (ok_filler_crc);
      assert (ok_sent_once);
      assert (ok_sent_sync);
      assert (ok_sent_config);
      assert (ok_sent_data);
      assert (state_q != StateIdle || (!pipe_busy && !f_valid_q));
      assert (!word_ready_o || state_q == StateStream);
      assert (!(d_valid_q && d_q.gen) || !d_error);
    end
  end
`endif
`endif

  // control
  `CPN_ASSERT(StartWhileIdle, !start_i || state_q == StateIdle, clk_i, rst_ni)
  `CPN_ASSERT(IdleEmpty, state_q != StateIdle || (!pipe_busy && !f_valid_q), clk_i, rst_ni)
  `CPN_ASSERT(NoWordOutsideStream, !word_ready_o || state_q == StateStream, clk_i, rst_ni)
  `CPN_ASSERT(GeneratedNeverFails, !(d_valid_q && d_q.gen) || !d_error, clk_i, rst_ni)
  `CPN_ASSERT(EpochAfterLast, !(d_alloc && allocated_q) || alloc_q != last_alloc_q, clk_i, rst_ni)
  `CPN_ASSERT_KNOWN(DoneKnown, done_o, clk_i, rst_ni)
  `CPN_ASSERT_KNOWN(WordReadyKnown, word_ready_o, clk_i, rst_ni)

endmodule

`undef CPN_REWRITE_CHECKS

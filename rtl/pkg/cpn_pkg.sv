package cpn_pkg;

  // geometry
  localparam int unsigned MaxCores = 24;
  localparam int unsigned WordW = 32;
  localparam int unsigned NumChains = 256;
  localparam int unsigned ChainLen = 32;
  localparam int unsigned NumChannels = 8;
  localparam int unsigned RingW = 48;
  localparam int unsigned CompactW = 8;

  // field widths
  localparam int unsigned NodeIdW = 5;
  localparam int unsigned EpochW = 4;
  localparam int unsigned FrameLenW = 9;
  localparam int unsigned FrameCountW = 8;
  localparam int unsigned RecordCountW = 5;
  localparam int unsigned BitOffsetW = 14;
  localparam int unsigned FieldWidthW = 8;
  localparam int unsigned CheckW = 8;

  // frame and field limits
  localparam int unsigned MaxFrameWords = 512;
  localparam int unsigned FrameBitW = 14;
  localparam int unsigned StreamWordBits = 8;
  localparam int unsigned CompareWordBits = 24;
  localparam int unsigned ShiftWordW = 24;
  localparam int unsigned MaxStreamField = 64;
  localparam int unsigned MaxCompareField = 240;

  // pattern structure
  localparam int unsigned MaskWordsStream = 32;
  localparam int unsigned MaskWordsCompare = 11;
  localparam int unsigned InitWords = 6;
  localparam int unsigned ShiftWords = 32;

  // node
  localparam int unsigned WordQueueDepth = 16;
  localparam int unsigned MaxNodeLatency = 6;

  // tile control, timeouts as counts of 2^scale bus cycles
  localparam int unsigned SettleW = 4;
  localparam int unsigned DefaultSettle = 2;
  localparam int unsigned TileSyncStages = 2;
  localparam int unsigned MinTimeout = TileSyncStages;
  localparam int unsigned TimeoutCountW = 16;
  localparam int unsigned TimeoutScaleW = 2;
  localparam int unsigned MaxTimeoutScale = 3;
  localparam int unsigned TimeoutW = TimeoutCountW + MaxTimeoutScale;
  localparam int unsigned DefaultTimeoutScale = 0;
  localparam int unsigned DefaultDrainTimeout = 4096;
  localparam int unsigned DefaultIsoTimeout = 1024;
  localparam int unsigned DefaultResetTimeout = 1024;
  localparam int unsigned DefaultOccTimeout = 256;

  // lbist and diagnosis
  localparam int unsigned MisrW = 64;
  localparam logic [MisrW-1:0] MisrFeedback = 64'h0000_0000_0000_001B;
  localparam int unsigned LbistCountW = 16;
  localparam int unsigned DiagEntries = 4;
  localparam int unsigned DiagCountW = 16;
  localparam int unsigned PatternCountW = 16;
  localparam int unsigned ShiftIndexW = 5;

  // stream codes
  localparam logic [WordW-1:0] SyncWord = 32'hF4C3_5A96;
  localparam logic [CheckW-1:0] HeaderCheckPoly = 8'h07;
  localparam logic [WordW-1:0] CrcPoly = 32'h04C1_1DB7;
  localparam logic [WordW-1:0] CrcInit = 32'hFFFF_FFFF;
  localparam logic [WordW-1:0] CrcXorOut = 32'hFFFF_FFFF;

  typedef enum logic [2:0] {
    PktNone   = 3'd0,
    PktConfig = 3'd1,
    PktData   = 3'd2
  } pkt_type_e;

  typedef enum logic [1:0] {
    ModeOff     = 2'd0,
    ModeStream  = 2'd1,
    ModeCompare = 2'd2,
    ModeRsvd    = 2'd3
  } mode_e;

  typedef enum logic [1:0] {
    Width8    = 2'd0,
    Width16   = 2'd1,
    Width32   = 2'd2,
    WidthRsvd = 2'd3
  } width_e;

  typedef enum logic [2:0] {
    BeatSync    = 3'd0,
    BeatHeader  = 3'd1,
    BeatConfig  = 3'd2,
    BeatPayload = 3'd3,
    BeatCrc     = 3'd4
  } beat_kind_e;

  typedef enum logic [1:0] {
    VerdictNone   = 2'd0,
    VerdictApply  = 2'd1,
    VerdictActive = 2'd2,
    VerdictStale  = 2'd3
  } verdict_e;

  // headers, bit 31 first
  typedef struct packed {
    pkt_type_e                ptype;
    logic [EpochW-1:0]        epoch;
    logic [FrameLenW-1:0]     frame_len_m1;
    logic [FrameCountW-1:0]   frame_count;
    logic [CheckW-1:0]        check;
  } data_hdr_t;

  typedef struct packed {
    pkt_type_e                ptype;
    logic [EpochW-1:0]        epoch;
    logic [RecordCountW-1:0]  record_count;
    logic [11:0]              reserved;
    logic [CheckW-1:0]        check;
  } cfg_hdr_t;

  typedef struct packed {
    logic [22:0]              reserved;
    logic [FrameLenW-1:0]     frame_len_m1;
  } cfg_global_t;

  typedef struct packed {
    logic [NodeIdW-1:0]       node;
    mode_e                    mode;
    logic                     mask_reload;
    logic [1:0]               reserved;
    logic [BitOffsetW-1:0]    offset;
    logic [FieldWidthW-1:0]   width;
  } cfg_record_t;

  // internal beat
  typedef struct packed {
    beat_kind_e kind;
    logic       sof;
    logic       eof;
    logic       eop;
    logic       crc_ok;
    logic       cfg_ok;
    logic       resync;
    width_e     width;
    logic       launched;
    verdict_e   verdict;
  } beat_tag_t;

  typedef struct packed {
    beat_tag_t          tag;
    logic [WordW-1:0]   data;
  } beat_t;

  // node to sequencer
  typedef struct packed {
    logic                   last;
    logic                   restart;
    mode_e                  mode;
    logic                   mask_reload;
    logic [ShiftWordW-1:0]  data;
  } core_word_t;

  typedef enum logic [1:0] {
    OwnerIdle   = 2'd0,
    OwnerStream = 2'd1,
    OwnerLbist  = 2'd2
  } owner_e;

  // one failing shift cycle
  typedef struct packed {
    logic [PatternCountW-1:0] pattern;
    logic [ShiftIndexW-1:0]   shift;
    logic [CompactW-1:0]      compacted;
    logic [CompactW-1:0]      mismatch;
  } diag_entry_t;

  // one layout set as a node keeps it
  typedef struct packed {
    logic                     valid;
    logic                     retired;
    logic [EpochW-1:0]        epoch;
    logic [FrameLenW-1:0]     frame_len_m1;
    mode_e                    mode;
    logic                     mask_reload;
    logic [BitOffsetW-1:0]    offset;
    logic [FieldWidthW-1:0]   width;
  } layout_t;

  // layout loss carried by one beat
  typedef struct packed {
    logic lost;
    logic launched;
  } layout_loss_t;

  // A CONFIG packet whose CRC beat is not committed, and a SYNC that ends a
  // header search, leave the source's intent unknown, so the source's pending
  // set is dropped and its active set retired. The source of a lost CONFIG
  // packet is its launched flag, and a search always hits the stream. Callers
  // gate the result with their own beat handshake.
  /* verilator lint_off UNUSEDSIGNAL */  // only the kind and three flags of the tag
  function automatic layout_loss_t layout_loss(input beat_tag_t tag, input logic in_config,
                                               input logic config_same_epoch);
    /* verilator lint_on UNUSEDSIGNAL */
    layout_loss_t loss;
    logic         config_crc;
    config_crc = in_config && (tag.kind == BeatCrc);
    loss.lost = (config_crc && !(tag.cfg_ok && !config_same_epoch)) ||
                ((tag.kind == BeatSync) && tag.resync);
    loss.launched = config_crc && tag.launched;
    return loss;
  endfunction

  // per-core error flags
  typedef struct packed {
    logic restore_timeout;
    logic occ_timeout;
    logic refused;
  } core_err_t;

  // per-core tile events with status bits apart from the error flags
  typedef struct packed {
    logic capture_refused;
    logic stray_ack;
  } tile_evt_t;

  typedef enum logic [1:0] {
    TilePhaseIdle    = 2'd0,
    TilePhaseTest    = 2'd1,
    TilePhaseRestore = 2'd2
  } tile_phase_e;

  // tile timeouts in bus cycles, as the register file hands them out
  typedef struct packed {
    logic [TimeoutW-1:0] drain;
    logic [TimeoutW-1:0] iso;
    logic [TimeoutW-1:0] reset;
    logic [TimeoutW-1:0] occ;
  } tile_timeouts_t;

  // bus-domain event flags, one cycle each
  typedef struct packed {
    logic layout_lost;
    logic disagree;
    logic layout_mismatch;
    logic stale;
    logic cfg_epoch;
    logic cfg_reject;
    logic crc;
    logic header;
  } stream_evt_t;

  // register access
  localparam int unsigned RegAddrW = 13;

  typedef struct packed {
    logic                 write;
    logic [RegAddrW-1:0]  addr;
    logic [WordW-1:0]     wdata;
  } reg_req_t;

  typedef struct packed {
    logic                 err;
    logic [WordW-1:0]     rdata;
  } reg_rsp_t;

  function automatic logic [CheckW-1:0] header_check(input logic [WordW-1:CheckW] bits);
    logic [CheckW-1:0] crc;
    crc = '0;
    for (int i = WordW - 1; i >= CheckW; i--) begin
      if (crc[CheckW-1] ^ bits[i]) begin
        crc = (crc << 1) ^ HeaderCheckPoly;
      end else begin
        crc = crc << 1;
      end
    end
    return crc;
  endfunction

  // header check as one xor tree per code bit, for the framer and the launch unit
  localparam int unsigned CheckInW = WordW - CheckW;

  typedef logic [CheckW-1:0][CheckInW-1:0] check_matrix_t;

  /* verilator coverage_off */  // constant function, runs at elaboration only
  function automatic check_matrix_t header_check_matrix();
    check_matrix_t              rows;
    logic          [CheckW-1:0] column;
    rows = '0;
    for (int unsigned j = 0; j < CheckInW; j++) begin
      column = header_check(CheckInW'(1) << j);
      for (int unsigned i = 0; i < CheckW; i++) begin
        rows[i][j] = column[i];
      end
    end
    return rows;
  endfunction
  /* verilator coverage_on */

  function automatic logic [WordW-1:0] crc32_word(input logic [WordW-1:0] crc_in,
                                                  input logic [WordW-1:0] word);
    logic [WordW-1:0] crc;
    crc = crc_in;
    for (int i = WordW - 1; i >= 0; i--) begin
      if (crc[WordW-1] ^ word[i]) begin
        crc = (crc << 1) ^ CrcPoly;
      end else begin
        crc = crc << 1;
      end
    end
    return crc;
  endfunction

  function automatic int unsigned shift_word_bits(input mode_e mode);
    return (mode == ModeCompare) ? CompareWordBits : StreamWordBits;
  endfunction

  function automatic int unsigned mask_words(input mode_e mode);
    return (mode == ModeCompare) ? MaskWordsCompare : MaskWordsStream;
  endfunction

endpackage

`include "cpn_assert.svh"

module cpn_framer
  import cpn_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic               advance_i,
    input logic   [WordW-1:0] word_i,
    input logic               word_done_i,
    input width_e             width_i,

    input beat_t insert_i,
    input logic  insert_valid_i,

    output logic synced_o,
    output logic boundary_o,
    output logic between_o,
    output logic header_error_o,

    output beat_t beat_o,
    output logic  beat_valid_o
);


  typedef enum logic [2:0] {
    StUnsync    = 3'd0,
    StHeader    = 3'd1,
    StCfgGlobal = 3'd2,
    StCfgRecord = 3'd3,
    StCfgCrc    = 3'd4,
    StPayload   = 3'd5,
    StDataCrc   = 3'd6
  } state_e;


  localparam check_matrix_t CheckMatrix = header_check_matrix();

  state_e                       state_q;
  logic      [   FrameLenW-1:0] frame_len_q;
  logic      [   FrameLenW-1:0] words_left_q;
  logic      [ FrameCountW-1:0] frames_left_q;
  logic      [RecordCountW-1:0] records_left_q;
  logic                         first_q;
  beat_t                        beat_q;
  logic                         beat_valid_q;

  state_e                       state_d;
  logic      [   FrameLenW-1:0] frame_len_d;
  logic      [   FrameLenW-1:0] words_left_d;
  logic      [ FrameCountW-1:0] frames_left_d;
  logic      [RecordCountW-1:0] records_left_d;
  logic                         first_d;

  // the epoch and reserved fields are read by the nodes only
  /* verilator lint_off UNUSEDSIGNAL */
  data_hdr_t                    data_hdr;
  cfg_hdr_t                     cfg_hdr;
  /* verilator lint_on UNUSEDSIGNAL */
  logic      [      CheckW-1:0] check_code;
  logic                         check_ok;
  logic                         is_sync;
  logic                         emit;
  beat_tag_t                    tag;

  assign data_hdr = data_hdr_t'(word_i);
  assign cfg_hdr  = cfg_hdr_t'(word_i);
  assign is_sync  = (word_i == SyncWord);

  for (genvar i = 0; i < CheckW; i++) begin : g_check
    assign check_code[i] = ^(word_i[WordW-1:CheckW] & CheckMatrix[i]);
  end

  assign check_ok = (check_code == data_hdr.check);

  // packet framing
  always_comb begin
    state_d = state_q;
    frame_len_d = frame_len_q;
    words_left_d = words_left_q;
    frames_left_d = frames_left_q;
    records_left_d = records_left_q;
    first_d = first_q;
    header_error_o = 1'b0;
    emit = 1'b0;

    tag = '0;
    tag.kind = BeatPayload;
    tag.width = width_i;
    tag.launched = 1'b0;
    tag.verdict = VerdictNone;

    if (word_done_i) begin
      unique case (state_q)
        StUnsync: begin
          emit = 1'b1;
          tag.kind = BeatSync;
          tag.eop = 1'b1;
          tag.resync = 1'b1;
          state_d = StHeader;
        end

        StHeader: begin
          if (is_sync) begin
            emit = 1'b1;
            tag.kind = BeatSync;
            tag.eop = 1'b1;
          end else if (check_ok && data_hdr.ptype == PktData) begin
            emit = 1'b1;
            tag.kind = BeatHeader;
            frame_len_d = data_hdr.frame_len_m1;
            words_left_d = data_hdr.frame_len_m1;
            if (data_hdr.frame_count == '0) begin
              tag.eop = 1'b1;
            end else begin
              frames_left_d = data_hdr.frame_count - 1'b1;
              first_d = 1'b1;
              state_d = StPayload;
            end
          end else if (check_ok && cfg_hdr.ptype == PktConfig) begin
            emit = 1'b1;
            tag.kind = BeatHeader;
            records_left_d = cfg_hdr.record_count;
            state_d = StCfgGlobal;
          end else begin
            header_error_o = 1'b1;
            state_d = StUnsync;
          end
        end

        StCfgGlobal: begin
          emit = 1'b1;
          tag.kind = BeatConfig;
          state_d = (records_left_q == '0) ? StCfgCrc : StCfgRecord;
        end

        StCfgRecord: begin
          emit = 1'b1;
          tag.kind = BeatConfig;
          records_left_d = records_left_q - 1'b1;
          if (records_left_q == RecordCountW'(1)) begin
            state_d = StCfgCrc;
          end
        end

        StCfgCrc: begin
          emit = 1'b1;
          tag.kind = BeatCrc;
          tag.eop = 1'b1;
          state_d = StHeader;
        end

        StPayload: begin
          emit = 1'b1;
          tag.kind = BeatPayload;
          tag.sof = first_q;
          tag.eof = (words_left_q == '0);
          first_d = 1'b0;
          if (tag.eof) begin
            state_d = StDataCrc;
          end else begin
            words_left_d = words_left_q - 1'b1;
          end
        end

        StDataCrc: begin
          emit = 1'b1;
          tag.kind = BeatCrc;
          tag.eop = (frames_left_q == '0);
          if (tag.eop) begin
            state_d = StHeader;
          end else begin
            frames_left_d = frames_left_q - 1'b1;
            words_left_d = frame_len_q;
            first_d = 1'b1;
            state_d = StPayload;
          end
        end

        default: begin
          state_d = StUnsync;
        end
      endcase
    end
  end

  assign synced_o   = (state_q != StUnsync);
  assign boundary_o = (state_d == StUnsync) || (state_d == StHeader);
  assign between_o  = (state_q == StUnsync) || (state_q == StHeader);

  // framing state
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= StUnsync;
      frame_len_q <= '0;
      words_left_q <= '0;
      frames_left_q <= '0;
      records_left_q <= '0;
      first_q <= 1'b0;
    end else begin
      state_q <= state_d;
      frame_len_q <= frame_len_d;
      words_left_q <= words_left_d;
      frames_left_q <= frames_left_d;
      records_left_q <= records_left_d;
      first_q <= first_d;
    end
  end

  // Launched packets are merged at this register, between two packets of the
  // stream, so the checks behind it see both sources alike.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beat_valid_q <= 1'b0;
      beat_q <= '0;
    end else if (advance_i) begin
      beat_valid_q <= emit || insert_valid_i;
      if (insert_valid_i) begin
        beat_q <= insert_i;
      end else if (emit) begin
        beat_q.tag  <= tag;
        beat_q.data <= word_i;
      end
    end
  end

  assign beat_o = beat_q;
  assign beat_valid_o = beat_valid_q;

  // check code against the bit-serial definition
  logic [CheckW-1:0] check_serial;

  assign check_serial = header_check(word_i[WordW-1:CheckW]);

  `CPN_ASSERT(FramerWordNeedsAdvance, word_done_i |-> advance_i, clk_i, rst_ni)
  `CPN_ASSERT(FramerCheckCode, word_done_i |-> check_code == check_serial, clk_i, rst_ni)
  `CPN_ASSERT(FramerStateLegal, state_q <= StDataCrc, clk_i, rst_ni)
  `CPN_ASSERT(FramerRecordsLeft, state_q == StCfgRecord |-> records_left_q != '0, clk_i, rst_ni)
  `CPN_ASSERT(FramerWordsLeft, state_q == StPayload |-> words_left_q <= frame_len_q, clk_i, rst_ni)
  `CPN_ASSERT(FramerSyncBeat, beat_valid_q && beat_q.tag.kind == BeatSync |-> beat_q.tag.eop,
              clk_i, rst_ni)
  `CPN_ASSERT(FramerSyncWord,
              beat_valid_q && beat_q.tag.kind == BeatSync |-> beat_q.data == SyncWord, clk_i,
              rst_ni)
  `CPN_ASSERT(FramerResyncOnSync,
              beat_valid_q && beat_q.tag.resync |-> beat_q.tag.kind == BeatSync &&
              !beat_q.tag.launched, clk_i, rst_ni)
  `CPN_ASSERT(FramerInsertBetween, insert_valid_i |-> between_o && !word_done_i, clk_i, rst_ni)
  `CPN_ASSERT(FramerErrorOnlyAtHeader, header_error_o |-> state_q == StHeader, clk_i, rst_ni)

endmodule

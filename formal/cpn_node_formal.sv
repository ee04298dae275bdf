// One node fed a CONFIG packet with a record for it, then a DATA packet of
// Frames frames. A chosen field bit must leave in its own shift word at its
// own bit, and a chosen bit of a chosen beat must leave with the response bit
// of its field position, or unchanged outside the field. With CoreInError the
// sequencer takes every word at once and answers each with zeros within
// SeqLatency cycles, and stage B must not wait WaitLimit cycles.
module cpn_node_formal
  import cpn_pkg::*;
  import cpn_node_pkg::*;
#(
  parameter int unsigned NodeId = 1,
  parameter int unsigned Frames = 2,
  parameter int unsigned MaxFrameLen = 3,
  parameter bit CheckWords = 1'b1,
  parameter bit CheckBeats = 1'b1,
  parameter bit CoreInError = 1'b0,
  parameter int unsigned WaitLimit = 16,
  parameter int unsigned WaitProbe = 6,
  localparam int unsigned CountW = 5,
  localparam int unsigned LenW = 2,
  localparam int unsigned FrameW = 1,
  localparam int unsigned ShiftBitW = 5
) (
  input logic                  clk_i,
  input logic                  rst_ni,

  // sources and sinks
  input logic                  offer_i,
  input logic [WordW-1:0]      payload_i,
  input logic                  grant_i,
  input logic                  dn_ready_i,
  input logic                  word_ready_i,
  input logic                  resp_offer_i,
  input logic [ShiftWordW-1:0] resp_data_i,

  // layout
  input logic [EpochW-1:0]     epoch_i,
  input logic [LenW-1:0]       frame_len_m1_i,
  input logic                  compare_i,
  input logic                  mask_reload_i,
  input logic [3:0]            field_words_i,
  input logic [6:0]            offset_i,

  // tracked beat and bits
  input logic [CountW-1:0]     sel_beat_i,
  input logic [WordBitW-1:0]   sel_bit_i,
  input logic [FrameW-1:0]     sel_frame_i,
  input logic [LenW-1:0]       sel_slot_i,
  input logic [3:0]            sel_word_i,
  input logic [ShiftBitW-1:0]  sel_shift_bit_i
);

  localparam int unsigned HeaderBeats = 5;

  // layout figures
  logic [LenW:0]      frame_len;
  logic [4:0]         shift_bits;
  logic [8:0]         field_width;
  logic [CountW-1:0]  total_beats;
  logic [CountW-1:0]  total_words;
  logic [8:0]         field_position;
  logic [8:0]         frame_position;
  logic               sel_payload;
  logic               sel_in_field;
  logic [CountW-1:0]  sel_response;
  logic [1:0]         track_word;
  logic [WordBitW-1:0] track_bit;

  assign frame_len = (LenW + 1)'(frame_len_m1_i) + 1'b1;
  assign shift_bits = compare_i ? 5'(CompareWordBits) : 5'(StreamWordBits);
  assign field_width = 9'(field_words_i) * 9'(shift_bits);
  assign total_beats = CountW'(HeaderBeats) + CountW'(Frames) * (CountW'(frame_len) + 1'b1);
  assign total_words = CountW'(Frames) * CountW'(field_words_i);
  assign field_position = 9'(sel_word_i) * 9'(shift_bits) + 9'(sel_shift_bit_i);
  assign frame_position = 9'(sel_slot_i) * 9'(WordW) + 9'(sel_bit_i);
  assign sel_payload = (sel_beat_i >= CountW'(HeaderBeats)) && ((LenW + 1)'(sel_slot_i) < frame_len);
  assign sel_in_field = sel_payload && (frame_position >= 9'(offset_i))
      && (frame_position < 9'(offset_i) + field_width);
  assign sel_response = CountW'(sel_frame_i) * CountW'(field_words_i) + CountW'(sel_word_i);
  assign track_word = 2'((9'(offset_i) + field_position) >> 5);
  assign track_bit = WordBitW'(9'(offset_i) + field_position);

  // node
  beat_t                 up_beat;
  logic                  up_valid;
  logic                  up_ready;
  beat_t                 dn_beat;
  logic                  dn_valid;
  core_word_t            word;
  logic                  word_valid;
  logic                  word_ready;
  logic [ShiftWordW-1:0] resp;
  logic                  resp_valid;
  logic                  resp_ready;
  layout_t               active;
  layout_t               pending;
  logic                  idle;
  stream_evt_t           evt;

  cpn_node #(
    .NodeId(NodeId)
  ) u_node (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .up_beat_i   (up_beat),
    .up_valid_i  (up_valid),
    .up_ready_o  (up_ready),
    .dn_beat_o   (dn_beat),
    .dn_valid_o  (dn_valid),
    .dn_ready_i  (dn_ready_i),
    .word_o      (word),
    .word_valid_o(word_valid),
    .word_ready_i(word_ready),
    .resp_i      (resp),
    .resp_valid_i(resp_valid),
    .resp_ready_o(resp_ready),
    .grant_i     (grant_i),
    .refuse_i    (1'b0),
    .active_o    (active),
    .pending_o   (pending),
    .idle_o      (idle),
    .evt_o       (evt)
  );

  // transfer counters and source position
  logic [CountW-1:0] in_count_q;
  logic [FrameW:0]   in_frame_q;
  logic [LenW:0]     in_slot_q;
  logic [CountW-1:0] out_count_q;
  logic [CountW-1:0] words_q;
  logic [CountW-1:0] resp_count_q;
  logic              up_take;
  logic              dn_take;
  logic              word_take;
  logic              resp_take;

  assign up_take = up_valid && up_ready;
  assign dn_take = dn_valid && dn_ready_i;
  assign word_take = word_valid && word_ready;
  assign resp_take = resp_valid && resp_ready;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_count_q <= '0;
      in_frame_q <= '0;
      in_slot_q <= '0;
      out_count_q <= '0;
      words_q <= '0;
      resp_count_q <= '0;
    end else begin
      if (up_take) begin
        in_count_q <= in_count_q + 1'b1;
        if (in_count_q >= CountW'(HeaderBeats)) begin
          in_slot_q <= (in_slot_q == frame_len) ? '0 : in_slot_q + 1'b1;
          in_frame_q <= in_frame_q + (in_slot_q == frame_len);
        end
      end
      if (dn_take) begin
        out_count_q <= out_count_q + 1'b1;
      end
      if (word_take) begin
        words_q <= words_q + 1'b1;
      end
      if (resp_take) begin
        resp_count_q <= resp_count_q + 1'b1;
      end
    end
  end

  // The node never looks at payload or response bits, so only the bits
  // checked are left free and all others are zero.
  logic [WordW-1:0]      payload;
  logic [WordW-1:0]      payload_mask;
  logic [ShiftWordW-1:0] resp_mask;

  always_comb begin
    payload_mask = '0;
    if (in_frame_q == (FrameW + 1)'(sel_frame_i) && in_slot_q == (LenW + 1)'(track_word)) begin
      payload_mask[track_bit] = 1'b1;
    end
    if (in_count_q == sel_beat_i) begin
      payload_mask[sel_bit_i] = 1'b1;
    end
    resp_mask = '0;
    if (resp_count_q == sel_response) begin
      resp_mask[sel_shift_bit_i] = 1'b1;
    end
  end

  assign payload = CoreInError ? '0 : payload_i & payload_mask;
  // the packets offered
  always_comb begin
    up_beat = '0;
    up_beat.tag.width = Width32;
    if (in_count_q == CountW'(0)) begin
      up_beat.tag.kind = BeatHeader;
      up_beat.data = cfg_hdr_t'{ptype: PktConfig, epoch: epoch_i, record_count: RecordCountW'(1),
                                reserved: '0, check: '0};
    end else if (in_count_q == CountW'(1)) begin
      up_beat.tag.kind = BeatConfig;
      up_beat.data = cfg_global_t'{reserved: '0, frame_len_m1: FrameLenW'(frame_len_m1_i)};
    end else if (in_count_q == CountW'(2)) begin
      up_beat.tag.kind = BeatConfig;
      up_beat.data = cfg_record_t'{node: NodeIdW'(NodeId), mode: compare_i ? ModeCompare : ModeStream,
                                   mask_reload: mask_reload_i, reserved: '0,
                                   offset: BitOffsetW'(offset_i), width: FieldWidthW'(field_width)};
    end else if (in_count_q == CountW'(3)) begin
      up_beat.tag.kind = BeatCrc;
      up_beat.tag.eop = 1'b1;
      up_beat.tag.crc_ok = 1'b1;
      up_beat.tag.cfg_ok = 1'b1;
    end else if (in_count_q == CountW'(4)) begin
      up_beat.tag.kind = BeatHeader;
      up_beat.tag.verdict = VerdictApply;
      up_beat.data = data_hdr_t'{ptype: PktData, epoch: epoch_i,
                                 frame_len_m1: FrameLenW'(frame_len_m1_i),
                                 frame_count: FrameCountW'(Frames), check: '0};
    end else if (in_slot_q == frame_len) begin
      up_beat.tag.kind = BeatCrc;
      up_beat.tag.crc_ok = 1'b1;
      up_beat.tag.eop = in_frame_q == (FrameW + 1)'(Frames - 1);
      up_beat.data = payload;
    end else begin
      up_beat.tag.kind = BeatPayload;
      up_beat.tag.sof = in_slot_q == '0;
      up_beat.tag.eof = in_slot_q == frame_len - 1'b1;
      up_beat.data = payload;
    end
  end

  assign up_valid = offer_i && (in_count_q < total_beats);
  assign word_ready = CoreInError ? 1'b1 : word_ready_i;
  assign resp = CoreInError ? '0 : resp_data_i & resp_mask;
  assign resp_valid = resp_offer_i && (resp_count_q < words_q);

  // recorded bits
  beat_t sel_in_q;
  logic  sel_in_seen_q;
  logic  track_q;
  logic  track_seen_q;
  logic  resp_bit_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sel_in_q <= '0;
      sel_in_seen_q <= 1'b0;
      track_q <= 1'b0;
      track_seen_q <= 1'b0;
      resp_bit_q <= 1'b0;
    end else begin
      if (up_take && in_count_q == sel_beat_i) begin
        sel_in_q <= up_beat;
        sel_in_seen_q <= 1'b1;
      end
      if (up_take && in_count_q >= CountW'(HeaderBeats) && in_frame_q == (FrameW + 1)'(sel_frame_i)
          && in_slot_q == (LenW + 1)'(track_word)) begin
        track_q <= up_beat.data[track_bit];
        track_seen_q <= 1'b1;
      end
      if (resp_take && resp_count_q == sel_response) begin
        resp_bit_q <= resp[sel_shift_bit_i];
      end
    end
  end

  // words that must match
  logic       track_check;
  logic       sel_check;
  logic       expected_bit;
  logic [CountW-1:0] words_sent_q [SeqLatency];
  logic [4:0]        wait_q;

  assign track_check = word_take && words_q == sel_response;
  assign sel_check = dn_take && out_count_q == sel_beat_i;
  assign expected_bit = sel_in_field ? resp_bit_q : sel_in_q.data[sel_bit_i];

  // words sent SeqLatency cycles ago, and stage B wait
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned age = 0; age < SeqLatency; age++) begin
        words_sent_q[age] <= '0;
      end
      wait_q <= '0;
    end else begin
      words_sent_q[0] <= words_q + word_take;
      for (int unsigned age = 1; age < SeqLatency; age++) begin
        words_sent_q[age] <= words_sent_q[age-1];
      end
      if (!u_node.b_waiting) begin
        wait_q <= '0;
      end else if (wait_q != '1) begin
        wait_q <= wait_q + 1'b1;
      end
    end
  end

  // previous cycle
  logic                  started_q;
  logic                  live_q;
  logic                  up_stall_q;
  logic                  resp_stall_q;
  logic [WordW-1:0]      payload_q;
  logic [ShiftWordW-1:0] resp_data_q;
  logic [95:0]           chosen;
  logic [95:0]           chosen_q;

  assign chosen = 96'({epoch_i, frame_len_m1_i, compare_i, mask_reload_i, field_words_i, offset_i,
                       sel_beat_i, sel_bit_i, sel_frame_i, sel_slot_i, sel_word_i, sel_shift_bit_i});

  initial started_q = 1'b0;

  always @(posedge clk_i) begin
    started_q <= 1'b1;
    live_q <= rst_ni;
    up_stall_q <= up_valid & ~up_ready;
    resp_stall_q <= resp_valid & ~resp_ready;
    payload_q <= payload_i;
    resp_data_q <= resp_data_i;
    chosen_q <= chosen;
  end

  logic checked;
  logic held;

  assign checked = rst_ni & started_q;
  assign held = checked & live_q;

`ifdef FORMAL
  // environment
  always_comb begin
    if (!started_q) begin
      assume (!rst_ni);
    end
    if (started_q) begin
      assume (chosen == chosen_q);
    end
    assume (frame_len <= (LenW + 1)'(MaxFrameLen));
    assume (field_words_i != '0);
    assume (field_words_i <= (compare_i ? 4'(MaxCompareField / CompareWordBits)
                                        : 4'(MaxStreamField / StreamWordBits)));
    assume (9'(offset_i) + field_width <= 9'(frame_len) * 9'(WordW));
    assume (sel_beat_i < total_beats);
    assume (sel_word_i < field_words_i);
    assume (sel_shift_bit_i < shift_bits);
    assume ((FrameW + 1)'(sel_frame_i) < (FrameW + 1)'(Frames));
    assume ((LenW + 1)'(sel_slot_i) <= frame_len);
    if (sel_beat_i >= CountW'(HeaderBeats)) begin
      assume (sel_beat_i == CountW'(HeaderBeats) + CountW'(sel_frame_i) * (CountW'(frame_len) + 1'b1)
                            + CountW'(sel_slot_i));
    end
    if (sel_in_field) begin
      assume (frame_position == 9'(offset_i) + field_position);
    end
    if (held && up_stall_q) begin
      assume (offer_i && payload_i == payload_q);
    end
    if (held && resp_stall_q) begin
      assume (resp_offer_i && resp_data_i == resp_data_q);
    end
    if (CoreInError) begin
      assume (offer_i);
      if (resp_count_q < words_sent_q[SeqLatency-1]) begin
        assume (resp_offer_i);
      end
    end
  end

  // checks for the proof
  always_comb begin
    if (checked && CheckWords && word_take) begin
      assert (!word.last);
      assert (words_q < total_words);
      assert (word.mode == (compare_i ? ModeCompare : ModeStream));
      assert (word.mask_reload == mask_reload_i);
      assert (word.restart == (words_q == '0));
      assert ((word.data >> shift_bits) == '0);
    end
    if (checked && CheckWords && track_check) begin
      assert (track_seen_q);
      assert (word.data[sel_shift_bit_i] == track_q);
    end
    if (checked && CheckBeats && dn_take) begin
      assert (out_count_q < in_count_q);
    end
    if (checked && CheckBeats && sel_check) begin
      assert (sel_in_seen_q);
      assert (dn_beat.tag == sel_in_q.tag);
      assert (dn_beat.data[sel_bit_i] == expected_bit);
    end
    if (checked && CoreInError) begin
      assert (wait_q < 5'(WaitLimit));
    end
  end

  // reachability
  always_comb begin
    if (checked && !CoreInError) begin
      cover (track_check && compare_i);
      cover (track_check && !compare_i && sel_frame_i == 1'b1);
      cover (sel_check && sel_in_field && compare_i);
      cover (sel_check && sel_in_field && !compare_i && sel_frame_i == 1'b1);
      cover (sel_check && !sel_in_field && sel_payload);
    end
    if (checked && CoreInError) begin
      cover (wait_q == 5'(WaitProbe));
    end
  end
`else
  // the same rules and checks for the simulator
  NodeUpHoldEnv: assume property (@(posedge clk_i) disable iff (!rst_ni)
    up_valid && !up_ready |=> offer_i && $stable(payload_i));
  NodeRespHoldEnv: assume property (@(posedge clk_i) disable iff (!rst_ni)
    resp_valid && !resp_ready |=> resp_offer_i && $stable(resp_data_i));
  NodeWordOnlySva: assert property (@(posedge clk_i) disable iff (!rst_ni)
    word_take |-> !word.last && words_q < total_words);
  NodeWordAttrSva: assert property (@(posedge clk_i) disable iff (!rst_ni)
    word_take |-> word.mode == (compare_i ? ModeCompare : ModeStream)
      && word.mask_reload == mask_reload_i && word.restart == (words_q == '0));
  NodeWordUpperSva: assert property (@(posedge clk_i) disable iff (!rst_ni)
    word_take |-> (word.data >> shift_bits) == '0);
  NodeWordBitSva: assert property (@(posedge clk_i) disable iff (!rst_ni)
    track_check |-> track_seen_q && word.data[sel_shift_bit_i] == track_q);
  NodeBeatCountSva: assert property (@(posedge clk_i) disable iff (!rst_ni)
    dn_take |-> out_count_q < in_count_q);
  NodeBeatBitSva: assert property (@(posedge clk_i) disable iff (!rst_ni)
    sel_check |-> sel_in_seen_q && dn_beat.tag == sel_in_q.tag
      && dn_beat.data[sel_bit_i] == expected_bit);
  if (CoreInError) begin : g_progress
    NodeErrorWordEnv: assume property (@(posedge clk_i) disable iff (!rst_ni)
      resp_count_q < words_sent_q[SeqLatency-1] |-> resp_offer_i);
    NodeWaitBoundSva: assert property (@(posedge clk_i) disable iff (!rst_ni)
      wait_q < 5'(WaitLimit));
  end
`endif

endmodule

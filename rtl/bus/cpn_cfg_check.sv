`include "cpn_assert.svh"

module cpn_cfg_check
  import cpn_pkg::*;
#(
    parameter int unsigned NumCores = 16
) (
    input logic clk_i,
    input logic rst_ni,

    input logic  advance_i,
    input beat_t beat_i,
    input logic  valid_i,

    output logic content_ok_o
);

  localparam int unsigned EndW = BitOffsetW + 1;
  localparam int unsigned CompareSteps = MaxCompareField / CompareWordBits;

  function automatic logic stream_width_ok(input logic [FieldWidthW-1:0] width);
    return (width[2:0] == 3'd0) && (width >= FieldWidthW'(StreamWordBits)) &&
           (width <= FieldWidthW'(MaxStreamField));
  endfunction

  function automatic logic compare_width_ok(input logic [FieldWidthW-1:0] width);
    logic ok;
    ok = 1'b0;
    for (int unsigned k = 1; k <= CompareSteps; k++) begin
      ok |= (width == FieldWidthW'(k * CompareWordBits));
    end
    return ok;
  endfunction

  // reserved fields, the check code and mask reload are not checked
  /* verilator lint_off UNUSEDSIGNAL */
  cfg_hdr_t                     header;
  cfg_global_t                  global_word;
  cfg_record_t                  record;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                         is_header;
  logic                         is_config;
  logic                         is_global;
  logic                         is_record;
  logic                         header_bad;
  logic                         record_bad;
  logic                         mode_ok;
  logic                         width_ok;

  logic                         expect_global_q;

  // first stage
  logic                         a_header_q;
  logic                         a_header_bad_q;
  logic                         a_global_q;
  logic        [      EndW-1:0] a_frame_bits_q;
  logic                         a_record_q;
  logic                         a_record_bad_q;
  logic        [   NodeIdW-1:0] a_node_q;
  logic        [BitOffsetW-1:0] a_offset_q;
  logic        [      EndW-1:0] a_end_q;

  // second stage
  logic                         bad_q;
  logic                         first_q;
  logic        [   NodeIdW-1:0] prev_node_q;
  logic        [      EndW-1:0] prev_end_q;
  logic        [      EndW-1:0] frame_bits_q;

  logic                         order_bad;
  logic                         range_bad;

  assign header = cfg_hdr_t'(beat_i.data);
  assign global_word = cfg_global_t'(beat_i.data);
  assign record = cfg_record_t'(beat_i.data);

  assign is_header = valid_i && beat_i.tag.kind == BeatHeader && header.ptype == PktConfig;
  assign is_config = valid_i && beat_i.tag.kind == BeatConfig;
  assign is_global = is_config && expect_global_q;
  assign is_record = is_config && !expect_global_q;

  // a stream CONFIG must name the stream as its source
  assign header_bad = (header.epoch[EpochW-1] != beat_i.tag.launched) ||
                      (header.record_count > RecordCountW'(NumCores));

  assign mode_ok = (record.mode == ModeStream) || (record.mode == ModeCompare);
  assign width_ok = (record.mode == ModeCompare) ? compare_width_ok(
      record.width
  ) : stream_width_ok(
      record.width
  );
  assign record_bad = (record.node >= NodeIdW'(NumCores)) || !mode_ok || !width_ok;

  // per-record checks and end bit
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      expect_global_q <= 1'b0;
      a_header_q <= 1'b0;
      a_header_bad_q <= 1'b0;
      a_global_q <= 1'b0;
      a_frame_bits_q <= '0;
      a_record_q <= 1'b0;
      a_record_bad_q <= 1'b0;
      a_node_q <= '0;
      a_offset_q <= '0;
      a_end_q <= '0;
    end else if (advance_i) begin
      if (is_header) begin
        expect_global_q <= 1'b1;
      end else if (is_config) begin
        expect_global_q <= 1'b0;
      end
      a_header_q <= is_header;
      a_header_bad_q <= header_bad;
      a_global_q <= is_global;
      a_frame_bits_q <= EndW'({1'b0, global_word.frame_len_m1} + 1'b1) << $clog2(WordW);
      a_record_q <= is_record;
      a_record_bad_q <= record_bad;
      a_node_q <= record.node;
      a_offset_q <= record.offset;
      a_end_q <= EndW'(record.offset) + EndW'(record.width);
    end
  end

  assign order_bad = !first_q && ((a_node_q <= prev_node_q) || (EndW'(a_offset_q) < prev_end_q));
  assign range_bad = (a_end_q > frame_bits_q);

  // comparison with the previous record
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bad_q <= 1'b0;
      first_q <= 1'b1;
      prev_node_q <= '0;
      prev_end_q <= '0;
      frame_bits_q <= '0;
    end else if (advance_i) begin
      if (a_header_q) begin
        bad_q   <= a_header_bad_q;
        first_q <= 1'b1;
      end
      if (a_global_q) begin
        frame_bits_q <= a_frame_bits_q;
      end
      if (a_record_q) begin
        bad_q <= bad_q || a_record_bad_q || order_bad || range_bad;
        first_q <= 1'b0;
        prev_node_q <= a_node_q;
        prev_end_q <= a_end_q;
      end
    end
  end

  // The reject flag is complete when a CRC beat has entered the first stage,
  // because the last record left that stage one cycle earlier.
  assign content_ok_o = !bad_q;

  `CPN_ASSERT(CfgCheckOneKind, $onehot0({a_header_q, a_global_q, a_record_q}), clk_i, rst_ni)
  `CPN_ASSERT(CfgCheckFrameBits,
              a_global_q |-> a_frame_bits_q != '0 && a_frame_bits_q <= EndW'(MaxFrameWords * WordW),
              clk_i, rst_ni)

endmodule

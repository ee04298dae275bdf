`include "cpn_assert.svh"

module cpn_compactor
  import cpn_pkg::*;
#(
    parameter int unsigned RespDepth = 5,
    localparam int unsigned IndexW = $clog2(ShiftWords)
) (
    input logic clk_i,
    input logic rst_ni,

    // mask loading
    input logic                  mask_write_i,
    input logic [    IndexW-1:0] mask_index_i,
    input logic                  mask_compare_i,
    input logic [ShiftWordW-1:0] mask_data_i,
    input logic                  mask_swap_i,
    input logic                  mask_load_i,
    input logic [ NumChains-1:0] mask_load_data_i,

    // one tag per word, in the cycle its shift leaves
    input logic                tag_valid_i,
    input logic                tag_sample_i,
    input logic                tag_compare_i,
    input logic [CompactW-1:0] expected_i,
    input logic [CompactW-1:0] compare_mask_i,
    input logic                tag_first_i,
    input logic [  IndexW-1:0] tag_index_i,
    input logic                tag_signature_i,

    input logic [NumChains-1:0] scan_out_i,

    // responses
    output logic [ShiftWordW-1:0] resp_o,
    output logic                  resp_valid_o,
    input  logic                  resp_ready_i,

    // results toward the signature and the log
    output logic                result_valid_o,
    output logic                result_first_o,
    output logic                result_sample_o,
    output logic [  IndexW-1:0] result_index_o,
    output logic                result_signature_o,
    output logic                result_fail_o,
    output logic [CompactW-1:0] compacted_o,
    output logic [CompactW-1:0] mismatch_o,

    input  logic fail_set_i,
    input  logic fail_clear_i,
    output logic fail_o
);

  localparam int unsigned GroupSize = NumChains / CompactW;
  localparam int unsigned WordSelW = 2 ** IndexW;
  localparam int unsigned RespW = 2 * CompactW;
  localparam int unsigned LevelW = $clog2(RespDepth + 1);

  typedef struct packed {
    logic                valid;
    logic sample;
    logic                compare;
    logic [CompactW-1:0] expected;
    logic [CompactW-1:0] compare_mask;
    logic                first;
    logic [IndexW-1:0]   index;
    logic                signature;
  } tag_t;

  // masks
  logic [NumChains-1:0] staging_q;
  logic [NumChains-1:0] active_q;
  logic [ WordSelW-1:0] word_select;
  logic [NumChains-1:0] mask_we;
  logic [NumChains-1:0] mask_bit;

  assign word_select = WordSelW'(1) << mask_index_i;

  for (genvar i = 0; i < NumChains; i++) begin : g_mask
    assign mask_we[i] = mask_write_i &&
        (mask_compare_i ? word_select[i / CompareWordBits] : word_select[i / StreamWordBits]);
    assign mask_bit[i] = mask_compare_i ? mask_data_i[i % CompareWordBits] :
        mask_data_i[i % StreamWordBits];
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      staging_q <= '1;
      active_q  <= '1;
    end else begin
      staging_q <= (staging_q & ~mask_we) | (mask_bit & mask_we);
      if (mask_load_i) begin
        active_q <= mask_load_data_i;
      end else if (mask_swap_i) begin
        active_q <= staging_q;
      end
    end
  end

  // stage 1: tails leaving on the shift edge
  tag_t                 tag_in;
  tag_t                 tag_tail_q;
  logic [NumChains-1:0] tail_q;

  assign tag_in = '{
          valid: tag_valid_i,
          sample : tag_sample_i,
          compare: tag_compare_i,
          expected: expected_i,
          compare_mask: compare_mask_i,
          first: tag_first_i,
          index: tag_index_i,
          signature: tag_signature_i
      };

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tag_tail_q <= '0;
      tail_q <= '0;
    end else begin
      tag_tail_q <= tag_in;
      if (tag_sample_i) begin
        tail_q <= scan_out_i;
      end
    end
  end

  // stage 2: space compaction
  tag_t                tag_compact_q;
  logic [CompactW-1:0] compacted;
  logic [CompactW-1:0] compacted_q;

  for (genvar k = 0; k < CompactW; k++) begin : g_group
    assign compacted[k] = ^(tail_q[k*GroupSize+:GroupSize] & active_q[k*GroupSize+:GroupSize]);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tag_compact_q <= '0;
      compacted_q   <= '0;
    end else begin
      tag_compact_q <= tag_tail_q;
      compacted_q   <= compacted;
    end
  end

  // stage 3: compare, response and fail
  logic [CompactW-1:0] mismatch;
  logic [   RespW-1:0] resp_in;
  logic                push;
  logic                push_ready;
  logic                fail_q;
  logic                fail_hit;
  logic [   RespW-1:0] resp_out;
  logic [  LevelW-1:0] resp_level;

  assign mismatch = (compacted_q ^ tag_compact_q.expected) & ~tag_compact_q.compare_mask;

  always_comb begin
    resp_in = '0;
    if (tag_compact_q.sample) begin
      resp_in[CompactW-1:0] = compacted_q;
      if (tag_compact_q.compare) begin
        resp_in[RespW-1:CompactW] = mismatch;
      end
    end
  end

  assign push = tag_compact_q.valid;
  assign fail_hit = push && tag_compact_q.sample && tag_compact_q.compare && (mismatch != '0);

  cpn_fifo #(
      .T    (logic [RespW-1:0]),
      .Depth(RespDepth)
  ) u_resp_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_data_i  (resp_in),
      .in_valid_i (push),
      .in_ready_o (push_ready),
      .out_data_o (resp_out),
      .out_valid_o(resp_valid_o),
      .out_ready_i(resp_ready_i),
      .level_o    (resp_level)
  );

  assign resp_o = ShiftWordW'(resp_out);

  assign result_valid_o = push;
  assign result_first_o = tag_compact_q.first;
  assign result_sample_o = tag_compact_q.sample;
  assign result_index_o = tag_compact_q.index;
  assign result_signature_o = tag_compact_q.signature;
  assign result_fail_o = fail_hit;
  assign compacted_o = compacted_q;
  assign mismatch_o = mismatch;

  // a set in the same cycle as a clear wins
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fail_q <= 1'b0;
    end else if (fail_hit || fail_set_i) begin
      fail_q <= 1'b1;
    end else if (fail_clear_i) begin
      fail_q <= 1'b0;
    end
  end

  assign fail_o = fail_q;

  `CPN_ASSERT(CompactorNoOverflow, push |-> push_ready, clk_i, rst_ni)
  `CPN_ASSERT(CompactorQueueLevel, resp_valid_o == (resp_level != '0), clk_i, rst_ni)
  `CPN_ASSERT(CompactorTagToResponse, tag_valid_i |-> ##2 push, clk_i, rst_ni)
  `CPN_ASSERT(CompactorResponseFromTag, push |-> $past(tag_valid_i, 2), clk_i, rst_ni)
  `CPN_ASSERT(CompactorSampleIsWord, tag_sample_i |-> tag_valid_i, clk_i, rst_ni)
  `CPN_ASSERT(CompactorSignatureIsSample, tag_signature_i |-> tag_sample_i, clk_i, rst_ni)
  `CPN_ASSERT(CompactorLoadNotSwap, !(mask_load_i && mask_swap_i), clk_i, rst_ni)
  `CPN_ASSERT(
      CompactorMaskIndex,
      mask_write_i |-> int'(mask_index_i) < (mask_compare_i ? MaskWordsCompare : MaskWordsStream),
      clk_i, rst_ni)

  initial begin
    assert (GroupSize * CompactW == NumChains)
    else $fatal(1, "chains must split evenly over the compactor outputs");
    assert (RespW <= ShiftWordW)
    else $fatal(1, "response word too wide");
  end

endmodule

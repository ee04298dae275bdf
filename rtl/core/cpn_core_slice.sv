`include "cpn_assert.svh"

module cpn_core_slice
  import cpn_pkg::*;
#(
    parameter int unsigned NodeId = 0
) (
    input logic clk_i,
    input logic rst_ni,
    input logic rst_sync_ni,

    // stream
    input  beat_t up_beat_i,
    input  logic  up_valid_i,
    output logic  up_ready_o,
    output beat_t dn_beat_o,
    output logic  dn_valid_o,
    input  logic  dn_ready_i,

    // tile scan port
    output logic [NumChains-1:0] scan_in_o,
    input  logic [NumChains-1:0] scan_out_i,
    output logic                 scan_en_o,
    output logic                 shift_o,

    // tile controller
    output logic test_req_o,
    output logic scan_active_o,
    output logic capture_req_o,
    input  logic grant_i,
    input  logic refuse_i,
    input  logic scan_allow_i,
    input  logic capture_done_i,
    input  logic capture_err_i,

    // registers
    input  logic        [SettleW-1:0] settle_i,
    output layout_t                   active_o,
    output layout_t                   pending_o,
    output logic                      fail_o,
    input  logic                      fail_clear_i,
    output stream_evt_t               evt_o
);

  // Four words can be in flight between the handshake and the response
  // queue, so one word per cycle needs five entries. Eight keeps the queue
  // pointers a power of two.
  localparam int unsigned RespDepth = 8;
  localparam int unsigned IndexW = $clog2(ShiftWords);

  // node
  core_word_t                  word;
  logic                        word_valid;
  logic                        word_ready;
  logic       [ShiftWordW-1:0] resp;
  logic                        resp_valid;
  logic                        resp_ready;
  logic                        node_idle;

  cpn_node #(
      .NodeId(NodeId)
  ) u_node (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .up_beat_i   (up_beat_i),
      .up_valid_i  (up_valid_i),
      .up_ready_o  (up_ready_o),
      .dn_beat_o   (dn_beat_o),
      .dn_valid_o  (dn_valid_o),
      .dn_ready_i  (dn_ready_i),
      .word_o      (word),
      .word_valid_o(word_valid),
      .word_ready_i(word_ready),
      .resp_i      (resp),
      .resp_valid_i(resp_valid),
      .resp_ready_o(resp_ready),
      .grant_i     (grant_i),
      .refuse_i    (refuse_i),
      .active_o    (active_o),
      .pending_o   (pending_o),
      .idle_o      (node_idle),
      .evt_o       (evt_o)
  );

  // sequencer
  logic                  resp_taken;
  logic                  ring_step;
  logic                  ring_clear;
  logic                  mask_write;
  logic [    IndexW-1:0] mask_index;
  logic                  mask_compare;
  logic [ShiftWordW-1:0] mask_data;
  logic                  mask_swap;
  logic                  tag_valid;
  logic                  tag_sample;
  logic                  tag_compare;
  logic [  CompactW-1:0] expected;
  logic [  CompactW-1:0] compare_mask;
  logic                  seq_idle;

  assign resp_taken = resp_valid && resp_ready;

  cpn_seq #(
      .RespDepth(RespDepth)
  ) u_seq (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .rst_sync_ni   (rst_sync_ni),
      .word_i        (word),
      .word_valid_i  (word_valid),
      .word_ready_o  (word_ready),
      .resp_taken_i  (resp_taken),
      .settle_i      (settle_i),
      .scan_allow_i  (scan_allow_i),
      .capture_done_i(capture_done_i),
      .capture_err_i (capture_err_i),
      .capture_req_o (capture_req_o),
      .scan_active_o (scan_active_o),
      .scan_en_o     (scan_en_o),
      .shift_o       (shift_o),
      .ring_step_o   (ring_step),
      .ring_clear_o  (ring_clear),
      .mask_write_o  (mask_write),
      .mask_index_o  (mask_index),
      .mask_compare_o(mask_compare),
      .mask_data_o   (mask_data),
      .mask_swap_o   (mask_swap),
      .tag_valid_o   (tag_valid),
      .tag_sample_o  (tag_sample),
      .tag_compare_o (tag_compare),
      .expected_o    (expected),
      .compare_mask_o(compare_mask),
      .idle_o        (seq_idle)
  );

  // decompressor
  cpn_decomp u_decomp (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .step_i    (ring_step),
      .clear_i   (ring_clear),
      .channels_i(word.data[NumChannels-1:0]),
      .chains_o  (scan_in_o)
  );

  // compactor
  logic refused_q;

  cpn_compactor #(
      .RespDepth(RespDepth)
  ) u_compactor (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .mask_write_i  (mask_write),
      .mask_index_i  (mask_index),
      .mask_compare_i(mask_compare),
      .mask_data_i   (mask_data),
      .mask_swap_i   (mask_swap),
      .tag_valid_i   (tag_valid),
      .tag_sample_i  (tag_sample),
      .tag_compare_i (tag_compare),
      .expected_i    (expected),
      .compare_mask_i(compare_mask),
      .scan_out_i    (scan_out_i),
      .resp_o        (resp),
      .resp_valid_o  (resp_valid),
      .resp_ready_i  (resp_ready),
      .fail_set_i    (refused_q),
      .fail_clear_i  (fail_clear_i),
      .fail_o        (fail_o)
  );

  // test ownership
  logic names_core;
  logic drained;
  logic test_req_q;

  assign names_core = (pending_o.valid && (pending_o.mode != ModeOff)) ||
      (active_o.valid && (active_o.mode != ModeOff));
  assign drained = node_idle && seq_idle && !capture_req_o;

  // A refusal while a set names the core marks it failed, so a refused core
  // never reads as a pass.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      refused_q <= 1'b0;
    end else begin
      refused_q <= refuse_i && names_core;
    end
  end

  always_ff @(posedge clk_i or negedge rst_sync_ni) begin
    if (!rst_sync_ni) begin
      test_req_q <= 1'b0;
    end else begin
      test_req_q <= names_core || !drained;
    end
  end

  assign test_req_o = test_req_q;

  // port checks
`ifndef SYNTHESIS
  localparam int unsigned RunW = SettleW + 1;
  localparam int unsigned OwedW = $clog2(RespDepth + 2);

  logic [ RunW-1:0] enable_run_q;
  logic [ RunW-1:0] disable_run_q;
  logic [OwedW-1:0] owed_q;
  logic             word_take;

  assign word_take = word_valid && word_ready && !word.last;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      enable_run_q <= '0;
      disable_run_q <= '0;
      owed_q <= '0;
    end else begin
      if (!scan_active_o) begin
        enable_run_q <= '0;
      end else if (enable_run_q != '1) begin
        enable_run_q <= enable_run_q + 1'b1;
      end
      if (scan_active_o) begin
        disable_run_q <= '0;
      end else if (disable_run_q != '1) begin
        disable_run_q <= disable_run_q + 1'b1;
      end
      owed_q <= owed_q + OwedW'(word_take) - OwedW'(resp_taken);
    end
  end
`endif

  `CPN_ASSERT(SliceShiftNeedsScanEnable, shift_o |-> scan_en_o, clk_i, rst_ni)
  `CPN_ASSERT(SliceNoShiftInCapture, !(shift_o && capture_req_o), clk_i, rst_ni)
  `CPN_ASSERT(SliceSettleBeforeShift, shift_o |-> enable_run_q >= RunW'(settle_i), clk_i, rst_ni)
  `CPN_ASSERT(SliceSettleBeforeCapture, $rose(capture_req_o)
                                        |-> !scan_active_o && disable_run_q >= RunW'(settle_i),
              clk_i, rst_ni)
  `CPN_ASSERT(SliceCaptureHeld,
              capture_req_o && !capture_done_i && !capture_err_i |=> capture_req_o, clk_i,
              rst_ni && rst_sync_ni)
  `CPN_ASSERT(SliceScanAllowed, !$past(scan_allow_i) |-> !scan_en_o && !shift_o, clk_i, rst_ni)
  `CPN_ASSERT(SliceResponsePerWord, resp_valid |-> owed_q != '0, clk_i, rst_ni)
  `CPN_ASSERT(SliceResponseBound, owed_q <= OwedW'(RespDepth), clk_i, rst_ni)
  `CPN_ASSERT(SliceWordHold, word_valid && !word_ready |=> word_valid && $stable(word), clk_i,
              rst_ni)
  `CPN_ASSERT(SliceResponseHold, resp_valid && !resp_ready |=> resp_valid && $stable(resp), clk_i,
              rst_ni)

endmodule

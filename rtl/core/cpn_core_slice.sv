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
    output stream_evt_t               evt_o,

    // lbist, ownership and diagnosis
    input  logic                                    lbist_start_i,
    input  logic        [                RingW-1:0] lbist_seed_i,
    input  logic        [          LbistCountW-1:0] lbist_patterns_i,
    input  logic        [                MisrW-1:0] lbist_expected_i,
    input  logic        [            NumChains-1:0] lbist_mask_i,
    output owner_e                                  owner_o,
    output logic                                    lbist_refused_o,
    output logic                                    lbist_busy_o,
    output logic                                    lbist_done_o,
    output logic                                    lbist_pass_o,
    output logic        [                MisrW-1:0] lbist_signature_o,
    output diag_entry_t [          DiagEntries-1:0] diag_o,
    output logic        [$clog2(DiagEntries+1)-1:0] diag_entries_o,
    output logic        [           DiagCountW-1:0] diag_fail_count_o,
    input  logic                                    diag_clear_i
);

  // Four words can be in flight between the handshake and the response
  // queue, so one word per cycle needs five entries. Eight keeps the queue
  // pointers a power of two.
  localparam int unsigned RespDepth = 8;
  localparam int unsigned IndexW = $clog2(ShiftWords);

  // node
  core_word_t                  node_word;
  logic                        node_word_valid;
  logic                        node_word_ready;
  logic       [ShiftWordW-1:0] resp;
  logic                        resp_valid;
  logic                        resp_ready;
  logic                        node_resp_valid;
  logic                        node_resp_ready;
  logic                        node_grant;
  logic                        test_running_q;
  logic                        grant_lost_q;
  logic                        grant_lost_seen_q;
  logic                        seq_error_seen_q;
  logic                        fail_event;
  logic                        scan_lost;
  logic                        node_refuse;
  logic                        node_idle;
  logic                        test_req_q;
  logic                        test_req_steady_q;
  logic                        tile_grant;
  logic                        tile_refuse;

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
      .word_o      (node_word),
      .word_valid_o(node_word_valid),
      .word_ready_i(node_word_ready),
      .resp_i      (resp),
      .resp_valid_i(node_resp_valid),
      .resp_ready_o(node_resp_ready),
      .grant_i     (node_grant),
      .refuse_i    (node_refuse),
      .active_o    (active_o),
      .pending_o   (pending_o),
      .idle_o      (node_idle),
      .evt_o       (evt_o)
  );

  // ownership
  owner_e owner;
  logic   lbist_owned;
  logic   stream_claim;
  logic   lbist_accept;
  logic   lbist_busy;
  logic   names_core;
  logic   drained;
  logic   seq_idle;
  logic   seq_error;

  cpn_owner u_owner (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .stream_names_i (names_core),
      .drained_i      (drained),
      .lbist_start_i  (lbist_start_i),
      .lbist_busy_i   (lbist_busy),
      .owner_o        (owner),
      .stream_claim_o (stream_claim),
      .lbist_accept_o (lbist_accept),
      .lbist_refused_o(lbist_refused_o)
  );

  assign lbist_owned = owner == OwnerLbist;
  assign owner_o = owner;

  // The tile controller's grant and refusal lag the request by two cycles,
  // so after the request falls and rises again they can still belong to the
  // test before. They count only once the request has been up for this cycle
  // and the last.
  assign tile_grant = grant_i && test_req_steady_q;
  assign tile_refuse = refuse_i && test_req_steady_q;

  // A layout that would activate the core while lbist owns it is refused
  // for its whole epoch.
  assign node_grant = tile_grant && (owner == OwnerStream);
  assign node_refuse = tile_refuse || lbist_owned;

  // lbist run
  core_word_t             lbist_word;
  logic                   lbist_word_valid;
  logic                   lbist_compact;
  logic                   lbist_final;
  logic                   lbist_load;
  logic                   misr_clear;
  logic       [MisrW-1:0] signature;
  core_word_t             word;
  logic                   word_valid;
  logic                   word_ready;

  // The run sees the sequencer's error state, a cycle after the scan it
  // held off, because the held-off scan comes from the sequencer's next state
  // and would add its depth to the run's own next state.
  cpn_lbist_ctl u_lbist_ctl (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .start_i       (lbist_accept),
      .patterns_i    (lbist_patterns_i),
      .expected_i    (lbist_expected_i),
      .grant_i       (tile_grant),
      .refuse_i      (tile_refuse),
      .capture_err_i (capture_err_i || seq_error),
      .word_o        (lbist_word),
      .word_valid_o  (lbist_word_valid),
      .word_ready_i  (word_ready),
      .word_compact_o(lbist_compact),
      .word_final_o  (lbist_final),
      .seq_idle_i    (seq_idle),
      .load_o        (lbist_load),
      .misr_clear_o  (misr_clear),
      .signature_i   (signature),
      .busy_o        (lbist_busy),
      .done_o        (lbist_done_o),
      .pass_o        (lbist_pass_o)
  );

  assign lbist_busy_o = lbist_busy;

  // word source, and lbist responses dropped at once
  assign word = lbist_owned ? lbist_word : node_word;
  assign word_valid = lbist_owned ? lbist_word_valid : node_word_valid;
  assign node_word_ready = word_ready && !lbist_owned;
  assign node_resp_valid = resp_valid && !lbist_owned;
  assign resp_ready = node_resp_ready || lbist_owned;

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
  logic                  tag_first;
  logic [    IndexW-1:0] tag_index;
  logic                  tag_signature;

  assign resp_taken = resp_valid && resp_ready;

  cpn_seq #(
      .RespDepth(RespDepth)
  ) u_seq (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .rst_sync_ni    (rst_sync_ni),
      .word_i         (word),
      .word_valid_i   (word_valid),
      .word_ready_o   (word_ready),
      .resp_taken_i   (resp_taken),
      .settle_i       (settle_i),
      .lbist_i        (lbist_owned),
      .lbist_compact_i(lbist_compact),
      .lbist_final_i  (lbist_final),
      .scan_allow_i   (scan_allow_i),
      .capture_done_i (capture_done_i),
      .capture_err_i  (capture_err_i),
      .abort_i        (grant_lost_q),
      .capture_req_o  (capture_req_o),
      .scan_active_o  (scan_active_o),
      .scan_lost_o    (scan_lost),
      .scan_en_o      (scan_en_o),
      .shift_o        (shift_o),
      .ring_step_o    (ring_step),
      .ring_clear_o   (ring_clear),
      .mask_write_o   (mask_write),
      .mask_index_o   (mask_index),
      .mask_compare_o (mask_compare),
      .mask_data_o    (mask_data),
      .mask_swap_o    (mask_swap),
      .tag_valid_o    (tag_valid),
      .tag_sample_o   (tag_sample),
      .tag_compare_o  (tag_compare),
      .expected_o     (expected),
      .compare_mask_o (compare_mask),
      .tag_first_o    (tag_first),
      .tag_index_o    (tag_index),
      .tag_signature_o(tag_signature),
      .idle_o         (seq_idle),
      .error_o        (seq_error)
  );

  // decompressor
  cpn_decomp u_decomp (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .step_i    (ring_step),
      .clear_i   (ring_clear),
      .channels_i(word.data[NumChannels-1:0]),
      .load_i    (lbist_load),
      .seed_i    (lbist_seed_i),
      .chains_o  (scan_in_o)
  );

  // compactor
  logic                refused_q;
  logic                result_valid;
  logic                result_first;
  logic                result_sample;
  logic [  IndexW-1:0] result_index;
  logic                result_signature;
  logic                result_fail;
  logic [CompactW-1:0] compacted;
  logic [CompactW-1:0] mismatch;

  cpn_compactor #(
      .RespDepth(RespDepth)
  ) u_compactor (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .mask_write_i      (mask_write),
      .mask_index_i      (mask_index),
      .mask_compare_i    (mask_compare),
      .mask_data_i       (mask_data),
      .mask_swap_i       (mask_swap),
      .mask_load_i       (lbist_load),
      .mask_load_data_i  (lbist_mask_i),
      .tag_valid_i       (tag_valid),
      .tag_sample_i      (tag_sample),
      .tag_compare_i     (tag_compare),
      .expected_i        (expected),
      .compare_mask_i    (compare_mask),
      .tag_first_i       (tag_first),
      .tag_index_i       (tag_index),
      .tag_signature_i   (tag_signature),
      .scan_out_i        (scan_out_i),
      .resp_o            (resp),
      .resp_valid_o      (resp_valid),
      .resp_ready_i      (resp_ready),
      .result_valid_o    (result_valid),
      .result_first_o    (result_first),
      .result_sample_o   (result_sample),
      .result_index_o    (result_index),
      .result_signature_o(result_signature),
      .result_fail_o     (result_fail),
      .compacted_o       (compacted),
      .mismatch_o        (mismatch),
      .fail_set_i        (refused_q || fail_event),
      .fail_clear_i      (fail_clear_i),
      .fail_o            (fail_o)
  );

  // signature
  cpn_misr u_misr (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clear_i    (misr_clear),
      .update_i   (result_signature),
      .data_i     (compacted),
      .signature_o(signature)
  );

  assign lbist_signature_o = signature;

  // first-fail log
  cpn_diag u_diag (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .result_valid_i (result_valid),
      .result_first_i (result_first),
      .result_sample_i(result_sample),
      .result_index_i (result_index),
      .result_fail_i  (result_fail),
      .compacted_i    (compacted),
      .mismatch_i     (mismatch),
      .clear_i        (diag_clear_i),
      .entries_o      (diag_o),
      .entry_count_o  (diag_entries_o),
      .fail_count_o   (diag_fail_count_o)
  );

  // test request
  assign names_core = (pending_o.valid && (pending_o.mode != ModeOff)) ||
      (active_o.valid && (active_o.mode != ModeOff));
  assign drained = node_idle && seq_idle && !capture_req_o;

  // A refusal while a set names the core marks it failed, so a refused core
  // never reads as a pass. A refusal because lbist owns the core counts too.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      refused_q <= 1'b0;
    end else begin
      refused_q <= node_refuse && names_core;
    end
  end

  // A stream test that has had the permit and loses it while the core is
  // still active ran on a tile that the tile controller may have reset, as
  // after that controller's own reset. The test ends with an error and the
  // fail flag, and the sequencer returns zero out words until the layout
  // turns the core off.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      test_running_q <= 1'b0;
      grant_lost_q <= 1'b0;
    end else begin
      test_running_q <= active_o.valid && (active_o.mode != ModeOff) &&
          (test_running_q || node_grant);
      grant_lost_q <= test_running_q && active_o.valid && (active_o.mode != ModeOff) &&
          !node_grant;
    end
  end

  // The flag is set on the entry into an error, never from the error state,
  // so a clear written while the sequencer waits for its end marker sticks.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      grant_lost_seen_q <= 1'b0;
      seq_error_seen_q  <= 1'b0;
    end else begin
      grant_lost_seen_q <= grant_lost_q;
      seq_error_seen_q  <= seq_error;
    end
  end

  assign fail_event = (grant_lost_q && !grant_lost_seen_q) ||
      (((seq_error && !seq_error_seen_q) || capture_err_i) && !lbist_owned);

  always_ff @(posedge clk_i or negedge rst_sync_ni) begin
    if (!rst_sync_ni) begin
      test_req_q <= 1'b0;
      test_req_steady_q <= 1'b0;
    end else begin
      test_req_q <= stream_claim || lbist_owned;
      test_req_steady_q <= test_req_q && (stream_claim || lbist_owned);
    end
  end

  assign test_req_o = test_req_q;

  // port checks
`ifndef SYNTHESIS
  /* verilator coverage_off */  // assertion bookkeeping, never synthesized
  localparam int unsigned RunW = SettleW + 1;
  localparam int unsigned OwedW = $clog2(RespDepth + 2);

  logic [   RunW-1:0] enable_run_q;
  logic [   RunW-1:0] disable_run_q;
  logic [SettleW-1:0] settle_last_q;
  logic [SettleW-1:0] enable_settle_q;
  logic [SettleW-1:0] disable_settle_q;
  logic [  OwedW-1:0] owed_q;
  logic               word_take;
  logic               owner_stream;
  logic               active_on;
  logic               grant_low_seen_q;
  logic               refuse_low_seen_q;

  assign word_take = word_valid && word_ready && !word.last;
  assign owner_stream = owner == OwnerStream;
  assign active_on = active_o.valid && (active_o.mode != ModeOff);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      enable_run_q <= '0;
      disable_run_q <= '0;
      settle_last_q <= '0;
      enable_settle_q <= '0;
      disable_settle_q <= '0;
      owed_q <= '0;
      grant_low_seen_q <= 1'b0;
      refuse_low_seen_q <= 1'b0;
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

      // The sequencer takes the settle time for a rise wait in the cycle
      // before scan_active_o rises, and for a fall wait with the last shift,
      // two cycles before scan_active_o falls. A CORE_SETTLE write during a
      // wait applies from the next one, so the checks use those values.
      settle_last_q <= settle_i;
      if (!scan_active_o) begin
        enable_settle_q <= settle_i;
      end
      if (scan_active_o) begin
        disable_settle_q <= settle_last_q;
      end
      owed_q <= owed_q + OwedW'(word_take) - OwedW'(resp_taken);

      // An answer that was low at some point of the request was given to it.
      grant_low_seen_q <= test_req_o && (grant_low_seen_q || !grant_i);
      refuse_low_seen_q <= test_req_o && (refuse_low_seen_q || !refuse_i);
    end
  end
  /* verilator coverage_on */
`endif

  `CPN_ASSERT(SliceShiftNeedsScanEnable, shift_o |-> scan_en_o, clk_i, rst_ni)
  `CPN_ASSERT(SliceNoShiftInCapture, !(shift_o && capture_req_o), clk_i, rst_ni)
  `CPN_ASSERT(SliceSettleBeforeShift, shift_o |-> enable_run_q >= RunW'(enable_settle_q), clk_i,
              rst_ni)
  `CPN_ASSERT(SliceSettleBeforeCapture,
              $rose(capture_req_o) |-> !scan_active_o && disable_run_q >= RunW'(disable_settle_q),
              clk_i, rst_ni)
  `CPN_ASSERT(SliceCaptureHeld,
              capture_req_o && !capture_done_i && !capture_err_i |=> capture_req_o, clk_i,
              rst_ni && rst_sync_ni)
  `CPN_ASSERT(SliceScanAllowed, !$past(scan_allow_i) |-> !scan_en_o && !shift_o, clk_i, rst_ni)
  `CPN_ASSERT(SliceScanLostFails, scan_lost && !lbist_owned |-> ##2 fail_o, clk_i, rst_ni)
  `CPN_ASSERT(SliceCaptureErrFails, capture_err_i && !lbist_owned |=> fail_o, clk_i, rst_ni)
  `CPN_ASSERT(SliceGrantLostFails, $rose(grant_lost_q) |=> fail_o, clk_i, rst_ni)
  `CPN_ASSERT(SliceFailClearSticks, fail_clear_i && seq_error && seq_error_seen_q && !refused_q &&
              !capture_err_i && !(grant_lost_q && !grant_lost_seen_q) && !result_fail |=> !fail_o,
              clk_i, rst_ni)
  `CPN_ASSERT(SliceResponsePerWord, resp_valid |-> owed_q != '0, clk_i, rst_ni)
  `CPN_ASSERT(SliceResponseBound, owed_q <= OwedW'(RespDepth), clk_i, rst_ni)
  `CPN_ASSERT(SliceWordHold, node_word_valid && !node_word_ready |=> node_word_valid && $stable
                             (node_word), clk_i, rst_ni)
  `CPN_ASSERT(SliceResponseHold, resp_valid && !resp_ready |=> resp_valid && $stable(resp), clk_i,
              rst_ni)

  // ownership
  `CPN_ASSERT(SliceLbistNoNodeWord, lbist_owned |-> !node_word_valid, clk_i, rst_ni)
  `CPN_ASSERT(SliceLbistNotActive, lbist_owned |-> !(active_o.valid && active_o.mode != ModeOff),
              clk_i, rst_ni)
  `CPN_ASSERT(SliceStreamNotLbist, owner_stream |-> !lbist_busy, clk_i, rst_ni)
  `CPN_ASSERT(SliceStreamWordOwned, node_word_valid |-> owner_stream || names_core, clk_i, rst_ni)
  `CPN_ASSERT(SliceLbistShiftGranted, shift_o && lbist_owned |-> $past(grant_i), clk_i, rst_ni)
  `CPN_ASSERT(SliceSignatureInLbist, result_signature |-> lbist_owned && lbist_busy, clk_i, rst_ni)
  `CPN_ASSERT(SliceSignatureAfterFirstUnload, tag_signature |-> $past(lbist_compact), clk_i, rst_ni)

  // permit of the current request
  `CPN_ASSERT(SliceGrantOfRequest, tile_grant |-> test_req_o && grant_low_seen_q, clk_i, rst_ni)
  `CPN_ASSERT(SliceRefusalOfRequest, tile_refuse |-> test_req_o && refuse_low_seen_q, clk_i,
              rst_ni)
  `CPN_ASSERT(SliceJoinGranted, $rose(active_on) |-> $past(node_grant && grant_low_seen_q), clk_i,
              rst_ni)

endmodule

`include "cpn_assert.svh"

module cpn_seq
  import cpn_pkg::*;
#(
    parameter int unsigned RespDepth = 5,
    localparam int unsigned IndexW = $clog2(ShiftWords),
    localparam int unsigned OwedW = $clog2(RespDepth + 1)
) (
    input logic clk_i,
    input logic rst_ni,
    input logic rst_sync_ni,

    // shift words from the node
    input  core_word_t word_i,
    input  logic       word_valid_i,
    output logic       word_ready_o,
    input  logic       resp_taken_i,

    input logic [SettleW-1:0] settle_i,

    // lbist words, every one a shift word
    input logic lbist_i,
    input logic lbist_compact_i,
    input logic lbist_final_i,

    // tile controller
    input  logic scan_allow_i,
    input  logic capture_done_i,
    input  logic capture_err_i,
    input  logic abort_i,
    output logic capture_req_o,
    output logic scan_active_o,
    output logic scan_lost_o,

    // scan port
    output logic scan_en_o,
    output logic shift_o,

    // decompressor, loaded on the word handshake
    output logic ring_step_o,
    output logic ring_clear_o,

    // compactor
    output logic                  mask_write_o,
    output logic [    IndexW-1:0] mask_index_o,
    output logic                  mask_compare_o,
    output logic [ShiftWordW-1:0] mask_data_o,
    output logic                  mask_swap_o,
    output logic                  tag_valid_o,
    output logic                  tag_sample_o,
    output logic                  tag_compare_o,
    output logic [  CompactW-1:0] expected_o,
    output logic [  CompactW-1:0] compare_mask_o,
    output logic                  tag_first_o,
    output logic [    IndexW-1:0] tag_index_o,
    output logic                  tag_signature_o,

    output logic idle_o,
    output logic error_o
);

  typedef enum logic [1:0] {
    PhaseMask  = 2'd0,
    PhaseInit  = 2'd1,
    PhaseShift = 2'd2
  } phase_e;

  typedef enum logic [2:0] {
    StIdle    = 3'd0,
    StRise    = 3'd1,
    StShift   = 3'd2,
    StFall    = 3'd3,
    StCapture = 3'd4,
    StError   = 3'd5
  } state_e;

  state_e               state_q;
  state_e               state_d;
  logic   [SettleW-1:0] wait_q;
  logic   [SettleW-1:0] wait_d;
  phase_e               phase_q;
  phase_e               phase_d;
  logic   [ IndexW-1:0] index_q;
  logic   [ IndexW-1:0] index_d;
  logic                 fresh_q;
  logic                 fresh_d;
  logic   [  OwedW-1:0] owed_q;

  // position of the word at the head
  phase_e               phase;
  logic   [ IndexW-1:0] index;
  logic   [ IndexW-1:0] mask_last;
  logic                 is_marker;
  logic                 is_mask;
  logic                 is_init;
  logic                 is_shift;
  logic                 last_mask;
  logic                 last_init;
  logic                 last_shift;

  always_comb begin
    if (lbist_i) begin
      phase = PhaseShift;
      index = fresh_q ? '0 : index_q;
    end else if (fresh_q || word_i.restart) begin
      phase = word_i.mask_reload ? PhaseMask : PhaseInit;
      index = '0;
    end else begin
      phase = phase_q;
      index = index_q;
    end
  end

  assign mask_last = (word_i.mode == ModeCompare) ? IndexW'(MaskWordsCompare - 1) :
      IndexW'(MaskWordsStream - 1);

  assign is_marker = word_i.last;
  assign is_mask = !is_marker && (phase == PhaseMask);
  assign is_init = !is_marker && (phase == PhaseInit);
  assign is_shift = !is_marker && (phase == PhaseShift);
  assign last_mask = index == mask_last;
  assign last_init = index == IndexW'(InitWords - 1);
  assign last_shift = index == IndexW'(ShiftWords - 1);

  // handshake
  logic credit;
  logic shift_open;
  logic marker_open;
  logic fire;
  logic take;
  logic marker_fire;
  logic shift_fire;

  assign credit = owed_q < OwedW'(RespDepth);
  assign shift_open = (state_q == StShift) || (state_q == StError) ||
      ((state_q == StRise) && (wait_q == '0));
  assign marker_open = (state_q != StFall) && (state_q != StCapture);

  always_comb begin
    if (is_marker) begin
      word_ready_o = marker_open;
    end else begin
      word_ready_o = credit && (shift_open || !is_shift);
    end
  end

  assign fire = word_valid_i && word_ready_o;
  assign take = fire && !is_marker;
  assign marker_fire = fire && is_marker;
  assign shift_fire = take && is_shift && (state_q != StError);

  assign ring_step_o = take && !is_mask && (state_q != StError);
  assign ring_clear_o = is_init && (index == '0);

  // pattern count
  always_comb begin
    phase_d = phase_q;
    index_d = index_q;
    fresh_d = fresh_q;
    if (marker_fire || (shift_fire && last_shift && lbist_i && lbist_final_i)) begin
      fresh_d = 1'b1;
    end else if (take) begin
      fresh_d = 1'b0;
      phase_d = phase;
      index_d = index + 1'b1;
      unique case (phase)
        PhaseMask: begin
          if (last_mask) begin
            phase_d = PhaseInit;
            index_d = '0;
          end
        end
        PhaseInit: begin
          if (last_init) begin
            phase_d = PhaseShift;
            index_d = '0;
          end
        end
        PhaseShift: begin
          if (last_shift) begin
            phase_d = lbist_i ? PhaseShift : word_i.mask_reload ? PhaseMask : PhaseInit;
            index_d = '0;
          end
        end
        /* verilator coverage_off */  // every state value is listed above
        default: begin
          phase_d = PhaseMask;
          index_d = '0;
        end
        /* verilator coverage_on */
      endcase
    end
  end

  // scan enable and capture
  logic [SettleW-1:0] rise_wait;
  logic               scan_en_next;
  logic               scan_lost;

  // Scan enable is already up in the first Rise cycle and a shift leaves the
  // cycle after its handshake, so Rise counts one cycle less than the settle.
  assign rise_wait = (settle_i == '0) ? '0 : settle_i - 1'b1;

  always_comb begin
    state_d = state_q;
    wait_d  = wait_q;
    unique case (state_q)
      StIdle: begin
        // An lbist run has no mask or init word to raise scan enable, so its
        // first shift word does that itself while it waits.
        if (abort_i && !lbist_i) begin
          state_d = StError;
        end else if (take || (lbist_i && word_valid_i && !is_marker)) begin
          state_d = StRise;
          wait_d  = rise_wait;
        end
      end
      StRise, StShift: begin
        if (marker_fire) begin
          state_d = StIdle;
        end else if (abort_i && !lbist_i) begin
          state_d = StError;
        end else if (shift_fire && last_shift && lbist_i && lbist_final_i) begin
          state_d = StIdle;
        end else if (shift_fire && last_shift) begin
          state_d = StFall;
          wait_d  = settle_i;
        end else if (state_q == StRise) begin
          if (wait_q == '0) begin
            state_d = StShift;
          end else begin
            wait_d = wait_q - 1'b1;
          end
        end
      end
      StFall: begin
        if (abort_i && !lbist_i) begin
          state_d = StError;
        end else if (wait_q == '0) begin
          state_d = StCapture;
        end else begin
          wait_d = wait_q - 1'b1;
        end
      end
      StCapture: begin
        if (capture_err_i) begin
          state_d = StError;
        end else if (capture_done_i) begin
          if (word_valid_i && is_marker) begin
            state_d = StIdle;
          end else begin
            state_d = StRise;
            wait_d  = rise_wait;
          end
        end
      end
      StError: begin
        if (marker_fire) begin
          state_d = StIdle;
        end
      end
      default: begin
        state_d = StIdle;
      end
    endcase
  end

  // A shift handed to the port keeps scan enable up for its cycle, which also
  // covers the last shift of a pattern and a marker right behind a shift.
  assign scan_en_next = (state_d == StRise) || (state_d == StShift) || shift_fire;

  // Scan enable or a shift that the permit's scan allow holds off cannot be
  // applied to the tile as the stream meant, so the test ends with an error.
  assign scan_lost = scan_en_next && !scan_allow_i;
  assign scan_lost_o = scan_lost;

  // state
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= StIdle;
      wait_q  <= '0;
      phase_q <= PhaseMask;
      index_q <= '0;
      fresh_q <= 1'b1;
      owed_q  <= '0;
    end else begin
      state_q <= scan_lost ? StError : state_d;
      wait_q  <= wait_d;
      phase_q <= phase_d;
      index_q <= index_d;
      fresh_q <= fresh_d;
      owed_q  <= owed_q + OwedW'(take) - OwedW'(resp_taken_i);
    end
  end

  // scan port, gated at the last register
  logic scan_en_q;
  logic shift_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      scan_en_q <= 1'b0;
      shift_q   <= 1'b0;
    end else begin
      scan_en_q <= scan_en_next && scan_allow_i;
      shift_q   <= shift_fire && scan_allow_i;
    end
  end

  assign scan_en_o = scan_en_q;
  assign shift_o   = shift_q;

  // toward the tile controller
  logic scan_active_q;
  logic capture_req_q;

  // While the request is up its next value depends only on the controller's
  // flops, so a bus reset cannot disturb a request that is being served.
  always_ff @(posedge clk_i or negedge rst_sync_ni) begin
    if (!rst_sync_ni) begin
      scan_active_q <= 1'b0;
      capture_req_q <= 1'b0;
    end else begin
      scan_active_q <= scan_en_next;
      if (capture_req_q) begin
        capture_req_q <= !(capture_done_i || capture_err_i);
      end else begin
        capture_req_q <= (state_q == StFall) && (state_d == StCapture);
      end
    end
  end

  assign scan_active_o = scan_active_q;
  assign capture_req_o = capture_req_q;

  // compactor controls
  logic                  mask_write_q;
  logic [    IndexW-1:0] mask_index_q;
  logic                  mask_compare_q;
  logic [ShiftWordW-1:0] mask_data_q;
  logic                  mask_swap_q;
  logic                  tag_valid_q;
  logic                  tag_sample_q;
  logic                  tag_compare_q;
  logic [  CompactW-1:0] expected_q;
  logic [  CompactW-1:0] compare_mask_q;
  logic                  tag_first_q;
  logic [    IndexW-1:0] tag_index_q;
  logic                  tag_signature_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mask_write_q <= 1'b0;
      mask_swap_q <= 1'b0;
      tag_valid_q <= 1'b0;
      tag_sample_q <= 1'b0;
      tag_compare_q <= 1'b0;
      tag_first_q <= 1'b0;
      tag_signature_q <= 1'b0;
    end else begin
      mask_write_q <= take && is_mask;
      mask_swap_q <= shift_fire && (index == '0) && !lbist_i;
      tag_valid_q <= take;
      tag_sample_q <= shift_fire;
      tag_compare_q <= word_i.mode == ModeCompare;
      tag_first_q <= take && (fresh_q || word_i.restart);
      tag_signature_q <= shift_fire && lbist_i && lbist_compact_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mask_index_q <= '0;
      mask_compare_q <= 1'b0;
      mask_data_q <= '0;
      expected_q <= '0;
      compare_mask_q <= '0;
      tag_index_q <= '0;
    end else if (take) begin
      mask_index_q <= index;
      mask_compare_q <= word_i.mode == ModeCompare;
      mask_data_q <= word_i.data;
      expected_q <= word_i.data[2*CompactW-1:CompactW];
      compare_mask_q <= word_i.data[3*CompactW-1:2*CompactW];
      tag_index_q <= index;
    end
  end

  assign mask_write_o = mask_write_q;
  assign mask_index_o = mask_index_q;
  assign mask_compare_o = mask_compare_q;
  assign mask_data_o = mask_data_q;
  assign mask_swap_o = mask_swap_q;
  assign tag_valid_o = tag_valid_q;
  assign tag_sample_o = tag_sample_q;
  assign tag_compare_o = tag_compare_q;
  assign expected_o = expected_q;
  assign compare_mask_o = compare_mask_q;
  assign tag_first_o = tag_first_q;
  assign tag_index_o = tag_index_q;
  assign tag_signature_o = tag_signature_q;

  assign idle_o = (state_q == StIdle) && (owed_q == '0);
  assign error_o = state_q == StError;

  `CPN_ASSERT_KNOWN(SeqScanPortKnown, {scan_en_o, shift_o}, clk_i, rst_ni)
  `CPN_ASSERT_KNOWN(SeqControllerKnown, {capture_req_o, scan_active_o}, clk_i, rst_sync_ni)
  `CPN_ASSERT(SeqWordHold, word_valid_i && !word_ready_o |=> word_valid_i && $stable(word_i),
              clk_i, rst_ni)
  `CPN_ASSERT(
      SeqWordMode,
      word_valid_i && !is_marker |-> (word_i.mode == ModeStream) || (word_i.mode == ModeCompare),
      clk_i, rst_ni)
  `CPN_ASSERT(SeqOwedBound, owed_q <= OwedW'(RespDepth), clk_i, rst_ni)
  `CPN_ASSERT(SeqOwedReturn, resp_taken_i |-> owed_q != '0, clk_i, rst_ni)
  `CPN_ASSERT(SeqIdleNoShiftWord, state_q == StIdle && word_valid_i && !lbist_i |-> !is_shift,
              clk_i, rst_ni)
  `CPN_ASSERT(SeqLbistShiftOnly, lbist_i && word_valid_i |-> is_shift || is_marker, clk_i, rst_ni)
  `CPN_ASSERT(SeqLbistNoInit, lbist_i |-> !ring_clear_o && !mask_swap_o, clk_i, rst_ni)
  `CPN_ASSERT(SeqSignatureOnShift, tag_signature_o |-> tag_sample_o, clk_i, rst_ni)
  `CPN_ASSERT(SeqCaptureState, capture_req_q == (state_q == StCapture), clk_i,
              rst_ni && rst_sync_ni)
  `CPN_ASSERT(SeqNoShiftInError, state_q == StError |-> !shift_fire && !scan_en_next, clk_i, rst_ni)
  `CPN_ASSERT(SeqScanLostIsError, scan_lost |=> state_q == StError, clk_i, rst_ni)
  // A reset low on one edge only may rise before the check on that edge is
  // disabled, and $past then reaches back before the reset, so the sampled
  // reset is part of the condition.
  `CPN_ASSERT(SeqScanPortAsWanted, rst_ni && state_q != StError |->
              scan_en_o == $past(scan_en_next) && shift_o == $past(shift_fire), clk_i, rst_ni)

`ifndef SYNTHESIS
  // A rise wait keeps the settle time it was loaded with, so a CORE_SETTLE
  // write during the wait is checked against the value the wait took.
  logic [  SettleW:0] port_run_q;
  logic [SettleW-1:0] rise_taken_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      port_run_q   <= '0;
      rise_taken_q <= '0;
    end else begin
      if (!scan_en_o) begin
        port_run_q <= '0;
      end else if (port_run_q != '1) begin
        port_run_q <= port_run_q + 1'b1;
      end
      if ((state_d == StRise) && (state_q != StRise)) begin
        rise_taken_q <= rise_wait;
      end
    end
  end
`endif

  `CPN_ASSERT(SeqShiftSettledAtPort,
              shift_o |-> scan_en_o && port_run_q >= (SettleW + 1)'(rise_taken_q), clk_i, rst_ni)

  initial begin
    assert (RespDepth >= 5)
    else $fatal(1, "cpn_seq needs RespDepth of at least 5 for one word per cycle");
    assert (MaskWordsStream <= 2 ** IndexW && InitWords <= 2 ** IndexW)
    else $fatal(1, "cpn_seq index counter too narrow");
  end

endmodule

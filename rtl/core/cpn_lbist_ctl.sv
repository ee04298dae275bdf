`include "cpn_assert.svh"

module cpn_lbist_ctl
  import cpn_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic                   start_i,
    input logic [LbistCountW-1:0] patterns_i,
    input logic [      MisrW-1:0] expected_i,

    // tile controller
    input logic grant_i,
    input logic refuse_i,
    input logic capture_err_i,

    // shift words toward the sequencer
    output core_word_t word_o,
    output logic       word_valid_o,
    input  logic       word_ready_i,
    output logic       word_compact_o,
    output logic       word_final_o,
    input  logic       seq_idle_i,

    // ring, mask and signature
    output logic             load_o,
    output logic             misr_clear_o,
    input  logic [MisrW-1:0] signature_i,

    output logic busy_o,
    output logic done_o,
    output logic pass_o
);

  localparam int unsigned ShiftCountW = $clog2(ShiftWords);

  typedef enum logic [2:0] {
    StIdle    = 3'd0,
    StRequest = 3'd1,
    StRun     = 3'd2,
    StAbort   = 3'd3,
    StDrain   = 3'd4
  } state_e;

  state_e                   state_q;
  state_e                   state_d;
  logic   [ShiftCountW-1:0] shift_q;
  logic   [LbistCountW-1:0] unload_q;
  logic                     failed_q;
  logic                     done_q;
  logic                     pass_q;
  logic                     take;
  logic                     granted;
  logic                     refused;
  logic                     last_shift;
  logic                     final_unload;

  assign take = word_valid_o && word_ready_i;

  assign granted = (state_q == StRequest) && grant_i;
  assign refused = (state_q == StRequest) && refuse_i && !grant_i;
  assign last_shift = shift_q == ShiftCountW'(ShiftWords - 1);
  assign final_unload = unload_q == patterns_i;

  // shift words
  always_comb begin
    word_o = '{last: 1'b0, restart: 1'b0, mode: ModeStream, mask_reload: 1'b0, data: '0};
    word_valid_o = 1'b0;
    if (state_q == StRun) begin
      word_valid_o = 1'b1;
    end else if (state_q == StAbort) begin
      word_o.last  = 1'b1;
      word_valid_o = 1'b1;
    end
  end

  // Unload 0 loads the first pattern and unload n, from 1 on, empties the
  // capture of pattern n-1. The last unload is followed by no capture.
  assign word_compact_o = unload_q != '0;
  assign word_final_o   = final_unload;

  // run
  always_comb begin
    state_d = state_q;
    unique case (state_q)
      StIdle: begin
        if (start_i) begin
          state_d = StRequest;
        end
      end
      StRequest: begin
        if (granted) begin
          state_d = StRun;
        end else if (refused) begin
          state_d = StDrain;
        end
      end
      StRun: begin
        if (take && (failed_q || capture_err_i)) begin
          state_d = StAbort;
        end else if (take && last_shift && final_unload) begin
          state_d = StDrain;
        end
      end
      StAbort: begin
        if (take) begin
          state_d = StDrain;
        end
      end
      // An error that the sequencer took with the final word still needs
      // an end marker to leave its error state.
      StDrain: begin
        if (capture_err_i && !seq_idle_i) begin
          state_d = StAbort;
        end else if (seq_idle_i) begin
          state_d = StIdle;
        end
      end
      default: begin
        state_d = StIdle;
      end
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= StIdle;
      shift_q <= '0;
      unload_q <= '0;
      failed_q <= 1'b0;
    end else begin
      state_q <= state_d;
      if (start_i && (state_q == StIdle)) begin
        shift_q  <= '0;
        unload_q <= '0;
        failed_q <= 1'b0;
      end else begin
        if ((state_q == StRun) && take) begin
          shift_q <= shift_q + 1'b1;
          if (last_shift && !final_unload) begin
            unload_q <= unload_q + 1'b1;
          end
        end
        if (refused || (((state_q == StRun) || (state_q == StDrain)) && capture_err_i)) begin
          failed_q <= 1'b1;
        end
      end
    end
  end

  assign load_o = granted;
  assign misr_clear_o = start_i && (state_q == StIdle);

  // result, held until the next start
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      done_q <= 1'b0;
      pass_q <= 1'b0;
    end else begin
      done_q <= (state_q == StDrain) && seq_idle_i;
      if (start_i && (state_q == StIdle)) begin
        pass_q <= 1'b0;
      end else if ((state_q == StDrain) && seq_idle_i) begin
        pass_q <= !failed_q && (signature_i == expected_i);
      end
    end
  end

  assign busy_o = state_q != StIdle;
  assign done_o = done_q;
  assign pass_o = pass_q;

  `CPN_ASSERT(LbistRunAfterGrant, $rose(state_q == StRun) |-> $past(grant_i), clk_i, rst_ni)
  `CPN_ASSERT(LbistWordHold, word_valid_o && !word_ready_i |=> word_valid_o && $stable(word_o)
                             && $stable({word_compact_o, word_final_o}), clk_i, rst_ni)
  `CPN_ASSERT(LbistStartWhenIdle, start_i |-> state_q == StIdle, clk_i, rst_ni)
  `CPN_ASSERT(LbistDonePulse, done_o |=> !done_o, clk_i, rst_ni)
  `CPN_ASSERT(LbistUnloadBound, busy_o |-> unload_q <= patterns_i, clk_i, rst_ni)

endmodule

`include "cpn_assert.svh"

module cpn_tap_fsm
  import cpn_tap_pkg::*;
(
    input  logic       tck_i,
    input  logic       rst_ni,
    input  logic       tms_i,
    output tap_state_e state_o
);

  tap_state_e state_q;
  tap_state_e state_d;

  always_comb begin
    state_d = state_q;
    unique case (state_q)
      TestLogicReset: state_d = tms_i ? TestLogicReset : RunTestIdle;
      RunTestIdle:    state_d = tms_i ? SelectDrScan : RunTestIdle;
      SelectDrScan:   state_d = tms_i ? SelectIrScan : CaptureDr;
      CaptureDr:      state_d = tms_i ? Exit1Dr : ShiftDr;
      ShiftDr:        state_d = tms_i ? Exit1Dr : ShiftDr;
      Exit1Dr:        state_d = tms_i ? UpdateDr : PauseDr;
      PauseDr:        state_d = tms_i ? Exit2Dr : PauseDr;
      Exit2Dr:        state_d = tms_i ? UpdateDr : ShiftDr;
      UpdateDr:       state_d = tms_i ? SelectDrScan : RunTestIdle;
      SelectIrScan:   state_d = tms_i ? TestLogicReset : CaptureIr;
      CaptureIr:      state_d = tms_i ? Exit1Ir : ShiftIr;
      ShiftIr:        state_d = tms_i ? Exit1Ir : ShiftIr;
      Exit1Ir:        state_d = tms_i ? UpdateIr : PauseIr;
      PauseIr:        state_d = tms_i ? Exit2Ir : PauseIr;
      Exit2Ir:        state_d = tms_i ? UpdateIr : ShiftIr;
      UpdateIr:       state_d = tms_i ? SelectDrScan : RunTestIdle;
      /* verilator coverage_off */  // every state value is listed above
      default:        state_d = TestLogicReset;
      /* verilator coverage_on */
    endcase
  end

  always_ff @(posedge tck_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= TestLogicReset;
    end else begin
      state_q <= state_d;
    end
  end

  assign state_o = state_q;

  `CPN_ASSERT_KNOWN(TapStateKnown, state_q, tck_i, rst_ni)
  `CPN_ASSERT(TapResetState, $rose(rst_ni) |-> state_q == TestLogicReset, tck_i, rst_ni)
  `CPN_ASSERT(TapFiveOnesReset, tms_i [* 5] |=> state_q == TestLogicReset, tck_i, rst_ni)
  `CPN_ASSERT(TapResetHold, state_q == TestLogicReset && tms_i |=> state_q == TestLogicReset,
              tck_i, rst_ni)
  `CPN_ASSERT(TapIdleHold, state_q == RunTestIdle && !tms_i |=> state_q == RunTestIdle, tck_i,
              rst_ni)
  `CPN_ASSERT(TapUpdateDrEntry, state_q == UpdateDr |-> $past(state_q) inside {Exit1Dr, Exit2Dr},
              tck_i, rst_ni)
  `CPN_ASSERT(TapUpdateIrEntry, state_q == UpdateIr |-> $past(state_q) inside {Exit1Ir, Exit2Ir},
              tck_i, rst_ni)
  `CPN_ASSERT(TapShiftDrEntry, state_q == ShiftDr |-> $past(state_q)
                               inside {CaptureDr, ShiftDr, Exit2Dr}, tck_i, rst_ni)
  `CPN_ASSERT(TapShiftIrEntry, state_q == ShiftIr |-> $past(state_q)
                               inside {CaptureIr, ShiftIr, Exit2Ir}, tck_i, rst_ni)

endmodule

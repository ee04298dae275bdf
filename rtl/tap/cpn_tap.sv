`include "cpn_assert.svh"

module cpn_tap
  import cpn_pkg::*;
  import cpn_tap_pkg::*;
#(
    parameter int unsigned SyncStages = 2
) (
    // jtag
    input  logic tck_i,
    input  logic trst_ni,
    input  logic tms_i,
    input  logic tdi_i,
    output logic tdo_o,

    // bus domain
    input  logic     clk_i,
    input  logic     rst_ni,
    input  logic     bus_rst_ni,
    output reg_req_t req_o,
    output logic     req_valid_o,
    input  logic     req_ready_i,
    input  reg_rsp_t rsp_i,
    input  logic     rsp_valid_i
);

  localparam int unsigned AccessPadW = AccessW - StatusW - WordW;

  // reset
  // Asserts at once and releases on tck. The host must hold TMS high for the
  // first two edges after the release, which are spent in reset.
  logic trst_n;

  cpn_rst_sync #(
      .SyncAssert(1'b0)
  ) u_trst_sync (
      .clk_i (tck_i),
      .rst_ni(trst_ni),
      .rst_no(trst_n)
  );

  // controller
  tap_state_e state;

  cpn_tap_fsm u_fsm (
      .tck_i  (tck_i),
      .rst_ni (trst_n),
      .tms_i  (tms_i),
      .state_o(state)
  );

  // instruction register
  logic       [IrW-1:0] ir_shift_q;
  logic       [IrW-1:0] ir_q;
  tap_instr_e           instr;

  always_ff @(posedge tck_i or negedge trst_n) begin
    if (!trst_n) begin
      ir_shift_q <= IrCapture;
      ir_q       <= InstrIdcode;
    end else begin
      if (state == CaptureIr) begin
        ir_shift_q <= IrCapture;
      end else if (state == ShiftIr) begin
        ir_shift_q <= {tdi_i, ir_shift_q[IrW-1:1]};
      end
      if (state == TestLogicReset) begin
        ir_q <= InstrIdcode;
      end else if (state == UpdateIr) begin
        ir_q <= ir_shift_q;
      end
    end
  end

  // unknown codes select the bypass register
  always_comb begin
    unique case (ir_q)
      InstrIdcode:    instr = InstrIdcode;
      InstrRegAccess: instr = InstrRegAccess;
      InstrRegStatus: instr = InstrRegStatus;
      default:        instr = InstrBypass;
    endcase
  end

  // data registers
  tap_status_t               status;
  logic        [  WordW-1:0] rdata;
  logic                      bypass_q;
  logic        [IdcodeW-1:0] idcode_q;
  logic        [AccessW-1:0] access_q;
  logic        [StatusW-1:0] status_q;
  logic                      capture;
  logic                      shift;
  logic                      launch;
  logic                      dr_out;

  assign capture = (state == CaptureDr);
  assign shift   = (state == ShiftDr);
  assign launch  = (state == UpdateDr) && (instr == InstrRegAccess);

  always_ff @(posedge tck_i or negedge trst_n) begin
    if (!trst_n) begin
      bypass_q <= 1'b0;
      idcode_q <= '0;
      access_q <= '0;
      status_q <= '0;
    end else begin
      unique case (instr)
        InstrIdcode: begin
          if (capture) begin
            idcode_q <= TapIdcode;
          end else if (shift) begin
            idcode_q <= {tdi_i, idcode_q[IdcodeW-1:1]};
          end
        end

        InstrRegAccess: begin
          if (capture) begin
            access_q <= {AccessPadW'(0), status, rdata};
          end else if (shift) begin
            access_q <= {tdi_i, access_q[AccessW-1:1]};
          end
        end

        InstrRegStatus: begin
          if (capture) begin
            status_q <= status;
          end else if (shift) begin
            status_q <= {tdi_i, status_q[StatusW-1:1]};
          end
        end

        default: begin
          if (capture) begin
            bypass_q <= 1'b0;
          end else if (shift) begin
            bypass_q <= tdi_i;
          end
        end
      endcase
    end
  end

  always_comb begin
    unique case (instr)
      InstrIdcode:    dr_out = idcode_q[0];
      InstrRegAccess: dr_out = access_q[0];
      InstrRegStatus: dr_out = status_q[0];
      default:        dr_out = bypass_q;
    endcase
  end

  // tdo
  // Changes on the falling edge and is low outside the two shift states,
  // because the port has no output enable.
  logic tdo_q;

  always_ff @(negedge tck_i or negedge trst_n) begin
    if (!trst_n) begin
      tdo_q <= 1'b0;
    end else if (state == ShiftIr) begin
      tdo_q <= ir_shift_q[0];
    end else if (state == ShiftDr) begin
      tdo_q <= dr_out;
    end else begin
      tdo_q <= 1'b0;
    end
  end

  assign tdo_o = tdo_q;

  // register access crossing
  cpn_tap_if #(
      .SyncStages(SyncStages)
  ) u_if (
      .tck_i       (tck_i),
      .trst_ni     (trst_n),
      .launch_i    (launch),
      .launch_req_i(reg_req_t'(access_q)),
      .status_o    (status),
      .rdata_o     (rdata),
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .bus_rst_ni  (bus_rst_ni),
      .req_o       (req_o),
      .req_valid_o (req_valid_o),
      .req_ready_i (req_ready_i),
      .rsp_i       (rsp_i),
      .rsp_valid_i (rsp_valid_i)
  );

  `CPN_ASSERT(TapIrResetCode, state == TestLogicReset |=> ir_q == InstrIdcode, tck_i, trst_n)
  `CPN_ASSERT(TapIrStableOutsideUpdate, state != UpdateIr && state != TestLogicReset |=> $stable
                                        (ir_q), tck_i, trst_n)
  `CPN_ASSERT(TapLaunchOnlyUpdate, launch |-> state == UpdateDr, tck_i, trst_n)
  `CPN_ASSERT(TapTdoLowOutsideShift, !(state inside {ShiftDr, ShiftIr}) |-> !tdo_o, tck_i, trst_n)
  `CPN_ASSERT_KNOWN(TapTdoKnown, tdo_o, tck_i, trst_n)

endmodule

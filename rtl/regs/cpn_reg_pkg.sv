package cpn_reg_pkg;

  import cpn_pkg::*;

  // identity
  localparam logic [15:0] IdCode = 16'hC0E5;
  localparam logic [7:0] IdVersion = 8'h01;
  localparam int unsigned IdCoresW = 8;

  // global offsets
  localparam logic [RegAddrW-1:0] OffsetId = 13'h000;
  localparam logic [RegAddrW-1:0] OffsetCtrl = 13'h004;
  localparam logic [RegAddrW-1:0] OffsetWidth = 13'h008;
  localparam logic [RegAddrW-1:0] OffsetErr = 13'h00C;
  localparam logic [RegAddrW-1:0] OffsetIrqEn = 13'h010;
  localparam logic [RegAddrW-1:0] OffsetStaleCnt = 13'h014;
  localparam logic [RegAddrW-1:0] OffsetCrcCnt = 13'h018;
  localparam logic [RegAddrW-1:0] OffsetEpoch = 13'h01C;
  localparam logic [RegAddrW-1:0] OffsetTimeoutScale = 13'h020;
  localparam logic [RegAddrW-1:0] OffsetDrainTimeout = 13'h024;
  localparam logic [RegAddrW-1:0] OffsetIsoTimeout = 13'h028;
  localparam logic [RegAddrW-1:0] OffsetResetTimeout = 13'h02C;
  localparam logic [RegAddrW-1:0] OffsetOccTimeout = 13'h030;

  // staging group
  localparam logic [RegAddrW-1:0] StagingBase = 13'h100;
  localparam logic [RegAddrW-1:0] StagingEnd = 13'h200;
  localparam logic [RegAddrW-1:0] OffsetStageEpoch = 13'h100;
  localparam logic [RegAddrW-1:0] OffsetStageFrame = 13'h104;
  localparam logic [RegAddrW-1:0] OffsetLaunch = 13'h108;
  localparam logic [RegAddrW-1:0] OffsetLaunchStatus = 13'h10C;
  localparam logic [RegAddrW-1:0] OffsetStageRecord = 13'h140;
  localparam int unsigned StageRecordStride = 4;

  // core windows
  localparam logic [RegAddrW-1:0] CoreWindowBase = 13'h400;
  localparam int unsigned CoreWindowShift = 8;
  localparam int unsigned CoreIndexW = RegAddrW - CoreWindowShift;
  localparam logic [CoreWindowShift-1:0] OffsetCoreStatus = 8'h00;
  localparam logic [CoreWindowShift-1:0] OffsetCoreSettle = 8'h04;
  localparam logic [CoreWindowShift-1:0] OffsetLbistCtrl = 8'h08;
  localparam logic [CoreWindowShift-1:0] OffsetLbistPatterns = 8'h0C;
  localparam logic [CoreWindowShift-1:0] OffsetLbistSeedLo = 8'h10;
  localparam logic [CoreWindowShift-1:0] OffsetLbistSeedHi = 8'h14;
  localparam logic [CoreWindowShift-1:0] OffsetLbistExpectedLo = 8'h18;
  localparam logic [CoreWindowShift-1:0] OffsetLbistExpectedHi = 8'h1C;
  localparam logic [CoreWindowShift-1:0] OffsetLbistSignatureLo = 8'h20;
  localparam logic [CoreWindowShift-1:0] OffsetLbistSignatureHi = 8'h24;
  localparam logic [CoreWindowShift-1:0] OffsetDiagCtrl = 8'h28;
  localparam logic [CoreWindowShift-1:0] OffsetDiagCount = 8'h2C;
  localparam logic [CoreWindowShift-1:0] OffsetDiagEntry = 8'h30;
  localparam int unsigned DiagEntryStride = 8;
  localparam int unsigned DiagEntryShift = 3;
  localparam logic [CoreWindowShift-1:0] OffsetLbistMask = 8'h60;
  localparam int unsigned LbistMaskStride = 4;
  localparam int unsigned LbistMaskWords = NumChains / WordW;

  // CTRL
  localparam int unsigned CtrlCounterClearBit = 0;

  // ERR and IRQ_EN
  localparam int unsigned ErrEventW = 7;
  localparam int unsigned ErrSummaryBit = 7;
  localparam int unsigned ErrLbistDoneBit = 8;
  localparam int unsigned ErrLbistRefusedBit = 9;
  localparam int unsigned ErrLaunchRefusedBit = 10;
  localparam int unsigned ErrLayoutLostBit = 11;
  localparam int unsigned ErrStrayAckBit = 12;
  localparam int unsigned ErrCaptureRefusedBit = 13;
  localparam int unsigned ErrW = 14;

  // timeout registers, decoded as one select with an index
  localparam int unsigned TimeoutSlotScale = 0;
  localparam int unsigned TimeoutSlotDrain = 1;
  localparam int unsigned TimeoutSlotIso = 2;
  localparam int unsigned TimeoutSlotReset = 3;
  localparam int unsigned TimeoutSlotOcc = 4;
  localparam int unsigned TimeoutCounts = 4;

  // STALE_CNT and CRC_CNT
  localparam int unsigned CounterW = 16;

  // EPOCH
  localparam int unsigned EpochActiveLsb = 0;
  localparam int unsigned EpochActiveValidBit = 4;
  localparam int unsigned EpochActiveRetiredBit = 5;
  localparam int unsigned EpochPendingLsb = 8;
  localparam int unsigned EpochPendingValidBit = 12;

  // STAGE_EPOCH, LAUNCH and LAUNCH_STATUS
  localparam int unsigned StageEpochW = EpochW - 1;
  localparam int unsigned LaunchBit = 0;
  localparam int unsigned LaunchAppendBit = 1;
  localparam int unsigned LaunchOutstandingBit = 0;
  localparam int unsigned LaunchAcceptedBit = 1;
  localparam int unsigned LaunchRefusedBit = 2;
  localparam int unsigned LaunchRejectedBit = 3;

  // CORE_STATUS
  localparam int unsigned StatusFailBit = 0;
  localparam int unsigned StatusErrLsb = 1;
  localparam int unsigned StatusLbistRefusedBit = 4;
  localparam int unsigned StatusLbistDoneBit = 5;
  localparam int unsigned StatusLbistPassBit = 6;
  localparam int unsigned StatusLbistBusyBit = 7;
  localparam int unsigned StatusGrantBit = 8;
  localparam int unsigned StatusOwnerLsb = 9;
  localparam int unsigned StatusWriteRefusedBit = 11;
  localparam int unsigned StatusStrayAckBit = 12;
  localparam int unsigned StatusCaptureRefusedBit = 13;
  localparam int unsigned StatusPhaseLsb = 14;
  localparam int unsigned CoreErrW = $bits(core_err_t);

  // LBIST_CTRL, DIAG_CTRL and the diagnosis words
  localparam int unsigned LbistStartBit = 0;
  localparam int unsigned DiagClearBit = 0;
  localparam int unsigned DiagEntriesW = $clog2(DiagEntries + 1);
  localparam int unsigned DiagCountEntriesLsb = 16;
  localparam int unsigned DiagEntryShiftLsb = 16;
  localparam int unsigned DiagEntryMismatchLsb = 8;

  typedef enum logic [4:0] {
    SelNone             = 5'd0,
    SelId               = 5'd1,
    SelCtrl             = 5'd2,
    SelWidth            = 5'd3,
    SelErr              = 5'd4,
    SelIrqEn            = 5'd5,
    SelStaleCnt         = 5'd6,
    SelCrcCnt           = 5'd7,
    SelEpoch            = 5'd8,
    SelCoreStatus       = 5'd9,
    SelCoreSettle       = 5'd10,
    SelLbistCtrl        = 5'd11,
    SelLbistPatterns    = 5'd12,
    SelLbistSeedLo      = 5'd13,
    SelLbistSeedHi      = 5'd14,
    SelLbistExpectedLo  = 5'd15,
    SelLbistExpectedHi  = 5'd16,
    SelLbistSignatureLo = 5'd17,
    SelLbistSignatureHi = 5'd18,
    SelDiagCtrl         = 5'd19,
    SelDiagCount        = 5'd20,
    SelDiagEntryA       = 5'd21,
    SelDiagEntryB       = 5'd22,
    SelLbistMask        = 5'd23,
    SelStageEpoch       = 5'd24,
    SelStageFrame       = 5'd25,
    SelLaunch           = 5'd26,
    SelLaunchStatus     = 5'd27,
    SelStageRecord      = 5'd28,
    SelTimeout          = 5'd29
  } reg_sel_e;

  // registers frozen while a launch is outstanding
  function automatic logic staging_group(input reg_sel_e sel);
    return sel inside {SelStageEpoch, SelStageFrame, SelLaunch, SelLaunchStatus, SelStageRecord};
  endfunction

  // registers of a core window that only an idle core accepts
  function automatic logic core_guarded(input reg_sel_e sel);
    return sel inside {SelLbistPatterns, SelLbistSeedLo, SelLbistSeedHi, SelLbistExpectedLo,
                       SelLbistExpectedHi, SelLbistMask};
  endfunction

  function automatic logic core_window(input reg_sel_e sel);
    return sel inside {SelCoreStatus, SelCoreSettle, SelLbistCtrl, SelLbistPatterns,
                       SelLbistSeedLo, SelLbistSeedHi, SelLbistExpectedLo, SelLbistExpectedHi,
                       SelLbistSignatureLo, SelLbistSignatureHi, SelDiagCtrl, SelDiagCount,
                       SelDiagEntryA, SelDiagEntryB, SelLbistMask};
  endfunction

  typedef enum logic {
    PortApb = 1'b0,
    PortTap = 1'b1
  } reg_port_e;

endpackage

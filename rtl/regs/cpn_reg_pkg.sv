package cpn_reg_pkg;

  import cpn_pkg::*;

  // identity
  localparam logic [15:0] IdCode = 16'hC0E5;
  localparam logic [7:0] IdVersion = 8'h01;

  // global offsets
  localparam logic [RegAddrW-1:0] OffsetId = 13'h000;
  localparam logic [RegAddrW-1:0] OffsetCtrl = 13'h004;
  localparam logic [RegAddrW-1:0] OffsetWidth = 13'h008;
  localparam logic [RegAddrW-1:0] OffsetErr = 13'h00C;
  localparam logic [RegAddrW-1:0] OffsetIrqEn = 13'h010;
  localparam logic [RegAddrW-1:0] OffsetStaleCnt = 13'h014;
  localparam logic [RegAddrW-1:0] OffsetCrcCnt = 13'h018;
  localparam logic [RegAddrW-1:0] OffsetEpoch = 13'h01C;

  // core windows
  localparam logic [RegAddrW-1:0] CoreWindowBase = 13'h400;
  localparam int unsigned CoreWindowShift = 8;
  localparam int unsigned CoreIndexW = RegAddrW - CoreWindowShift;
  localparam logic [CoreWindowShift-1:0] OffsetCoreStatus = 8'h00;
  localparam logic [CoreWindowShift-1:0] OffsetCoreSettle = 8'h04;

  // fields
  localparam int unsigned CtrlCounterClearBit = 0;
  localparam int unsigned ErrEventW = 7;
  localparam int unsigned ErrSummaryBit = 7;
  localparam int unsigned ErrW = 8;
  localparam int unsigned CounterW = 16;
  localparam int unsigned StatusFailBit = 0;
  localparam int unsigned StatusErrLsb = 1;
  localparam int unsigned StatusGrantBit = 8;
  localparam int unsigned CoreErrW = $bits(core_err_t);

  typedef enum logic [3:0] {
    SelNone       = 4'd0,
    SelId         = 4'd1,
    SelCtrl       = 4'd2,
    SelWidth      = 4'd3,
    SelErr        = 4'd4,
    SelIrqEn      = 4'd5,
    SelStaleCnt   = 4'd6,
    SelCrcCnt     = 4'd7,
    SelEpoch      = 4'd8,
    SelCoreStatus = 4'd9,
    SelCoreSettle = 4'd10
  } reg_sel_e;

  typedef enum logic {
    PortApb = 1'b0,
    PortTap = 1'b1
  } reg_port_e;

endpackage

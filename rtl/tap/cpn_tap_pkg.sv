package cpn_tap_pkg;

  import cpn_pkg::*;

  // controller states, with the state assignment of the standard's example
  typedef enum logic [3:0] {
    TestLogicReset = 4'hF,
    RunTestIdle    = 4'hC,
    SelectDrScan   = 4'h7,
    CaptureDr      = 4'h6,
    ShiftDr        = 4'h2,
    Exit1Dr        = 4'h1,
    PauseDr        = 4'h3,
    Exit2Dr        = 4'h0,
    UpdateDr       = 4'h5,
    SelectIrScan   = 4'h4,
    CaptureIr      = 4'hE,
    ShiftIr        = 4'hA,
    Exit1Ir        = 4'h9,
    PauseIr        = 4'hB,
    Exit2Ir        = 4'h8,
    UpdateIr       = 4'hD
  } tap_state_e;

  // instruction register
  localparam int unsigned IrW = 4;
  localparam logic [IrW-1:0] IrCapture = 4'b0001;

  typedef enum logic [IrW-1:0] {
    InstrIdcode    = 4'b0001,
    InstrRegAccess = 4'b1000,
    InstrRegStatus = 4'b1001,
    InstrBypass    = 4'b1111
  } tap_instr_e;

  // Placeholder identification code: version 1, part number 0xC0E5 and a
  // manufacturer field of zero. The manufacturer code must be replaced by the
  // one assigned to the chip maker before tape-out.
  localparam int unsigned IdcodeW = 32;
  localparam logic [IdcodeW-1:0] TapIdcode = 32'h1C0E_5001;

  // register access data register, shifted in from bit 0
  localparam int unsigned AccessW = 1 + RegAddrW + WordW;

  localparam int unsigned DoneCountW = 2;

  // status of the last access, bit 0 first
  typedef struct packed {
    logic [DoneCountW-1:0] done_count;
    logic                  ignored;
    logic                  dropped;
    logic                  error;
    logic                  busy;
  } tap_status_t;

  localparam int unsigned StatusW = $bits(tap_status_t);

endpackage

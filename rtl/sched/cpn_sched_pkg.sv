package cpn_sched_pkg;

  import cpn_pkg::WordW;
  import cpn_pkg::EpochW;

  // geometry
  localparam int unsigned MaxTiles = 24;
  localparam int unsigned TileIdW = 5;
  localparam int unsigned FlashAddrW = 32;
  localparam int unsigned NetAddrW = 16;
  localparam int unsigned SlaveAddrW = 12;

  // read dma
  localparam int unsigned MaxBurstBeats = 16;
  localparam int unsigned MaxOutstanding = 4;
  localparam int unsigned PageBytes = 4096;
  localparam int unsigned DmaLenW = 20;
  localparam logic [1:0] AxiBurstIncr = 2'b01;
  localparam logic [1:0] AxiRespOkay = 2'b00;
  localparam logic [1:0] AxiRespExOkay = 2'b01;
  localparam logic [1:0] AxiRespSlvErr = 2'b10;
  localparam logic [1:0] AxiRespDecErr = 2'b11;

  // register fields
  localparam int unsigned PrescaleW = 16;
  localparam int unsigned GraceW = 16;
  localparam int unsigned PeriodW = 24;
  localparam int unsigned StrideW = 16;
  localparam int unsigned ReturnTimeoutW = 24;
  localparam int unsigned PollTimeoutW = 24;
  localparam int unsigned ApbTimeoutW = 16;
  localparam int unsigned CounterW = 16;
  localparam int unsigned WaitW = 24;
  localparam int unsigned CmdIndexW = 12;
  localparam int unsigned LogEntries = 4;
  localparam int unsigned LogFillW = 3;
  localparam int unsigned ReturnCountW = 16;
  localparam int unsigned RunNumberW = 16;

  // reset values
  localparam logic [15:0] IdCode = 16'hC0E6;
  localparam logic [7:0] IdVersion = 8'h01;
  localparam logic [PrescaleW-1:0] ResetPrescale = PrescaleW'(399);
  localparam logic [GraceW-1:0] ResetGrace = GraceW'(16);
  localparam logic [StrideW-1:0] ResetStride = StrideW'(16'h0100);
  localparam logic [NetAddrW-1:0] ResetEpochAddr = NetAddrW'(16'h001C);
  localparam logic [ReturnTimeoutW-1:0] ResetReturnTimeout = ReturnTimeoutW'(24'h01_0000);
  localparam logic [PollTimeoutW-1:0] ResetPollTimeout = PollTimeoutW'(24'h10_0000);
  localparam logic [ApbTimeoutW-1:0] ResetApbTimeout = ApbTimeoutW'(16'h0400);

  // command index of the run-start sequence in results and log entries
  localparam logic [CmdIndexW-1:0] RunStartIndex = '1;

  // register offsets
  localparam logic [SlaveAddrW-1:0] RegId = 12'h000;
  localparam logic [SlaveAddrW-1:0] RegCtrl = 12'h004;
  localparam logic [SlaveAddrW-1:0] RegStatus = 12'h008;
  localparam logic [SlaveAddrW-1:0] RegIrqStatus = 12'h00C;
  localparam logic [SlaveAddrW-1:0] RegIrqEnable = 12'h010;
  localparam logic [SlaveAddrW-1:0] RegPrescale = 12'h014;
  localparam logic [SlaveAddrW-1:0] RegGrace = 12'h018;
  localparam logic [SlaveAddrW-1:0] RegTileStride = 12'h01C;
  localparam logic [SlaveAddrW-1:0] RegEpochAddr = 12'h020;
  localparam logic [SlaveAddrW-1:0] RegReturnTimeout = 12'h024;
  localparam logic [SlaveAddrW-1:0] RegPollTimeout = 12'h028;
  localparam logic [SlaveAddrW-1:0] RegApbTimeout = 12'h02C;
  localparam logic [SlaveAddrW-1:0] RegRunNow = 12'h030;
  localparam logic [SlaveAddrW-1:0] RegHold = 12'h034;
  localparam logic [SlaveAddrW-1:0] RegOverdue = 12'h038;
  localparam logic [SlaveAddrW-1:0] RegDue = 12'h03C;
  localparam logic [SlaveAddrW-1:0] RegRunCount = 12'h040;
  localparam logic [SlaveAddrW-1:0] RegPassCount = 12'h044;
  localparam logic [SlaveAddrW-1:0] RegFailCount = 12'h048;
  localparam logic [SlaveAddrW-1:0] RegNotRunCount = 12'h04C;
  localparam logic [SlaveAddrW-1:0] RegErrorCount = 12'h050;
  localparam logic [SlaveAddrW-1:0] RegOverdueCount = 12'h054;
  localparam logic [SlaveAddrW-1:0] RegLogCount = 12'h058;
  localparam logic [SlaveAddrW-1:0] RegLogBase = 12'h060;
  localparam logic [SlaveAddrW-1:0] RegTileBase = 12'h100;
  localparam int unsigned TileWindowBytes = 16;
  localparam logic [3:0] TileProg = 4'h0;
  localparam logic [3:0] TilePeriod = 4'h4;
  localparam logic [3:0] TileCtrl = 4'h8;
  localparam logic [3:0] TileResult = 4'hC;

  // CTRL bits
  localparam int unsigned CtrlEnableBit = 0;
  localparam int unsigned CtrlAbortBit = 1;
  localparam int unsigned CtrlCounterClearBit = 2;
  localparam int unsigned CtrlLogClearBit = 3;

  // IRQ_STATUS and IRQ_EN bits
  localparam int unsigned IrqFailBit = 0;
  localparam int unsigned IrqNotRunBit = 1;
  localparam int unsigned IrqErrorBit = 2;
  localparam int unsigned IrqOverdueBit = 3;
  localparam int unsigned IrqW = 4;

  // command word
  typedef enum logic [3:0] {
    OpEnd    = 4'h0,
    OpStream = 4'h1,
    OpWrite  = 4'h2,
    OpCheck  = 4'h3,
    OpPoll   = 4'h4,
    OpWait   = 4'h5
  } opcode_e;

  localparam int unsigned OpcodeLsb = 28;
  localparam int unsigned FlagBit = 27;
  localparam int unsigned VerdictBit = 26;

  typedef struct packed {
    logic [3:0]           opcode;
    logic                 retarget;
    logic [6:0]           reserved;
    logic [DmaLenW-1:0]   length;
  } cmd_stream_t;

  typedef struct packed {
    logic [3:0]           opcode;
    logic                 relative;
    logic                 not_run;
    logic [9:0]           reserved;
    logic [NetAddrW-1:0]  addr;
  } cmd_access_t;

  typedef struct packed {
    logic [3:0]           opcode;
    logic [3:0]           reserved;
    logic [WaitW-1:0]     ticks;
  } cmd_wait_t;

  // run outcome
  typedef enum logic [2:0] {
    ResultNone   = 3'd0,
    ResultPass   = 3'd1,
    ResultFail   = 3'd2,
    ResultNotRun = 3'd3,
    ResultError  = 3'd4
  } result_e;

  typedef enum logic [3:0] {
    ErrNone          = 4'd0,
    ErrFlashData     = 4'd1,
    ErrAxiSlvErr     = 4'd2,
    ErrAxiDecErr     = 4'd3,
    ErrFormat        = 4'd4,
    ErrReturnMissing = 4'd5,
    ErrReturnExtra   = 4'd6,
    ErrReturnCrc     = 4'd7,
    ErrReturnTimeout = 4'd8,
    ErrApb           = 4'd9,
    ErrApbTimeout    = 4'd10,
    ErrAbort         = 4'd11
  } error_e;

  typedef struct packed {
    logic [TileIdW-1:0]   tile;
    result_e              result;
    error_e               error;
    logic [CmdIndexW-1:0] index;
    logic [WordW-1:0]     value;
  } run_result_t;

  // LOG_A layout
  typedef struct packed {
    logic [3:0]           reserved3;
    logic [CmdIndexW-1:0] index;
    error_e               error;
    logic                 reserved2;
    result_e              result;
    logic [2:0]           reserved1;
    logic [TileIdW-1:0]   tile;
  } log_word_t;

  // command unit phase in STATUS
  typedef enum logic [1:0] {
    PhaseIdle    = 2'd0,
    PhaseStart   = 2'd1,
    PhaseProgram = 2'd2,
    PhaseCleanup = 2'd3
  } run_phase_e;

  // rewriter operations
  typedef enum logic [1:0] {
    RwOpReset  = 2'd0,
    RwOpStream = 2'd1
  } rw_op_e;

  typedef struct packed {
    rw_op_e                op;
    logic                  retarget;
    logic [DmaLenW-1:0]    length;
    logic [FlashAddrW-1:0] base;
  } rw_cmd_t;

  typedef struct packed {
    error_e                error;
    logic [FlashAddrW-1:0] addr;
  } rw_status_t;

  // packets sent or returned, by kind
  typedef struct packed {
    logic sync;
    logic cfg;
    logic data;
  } pkt_count_t;

  // dma request and word
  typedef struct packed {
    logic [FlashAddrW-1:0] addr;
    logic [DmaLenW-1:0]    words;
  } dma_req_t;

  typedef struct packed {
    logic [1:0]       resp;
    logic             last;
    logic [WordW-1:0] data;
  } dma_word_t;

  // apb master request and answer
  typedef struct packed {
    logic                 write;
    logic [NetAddrW-1:0]  addr;
    logic [WordW-1:0]     wdata;
  } apb_req_t;

  typedef struct packed {
    logic             error;
    logic             timeout;
    logic [WordW-1:0] rdata;
  } apb_rsp_t;

  // network EPOCH register fields read at run start
  localparam int unsigned EpochActiveLsb = 0;
  localparam int unsigned EpochActiveValidBit = 4;
  localparam int unsigned EpochPendingLsb = 8;
  localparam int unsigned EpochPendingValidBit = 12;
  localparam int unsigned StreamEpochW = EpochW - 1;

endpackage

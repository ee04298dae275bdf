`include "cpn_assert.svh"

module cpn_sched_regs
  import cpn_pkg::WordW;
  import cpn_sched_pkg::*;
#(
    parameter int unsigned NumTiles = 16
) (
    input logic clk_i,
    input logic rst_ni,

    // apb
    input  logic                  psel_i,
    input  logic                  penable_i,
    input  logic                  pwrite_i,
    input  logic [SlaveAddrW-1:0] paddr_i,
    input  logic [     WordW-1:0] pwdata_i,
    output logic [     WordW-1:0] prdata_o,
    output logic                  pready_o,
    output logic                  pslverr_o,

    output logic irq_o,

    // scheduler settings
    output logic                              enable_o,
    output logic [PrescaleW-1:0]              prescale_o,
    output logic [   GraceW-1:0]              grace_o,
    output logic [ NumTiles-1:0]              tile_enable_o,
    output logic [ NumTiles-1:0][PeriodW-1:0] period_o,
    output logic [ NumTiles-1:0]              run_now_set_o,
    output logic [ NumTiles-1:0]              hold_clear_o,
    output logic [ NumTiles-1:0]              overdue_clear_o,
    output logic                              stopped_clear_o,
    output logic                              counter_clear_o,

    // scheduler flags
    input logic [NumTiles-1:0] due_i,
    input logic [NumTiles-1:0] overdue_i,
    input logic [NumTiles-1:0] hold_i,
    input logic [NumTiles-1:0] run_now_pending_i,
    input logic                stopped_i,
    input logic                overdue_event_i,
    input logic [CounterW-1:0] overdue_count_i,

    // run settings
    output logic [      NumTiles-1:0][FlashAddrW-1:0] prog_o,
    output logic [       StrideW-1:0]                 stride_o,
    output logic [      NetAddrW-1:0]                 epoch_addr_o,
    output logic [ReturnTimeoutW-1:0]                 return_timeout_o,
    output logic [  PollTimeoutW-1:0]                 poll_timeout_o,
    output logic [   ApbTimeoutW-1:0]                 apb_timeout_o,
    output logic                                      abort_o,

    // run state and outcome
    input logic                      busy_i,
    input run_phase_e                phase_i,
    input logic        [TileIdW-1:0] tile_i,
    input logic                      result_valid_i,
    input run_result_t               result_i
);

  localparam int unsigned ProgW = FlashAddrW - 2;
  localparam int unsigned LogIndexW = $clog2(LogEntries);
  localparam int unsigned TileWindowLsb = $clog2(TileWindowBytes);
  localparam int unsigned WindowW = SlaveAddrW - TileWindowLsb;
  localparam int unsigned LogWindowLsb = $clog2(2 * LogEntries * 4);
  localparam int unsigned ResultW = $bits(result_e);
  localparam int unsigned ErrorW = $bits(error_e);

  // STATUS and RESULT fields
  localparam int unsigned StatusBusyBit = 0;
  localparam int unsigned StatusStoppedBit = 1;
  localparam int unsigned StatusPhaseLsb = 2;
  localparam int unsigned StatusTileLsb = 8;
  localparam int unsigned ResultCodeLsb = 0;
  localparam int unsigned ResultErrorLsb = 4;

  typedef struct packed {
    log_word_t        head;
    logic [WordW-1:0] value;
  } log_entry_t;

  // apb
  logic                                         access;
  logic                                         write;
  logic                                         aligned;
  logic       [    SlaveAddrW-1:0]              word_addr;
  logic                                         global_hit;
  logic                                         log_hit;
  logic       [      NumTiles-1:0]              tile_hit;
  logic                                         mapped;
  logic       [         WordW-1:0]              global_rdata;
  logic       [         WordW-1:0]              log_rdata;
  logic       [         WordW-1:0]              tile_rdata;
  logic       [         WordW-1:0]              rdata;
  logic                                         pready_q;
  logic                                         pslverr_q;
  logic       [         WordW-1:0]              prdata_q;

  // write strobes
  logic                                         write_global;
  logic       [      NumTiles-1:0]              write_tile;
  logic       [      NumTiles-1:0]              wdata_tiles;

  // settings
  logic                                         enable_q;
  logic       [          IrqW-1:0]              irq_enable_q;
  logic       [     PrescaleW-1:0]              prescale_q;
  logic       [        GraceW-1:0]              grace_q;
  logic       [       StrideW-1:0]              stride_q;
  logic       [      NetAddrW-1:0]              epoch_addr_q;
  logic       [ReturnTimeoutW-1:0]              return_timeout_q;
  logic       [  PollTimeoutW-1:0]              poll_timeout_q;
  logic       [   ApbTimeoutW-1:0]              apb_timeout_q;
  logic       [      NumTiles-1:0][  ProgW-1:0] prog_q;
  logic       [      NumTiles-1:0][PeriodW-1:0] period_q;
  logic       [      NumTiles-1:0]              tile_enable_q;

  // pulses of the write, one cycle after it
  logic                                         abort_q;
  logic                                         counter_clear_q;
  logic                                         log_clear_q;
  logic                                         stopped_clear_q;
  logic       [          IrqW-1:0]              irq_clear_q;
  logic       [      NumTiles-1:0]              run_now_set_q;
  logic       [      NumTiles-1:0]              hold_clear_q;
  logic       [      NumTiles-1:0]              overdue_clear_q;

  // results
  logic       [      NumTiles-1:0][ResultW-1:0] result_code_q;
  logic       [      NumTiles-1:0][ ErrorW-1:0] result_error_q;
  logic                                         run_fail;
  logic                                         run_not_run;
  logic                                         run_error;
  logic                                         run_pass;
  logic       [      CounterW-1:0]              run_count_q;
  logic       [      CounterW-1:0]              pass_count_q;
  logic       [      CounterW-1:0]              fail_count_q;
  logic       [      CounterW-1:0]              not_run_count_q;
  logic       [      CounterW-1:0]              error_count_q;

  // log
  logic                                         log_event;
  logic       [      LogFillW-1:0]              log_fill_base;
  logic       [      CounterW-1:0]              log_count_base;
  logic       [      LogFillW-1:0]              log_fill_q;
  logic       [      CounterW-1:0]              log_count_q;
  log_entry_t [    LogEntries-1:0]              log_q;
  log_entry_t                                   log_new;

  // interrupt
  logic       [          IrqW-1:0]              irq_set;
  logic       [          IrqW-1:0]              irq_status_q;
  logic                                         irq_q;

  function automatic logic [CounterW-1:0] count_up(logic [CounterW-1:0] count, logic event_seen);
    return (event_seen && count != '1) ? count + CounterW'(1) : count;
  endfunction

  // access decode
  // Every access is decoded and performed in its first access cycle, and
  // pready_o follows from a register, which gives the one wait state.
  assign access = psel_i && penable_i && !pready_q;
  assign write = access && pwrite_i;
  assign aligned = (paddr_i[1:0] == 2'b00);
  assign word_addr = {paddr_i[SlaveAddrW-1:2], 2'b00};

  for (genvar t = 0; t < NumTiles; t++) begin : g_tile_hit
    assign tile_hit[t] = (paddr_i[SlaveAddrW-1:TileWindowLsb]
                          == WindowW'(RegTileBase[SlaveAddrW-1:TileWindowLsb] + t));
  end

  assign log_hit = (paddr_i[SlaveAddrW-1:LogWindowLsb] == RegLogBase[SlaveAddrW-1:LogWindowLsb]);
  assign mapped  = aligned && (global_hit || log_hit || (|tile_hit));

  // global registers
  always_comb begin
    global_hit   = 1'b1;
    global_rdata = '0;
    unique case (word_addr)
      RegId: global_rdata = {IdCode, IdVersion, 8'(NumTiles)};
      RegCtrl: global_rdata[CtrlEnableBit] = enable_q;
      RegStatus: begin
        global_rdata[StatusBusyBit] = busy_i;
        global_rdata[StatusStoppedBit] = stopped_i;
        global_rdata[StatusPhaseLsb+:$bits(run_phase_e)] = phase_i;
        global_rdata[StatusTileLsb+:TileIdW] = tile_i;
      end
      RegIrqStatus: global_rdata[IrqW-1:0] = irq_status_q;
      RegIrqEnable: global_rdata[IrqW-1:0] = irq_enable_q;
      RegPrescale: global_rdata[PrescaleW-1:0] = prescale_q;
      RegGrace: global_rdata[GraceW-1:0] = grace_q;
      RegTileStride: global_rdata[StrideW-1:0] = stride_q;
      RegEpochAddr: global_rdata[NetAddrW-1:0] = epoch_addr_q;
      RegReturnTimeout: global_rdata[ReturnTimeoutW-1:0] = return_timeout_q;
      RegPollTimeout: global_rdata[PollTimeoutW-1:0] = poll_timeout_q;
      RegApbTimeout: global_rdata[ApbTimeoutW-1:0] = apb_timeout_q;
      RegRunNow: global_rdata[NumTiles-1:0] = run_now_pending_i;
      RegHold: global_rdata[NumTiles-1:0] = hold_i;
      RegOverdue: global_rdata[NumTiles-1:0] = overdue_i;
      RegDue: global_rdata[NumTiles-1:0] = due_i;
      RegRunCount: global_rdata[CounterW-1:0] = run_count_q;
      RegPassCount: global_rdata[CounterW-1:0] = pass_count_q;
      RegFailCount: global_rdata[CounterW-1:0] = fail_count_q;
      RegNotRunCount: global_rdata[CounterW-1:0] = not_run_count_q;
      RegErrorCount: global_rdata[CounterW-1:0] = error_count_q;
      RegOverdueCount: global_rdata[CounterW-1:0] = overdue_count_i;
      RegLogCount: global_rdata = {{(WordW - CounterW - LogFillW) {1'b0}}, log_fill_q, log_count_q};
      default: global_hit = 1'b0;
    endcase
  end

  // log entries, an entry not filled reads zero
  always_comb begin
    log_rdata = '0;
    for (int unsigned n = 0; n < LogEntries; n++) begin
      if (paddr_i[LogWindowLsb-1:3] == LogIndexW'(n) && LogFillW'(n) < log_fill_q) begin
        log_rdata = paddr_i[2] ? log_q[n].value : WordW'(log_q[n].head);
      end
    end
  end

  // tile windows
  always_comb begin
    tile_rdata = '0;
    for (int unsigned t = 0; t < NumTiles; t++) begin
      if (tile_hit[t]) begin
        unique case (paddr_i[TileWindowLsb-1:0])
          TileProg: tile_rdata |= {prog_q[t], 2'b00};
          TilePeriod: tile_rdata |= WordW'(period_q[t]);
          TileCtrl: tile_rdata |= WordW'(tile_enable_q[t]);
          TileResult: begin
            tile_rdata[ResultCodeLsb+:ResultW] |= result_code_q[t];
            tile_rdata[ResultErrorLsb+:ErrorW] |= result_error_q[t];
          end
          default: ;
        endcase
      end
    end
  end

  assign rdata = global_rdata | (log_hit ? log_rdata : '0) | tile_rdata;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pready_q  <= 1'b0;
      pslverr_q <= 1'b0;
      prdata_q  <= '0;
    end else begin
      pready_q  <= access;
      pslverr_q <= access && !mapped;
      prdata_q  <= (access && !pwrite_i && mapped) ? rdata : '0;
    end
  end

  assign prdata_o = prdata_q;
  assign pready_o = pready_q;
  assign pslverr_o = pslverr_q;

  // writes
  assign write_global = write && aligned && global_hit;
  assign wdata_tiles = pwdata_i[NumTiles-1:0];

  for (genvar t = 0; t < NumTiles; t++) begin : g_write_tile
    assign write_tile[t] = write && aligned && tile_hit[t];
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      enable_q <= 1'b0;
      irq_enable_q <= '0;
      prescale_q <= ResetPrescale;
      grace_q <= ResetGrace;
      stride_q <= ResetStride;
      epoch_addr_q <= ResetEpochAddr;
      return_timeout_q <= ResetReturnTimeout;
      poll_timeout_q <= ResetPollTimeout;
      apb_timeout_q <= ResetApbTimeout;
    end else if (write_global) begin
      unique case (word_addr)
        RegCtrl: enable_q <= pwdata_i[CtrlEnableBit];
        RegIrqEnable: irq_enable_q <= pwdata_i[IrqW-1:0];
        RegPrescale: prescale_q <= pwdata_i[PrescaleW-1:0];
        RegGrace: grace_q <= pwdata_i[GraceW-1:0];
        RegTileStride: stride_q <= pwdata_i[StrideW-1:0];
        RegEpochAddr: epoch_addr_q <= pwdata_i[NetAddrW-1:0];
        RegReturnTimeout: return_timeout_q <= pwdata_i[ReturnTimeoutW-1:0];
        RegPollTimeout: poll_timeout_q <= pwdata_i[PollTimeoutW-1:0];
        RegApbTimeout: apb_timeout_q <= pwdata_i[ApbTimeoutW-1:0];
        default: ;
      endcase
    end
  end

  for (genvar t = 0; t < NumTiles; t++) begin : g_tile_regs
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        prog_q[t] <= '0;
        period_q[t] <= '0;
        tile_enable_q[t] <= 1'b0;
      end else if (write_tile[t]) begin
        unique case (paddr_i[TileWindowLsb-1:0])
          TileProg: prog_q[t] <= pwdata_i[FlashAddrW-1:2];
          TilePeriod: period_q[t] <= pwdata_i[PeriodW-1:0];
          TileCtrl: tile_enable_q[t] <= pwdata_i[0];
          default: ;
        endcase
      end
    end
  end

  // The clearing and setting bits act through pulses one cycle after the
  // write, the same cycle for the flags kept here and in the scheduler, so
  // a set and a clear of one cycle meet alike everywhere.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      abort_q <= 1'b0;
      counter_clear_q <= 1'b0;
      log_clear_q <= 1'b0;
      stopped_clear_q <= 1'b0;
      irq_clear_q <= '0;
      run_now_set_q <= '0;
      hold_clear_q <= '0;
      overdue_clear_q <= '0;
    end else begin
      abort_q <= 1'b0;
      counter_clear_q <= 1'b0;
      log_clear_q <= 1'b0;
      stopped_clear_q <= 1'b0;
      irq_clear_q <= '0;
      run_now_set_q <= '0;
      hold_clear_q <= '0;
      overdue_clear_q <= '0;
      if (write_global) begin
        unique case (word_addr)
          RegCtrl: begin
            abort_q <= pwdata_i[CtrlAbortBit];
            counter_clear_q <= pwdata_i[CtrlCounterClearBit];
            log_clear_q <= pwdata_i[CtrlLogClearBit];
          end
          RegStatus: stopped_clear_q <= pwdata_i[StatusStoppedBit];
          RegIrqStatus: irq_clear_q <= pwdata_i[IrqW-1:0];
          RegRunNow: run_now_set_q <= wdata_tiles;
          RegHold: hold_clear_q <= wdata_tiles;
          RegOverdue: overdue_clear_q <= wdata_tiles;
          default: ;
        endcase
      end
    end
  end

  // results
  assign run_pass = result_valid_i && (result_i.result == ResultPass);
  assign run_fail = result_valid_i && (result_i.result == ResultFail);
  assign run_not_run = result_valid_i && (result_i.result == ResultNotRun);
  assign run_error = result_valid_i && (result_i.result == ResultError);

  for (genvar t = 0; t < NumTiles; t++) begin : g_result
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        result_code_q[t]  <= ResultNone;
        result_error_q[t] <= ErrNone;
      end else if (result_valid_i && result_i.tile == TileIdW'(t)) begin
        result_code_q[t]  <= result_i.result;
        result_error_q[t] <= result_i.error;
      end
    end
  end

  // counters, an event of the clearing cycle counts after the clear
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      run_count_q <= '0;
      pass_count_q <= '0;
      fail_count_q <= '0;
      not_run_count_q <= '0;
      error_count_q <= '0;
    end else begin
      run_count_q <= count_up(counter_clear_q ? '0 : run_count_q, result_valid_i);
      pass_count_q <= count_up(counter_clear_q ? '0 : pass_count_q, run_pass);
      fail_count_q <= count_up(counter_clear_q ? '0 : fail_count_q, run_fail);
      not_run_count_q <= count_up(counter_clear_q ? '0 : not_run_count_q, run_not_run);
      error_count_q <= count_up(counter_clear_q ? '0 : error_count_q, run_error);
    end
  end

  // log, an entry of the clearing cycle is kept after the clear
  assign log_event = run_fail || run_not_run || run_error;
  assign log_fill_base = log_clear_q ? '0 : log_fill_q;
  assign log_count_base = log_clear_q ? '0 : log_count_q;

  always_comb begin
    log_new = '0;
    log_new.head.tile = result_i.tile;
    log_new.head.result = result_i.result;
    log_new.head.error = result_i.error;
    log_new.head.index = result_i.index;
    log_new.value = result_i.value;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      log_fill_q  <= '0;
      log_count_q <= '0;
    end else begin
      log_count_q <= count_up(log_count_base, log_event);
      if (log_event && log_fill_base < LogFillW'(LogEntries)) begin
        log_fill_q <= log_fill_base + LogFillW'(1);
      end else begin
        log_fill_q <= log_fill_base;
      end
    end
  end

  for (genvar n = 0; n < LogEntries; n++) begin : g_log
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        log_q[n] <= '0;
      end else if (log_event && log_fill_base == LogFillW'(n)) begin
        log_q[n] <= log_new;
      end
    end
  end

  // interrupt, a set wins over a clear of the same cycle
  assign irq_set[IrqFailBit] = run_fail;
  assign irq_set[IrqNotRunBit] = run_not_run;
  assign irq_set[IrqErrorBit] = run_error;
  assign irq_set[IrqOverdueBit] = overdue_event_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      irq_status_q <= '0;
      irq_q <= 1'b0;
    end else begin
      irq_status_q <= (irq_status_q & ~irq_clear_q) | irq_set;
      irq_q <= |(irq_status_q & irq_enable_q);
    end
  end

  assign irq_o = irq_q;

  // outputs
  assign enable_o = enable_q;
  assign prescale_o = prescale_q;
  assign grace_o = grace_q;
  assign tile_enable_o = tile_enable_q;
  assign period_o = period_q;
  assign run_now_set_o = run_now_set_q;
  assign hold_clear_o = hold_clear_q;
  assign overdue_clear_o = overdue_clear_q;
  assign stopped_clear_o = stopped_clear_q;
  assign counter_clear_o = counter_clear_q;
  assign stride_o = stride_q;
  assign epoch_addr_o = epoch_addr_q;
  assign return_timeout_o = return_timeout_q;
  assign poll_timeout_o = poll_timeout_q;
  assign apb_timeout_o = apb_timeout_q;
  assign abort_o = abort_q;

  for (genvar t = 0; t < NumTiles; t++) begin : g_prog
    assign prog_o[t] = {prog_q[t], 2'b00};
  end

  // parameters
  if (NumTiles < 1 || NumTiles > MaxTiles) begin : g_bad_tiles
    $error("NumTiles must be 1 to %0d", MaxTiles);
  end

  // apb checks
  `CPN_ASSERT(PreadyInAccess, pready_q |-> psel_i && penable_i, clk_i, rst_ni)
  `CPN_ASSERT(PreadyOneCycle, pready_q |=> !pready_q, clk_i, rst_ni)
  `CPN_ASSERT(AccessAfterSetup,
              psel_i && penable_i && !$past(psel_i && penable_i) |-> $past(psel_i), clk_i, rst_ni)
  `CPN_ASSERT(ErrorReadsZero, pslverr_q |-> prdata_q == '0, clk_i, rst_ni)
  `CPN_ASSERT_KNOWN(PreadyKnown, pready_q, clk_i, rst_ni)
  `CPN_ASSERT(AddressKnown, access |-> !$isunknown(paddr_i), clk_i, rst_ni)

  // counter checks
  `CPN_ASSERT(RunCountSaturates, run_count_q == '1 && !counter_clear_q |=> run_count_q == '1,
              clk_i, rst_ni)
  `CPN_ASSERT(PassCountSaturates, pass_count_q == '1 && !counter_clear_q |=> pass_count_q == '1,
              clk_i, rst_ni)
  `CPN_ASSERT(FailCountSaturates, fail_count_q == '1 && !counter_clear_q |=> fail_count_q == '1,
              clk_i, rst_ni)
  `CPN_ASSERT(NotRunCountSaturates,
              not_run_count_q == '1 && !counter_clear_q |=> not_run_count_q == '1, clk_i, rst_ni)
  `CPN_ASSERT(ErrorCountSaturates, error_count_q == '1 && !counter_clear_q |=> error_count_q == '1,
              clk_i, rst_ni)
  `CPN_ASSERT(LogCountSaturates, log_count_q == '1 && !log_clear_q |=> log_count_q == '1, clk_i,
              rst_ni)
  `CPN_ASSERT(LogFillBound, log_fill_q <= LogFillW'(LogEntries), clk_i, rst_ni)
  `CPN_ASSERT(LogFillCount, 32'(log_fill_q) <= 32'(log_count_q), clk_i, rst_ni)

  // outcome checks
  `CPN_ASSERT(
      ResultKnown,
      result_valid_i |-> result_i.result inside {ResultPass, ResultFail, ResultNotRun, ResultError},
      clk_i, rst_ni)
  `CPN_ASSERT(ResultTile, result_valid_i |-> 32'(result_i.tile) < NumTiles, clk_i, rst_ni)
  `CPN_ASSERT(ResultErrorCode,
              result_valid_i |-> ((result_i.result == ResultError) == (result_i.error != ErrNone)),
              clk_i, rst_ni)

endmodule

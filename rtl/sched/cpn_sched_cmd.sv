`include "cpn_assert.svh"

module cpn_sched_cmd
  import cpn_pkg::WordW;
  import cpn_sched_pkg::*;
#(
    parameter int unsigned NumTiles = 16
) (
    input logic clk_i,
    input logic rst_ni,

    // pick
    input  logic               pick_valid_i,
    input  logic [TileIdW-1:0] pick_tile_i,
    output logic               pick_ready_o,

    // run settings
    input logic [      NumTiles-1:0][FlashAddrW-1:0] prog_i,
    input logic [       StrideW-1:0]                 stride_i,
    input logic [      NetAddrW-1:0]                 epoch_addr_i,
    input logic [ReturnTimeoutW-1:0]                 return_timeout_i,
    input logic [  PollTimeoutW-1:0]                 poll_timeout_i,
    input logic [   ApbTimeoutW-1:0]                 apb_timeout_i,
    input logic                                      abort_i,
    input logic                                      tick_i,

    // status and outcome
    output logic                      busy_o,
    output run_phase_e                phase_o,
    output logic        [TileIdW-1:0] tile_o,
    output logic     [RunNumberW-1:0] run_o,
    output logic                      result_valid_o,
    output run_result_t               result_o,

    // read dma
    output logic      dma_req_valid_o,
    output dma_req_t  dma_req_o,
    input  logic      dma_req_ready_i,
    output logic      dma_abort_o,
    input  logic      dma_idle_i,
    output logic      route_stream_o,
    input  logic      word_valid_i,
    input  dma_word_t word_i,
    output logic      word_ready_o,

    // rewriter
    output logic                     rw_start_o,
    output logic       [TileIdW-1:0] rw_tile_o,
    output logic       [  WordW-1:0] rw_epoch_o,
    output logic                     rw_cmd_valid_o,
    output rw_cmd_t                  rw_cmd_o,
    input  logic                     rw_cmd_ready_i,
    output logic                     rw_abort_o,
    input  logic                     rw_done_i,
    input  rw_status_t               rw_status_i,

    // return checker
    output logic                        rc_clear_o,
    output logic                        rc_start_o,
    output logic                        rc_wait_o,
    output logic                        rc_drain_o,
    output logic   [ReturnTimeoutW-1:0] rc_timeout_o,
    input  logic                        rc_done_i,
    input  error_e                      rc_status_i,

    // apb master
    output logic                       apb_req_valid_o,
    output apb_req_t                   apb_req_o,
    input  logic                       apb_req_ready_i,
    input  logic                       apb_rsp_valid_i,
    input  apb_rsp_t                   apb_rsp_i,
    output logic     [ApbTimeoutW-1:0] apb_timeout_o
);

  localparam int unsigned BaseStepW = $clog2(TileIdW + 1);
  localparam logic [FlashAddrW-1:0] WordBytes = FlashAddrW'(4);

  typedef enum logic [4:0] {
    StIdle         = 5'd0,
    StEpochReq     = 5'd1,
    StEpochRsp     = 5'd2,
    StRwStart      = 5'd3,
    StResetCmd     = 5'd4,
    StResetSend    = 5'd5,
    StResetWait    = 5'd6,
    StFetchReq     = 5'd7,
    StFetchWord    = 5'd8,
    StDecode       = 5'd9,
    StArgsReq      = 5'd10,
    StArgsWord     = 5'd11,
    StStreamIssue  = 5'd12,
    StStreamRun    = 5'd13,
    StStreamAbort  = 5'd14,
    StStreamWait   = 5'd15,
    StApbReq       = 5'd16,
    StApbRsp       = 5'd17,
    StApbEval      = 5'd18,
    StWait         = 5'd19,
    StErrFill      = 5'd20,
    StErrDma       = 5'd21,
    StErrDmaWait   = 5'd22,
    StErrReset     = 5'd23,
    StErrResetSend = 5'd24,
    StErrDrain     = 5'd25,
    StResult       = 5'd26
  } state_e;

  state_e                           state_q;
  state_e                           state_d;

  // run settings
  logic        [       TileIdW-1:0] tile_q;
  logic        [    RunNumberW-1:0] run_q;
  logic        [       StrideW-1:0] stride_q;
  logic        [ReturnTimeoutW-1:0] return_timeout_q;
  logic        [  PollTimeoutW-1:0] poll_timeout_q;
  logic        [   ApbTimeoutW-1:0] apb_timeout_q;
  logic        [         WordW-1:0] epoch_q;
  logic        [    FlashAddrW-1:0] prog_pick;

  // tile base
  logic        [      NetAddrW-1:0] base_q;
  logic        [       TileIdW-1:0] base_tile_q;
  logic        [     BaseStepW-1:0] base_steps_q;
  logic        [      NetAddrW-1:0] base_addend;

  // program
  logic        [    FlashAddrW-1:0] addr_q;
  logic        [    FlashAddrW-1:0] cmd_addr_q;
  logic        [         WordW-1:0] cmd_q;
  logic        [         WordW-1:0] arg_first_q;
  logic        [         WordW-1:0] arg_last_q;
  logic        [     CmdIndexW-1:0] index_q;
  logic        [      NetAddrW-1:0] apb_addr_q;
  logic        [         WaitW-1:0] ticks_q;
  logic        [  PollTimeoutW-1:0] poll_left_q;
  logic                             poll_started_q;
  logic                             poll_load_q;
  logic                             poll_expired_q;
  apb_rsp_t                         rsp_q;

  // handshakes
  logic                             rw_busy_q;
  logic                             dma_valid_q;
  dma_req_t                         dma_req_q;
  logic                             rw_stream_q;
  logic                             dma_held_q;
  logic                             rw_valid_q;
  logic                             word_ready_q;
  logic                             pick_ready_q;
  logic                             busy_q;
  logic                             result_valid_q;
  logic                             rw_start_q;
  logic                             dma_abort_q;
  logic                             rc_drain_q;
  logic                             apb_valid_q;
  logic                             apb_poll_q;
  logic                             apb_write_q;
  logic                             apb_held_q;
  logic                             dma_taken_q;
  logic                             rw_taken_q;
  logic                             route_q;
  logic                             rc_clear_q;
  logic                             rc_wait_q;
  logic                             abort_q;
  error_e                           rc_pending_q;

  // outcome
  error_e                           err_q;
  logic        [         WordW-1:0] err_value_q;
  run_result_t                      result_q;

  // decode, opcode and reserved fields unused in the views
  opcode_e                          opcode;
  /* verilator lint_off UNUSEDSIGNAL */
  cmd_stream_t                      stream_cmd;
  cmd_access_t                      access_cmd;
  cmd_wait_t                        wait_cmd;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                             opcode_ok;
  logic        [               1:0] args_needed;
  logic                             is_poll;
  logic                             mismatch;
  result_e                          verdict;

  // events
  logic                             pick_fire;
  logic                             dma_fire;
  logic                             rw_fire;
  logic                             apb_fire;
  logic                             poll_fire;
  logic                             word_take;
  logic                             word_bad;
  error_e                           word_error;
  logic                             rc_fault;
  logic                             rw_fault;
  logic                             abort_window;
  logic                             raise;
  error_e                           raise_code;
  logic        [         WordW-1:0] raise_value;
  logic                             finish;
  result_e                          finish_result;
  logic        [         WordW-1:0] finish_value;
  logic                             next_cmd;
  logic                             program_start;
  logic        [     CmdIndexW-1:0] index_d;
  logic        [    FlashAddrW-1:0] addr_d;
  logic        [         WordW-1:0] arg_last_d;

  assign pick_ready_o = pick_ready_q;
  assign pick_fire = pick_valid_i && pick_ready_o;
  assign dma_fire = dma_req_valid_o && dma_req_ready_i;
  assign rw_fire = rw_cmd_valid_o && rw_cmd_ready_i;
  assign apb_fire = apb_req_valid_o && apb_req_ready_i;
  assign word_take = word_valid_i && word_ready_o;
  assign poll_fire = apb_fire && (state_q == StApbReq) && is_poll;

  // program address of the picked tile
  always_comb begin
    prog_pick = '0;
    for (int unsigned t = 0; t < NumTiles; t++) begin
      if (pick_tile_i == TileIdW'(t)) begin
        prog_pick = prog_i[t];
      end
    end
    prog_pick[1:0] = 2'b00;
  end

  // command fields
  assign opcode = opcode_e'(cmd_q[WordW-1:OpcodeLsb]);
  assign stream_cmd = cmd_stream_t'(cmd_q);
  assign access_cmd = cmd_access_t'(cmd_q);
  assign wait_cmd = cmd_wait_t'(cmd_q);
  assign is_poll = (opcode == OpPoll);
  assign verdict = access_cmd.not_run ? ResultNotRun : ResultFail;

  always_comb begin
    opcode_ok   = 1'b1;
    args_needed = 2'd0;
    unique case (opcode)
      OpEnd, OpWait: args_needed = 2'd0;
      OpStream, OpWrite: args_needed = 2'd1;
      OpCheck, OpPoll: args_needed = 2'd2;
      default: opcode_ok = 1'b0;
    endcase
  end

  // masked compare, one stage after the answer is registered
  assign mismatch = |((rsp_q.rdata ^ arg_last_q) & arg_first_q);

  // word and unit outcomes
  assign word_bad = word_valid_i && word_i.resp[1];
  assign word_error = (word_i.resp == AxiRespSlvErr) ? ErrAxiSlvErr : ErrAxiDecErr;
  assign rc_fault = rc_done_i && (rc_status_i != ErrNone);
  assign rw_fault = rw_done_i && (rw_status_i.error != ErrNone);

  // An abort is held from its pulse to the point where the current step
  // lets it act. It is ignored while idle, in the error sequence and at
  // the result.
  always_comb begin
    unique case (state_q)
      StIdle, StErrFill, StErrDma, StErrDmaWait, StErrReset, StErrResetSend, StErrDrain, StResult:
      abort_window = 1'b0;
      default: abort_window = 1'b1;
    endcase
  end

  // run sequence
  always_comb begin
    state_d = state_q;
    raise = 1'b0;
    raise_code = ErrNone;
    raise_value = '0;
    finish = 1'b0;
    finish_result = ResultPass;
    finish_value = '0;
    next_cmd = 1'b0;
    program_start = 1'b0;
    rw_abort_o = 1'b0;

    unique case (state_q)
      StIdle: begin
        if (pick_fire) begin
          state_d = StEpochReq;
        end
      end

      // epoch read
      StEpochReq: begin
        if (apb_req_ready_i) begin
          state_d = StEpochRsp;
        end
      end
      StEpochRsp: begin
        if (apb_rsp_valid_i) begin
          state_d = StRwStart;
          if (apb_rsp_i.timeout) begin
            raise = 1'b1;
            raise_code = ErrApbTimeout;
            raise_value = WordW'(apb_addr_q);
          end else if (apb_rsp_i.error) begin
            raise = 1'b1;
            raise_code = ErrApb;
            raise_value = WordW'(apb_addr_q);
          end
        end
      end
      StRwStart: begin
        if (err_q != ErrNone) begin
          state_d = StErrFill;
        end else if (abort_q) begin
          raise = 1'b1;
          raise_code = ErrAbort;
          state_d = StErrFill;
        end else begin
          state_d = StResetCmd;
        end
      end

      // reset sequence
      StResetCmd: begin
        if (rw_cmd_ready_i) begin
          state_d = StResetSend;
        end
      end
      StResetSend: begin
        if (rc_fault) begin
          raise = 1'b1;
          raise_code = rc_status_i;
          state_d = StErrFill;
        end else if (rw_done_i) begin
          state_d = StResetWait;
        end
      end
      StResetWait: begin
        if (rc_done_i) begin
          if (rc_fault) begin
            raise = 1'b1;
            raise_code = rc_status_i;
            state_d = StErrFill;
          end else if (abort_q) begin
            raise = 1'b1;
            raise_code = ErrAbort;
            state_d = StErrFill;
          end else begin
            program_start = 1'b1;
            state_d = StFetchReq;
          end
        end
      end

      // fetch
      StFetchReq: begin
        if (index_q == '1) begin
          raise = 1'b1;
          raise_code = ErrFormat;
          raise_value = addr_q;
          state_d = StErrFill;
        end else if (abort_q && !dma_held_q) begin
          raise = 1'b1;
          raise_code = ErrAbort;
          state_d = StErrFill;
        end else if (dma_req_ready_i) begin
          state_d = StFetchWord;
        end
      end
      StFetchWord: begin
        if (word_bad) begin
          raise = 1'b1;
          raise_code = word_error;
          raise_value = addr_q;
          state_d = StErrFill;
        end else if (abort_q) begin
          raise = 1'b1;
          raise_code = ErrAbort;
          state_d = StErrFill;
        end else if (word_valid_i) begin
          state_d = StDecode;
        end
      end
      StDecode: begin
        if (!opcode_ok) begin
          raise = 1'b1;
          raise_code = ErrFormat;
          raise_value = cmd_addr_q;
          state_d = StErrFill;
        end else if (opcode == OpEnd) begin
          finish  = 1'b1;
          state_d = StResult;
        end else if (abort_q) begin
          raise = 1'b1;
          raise_code = ErrAbort;
          state_d = StErrFill;
        end else if (opcode == OpWait) begin
          state_d = StWait;
        end else begin
          state_d = StArgsReq;
        end
      end
      StArgsReq: begin
        if (abort_q && !dma_held_q) begin
          raise = 1'b1;
          raise_code = ErrAbort;
          state_d = StErrFill;
        end else if (dma_req_ready_i) begin
          state_d = StArgsWord;
        end
      end
      StArgsWord: begin
        if (word_bad) begin
          raise = 1'b1;
          raise_code = word_error;
          raise_value = addr_q;
          state_d = StErrFill;
        end else if (abort_q) begin
          raise = 1'b1;
          raise_code = ErrAbort;
          state_d = StErrFill;
        end else if (word_valid_i && (opcode == OpStream) && (word_i.data[1:0] != 2'b00)) begin
          raise = 1'b1;
          raise_code = ErrFormat;
          raise_value = addr_q;
          state_d = StErrFill;
        end else if (word_valid_i && word_i.last) begin
          if (opcode != OpStream) begin
            state_d = StApbReq;
          end else if (stream_cmd.length != '0) begin
            state_d = StStreamIssue;
          end else begin
            next_cmd = 1'b1;
          end
        end
      end

      // stream
      StStreamIssue: begin
        if ((dma_taken_q || dma_req_ready_i) && (rw_taken_q || rw_cmd_ready_i)) begin
          state_d = StStreamRun;
        end
      end
      StStreamRun: begin
        if (rw_fault) begin
          raise = 1'b1;
          raise_code = rw_status_i.error;
          raise_value = rw_status_i.addr;
          state_d = StErrFill;
        end else if (rw_done_i) begin
          if (rc_fault) begin
            raise = 1'b1;
            raise_code = rc_status_i;
            state_d = StErrFill;
          end else begin
            state_d = StStreamWait;
          end
        end else if (rc_fault || abort_q) begin
          rw_abort_o = 1'b1;
          state_d = StStreamAbort;
        end
      end

      // A return fault met during the words can be the echo of a frame that
      // the rewriter already flagged and is still completing with filler, so
      // the rewriter's own error at its done goes first.
      StStreamAbort: begin
        if (rw_done_i) begin
          raise = 1'b1;
          if (rw_fault && (rw_status_i.error != ErrAbort)) begin
            raise_code  = rw_status_i.error;
            raise_value = rw_status_i.addr;
          end else if (rc_pending_q != ErrNone) begin
            raise_code = rc_pending_q;
          end else begin
            raise_code = ErrAbort;
          end
          state_d = StErrFill;
        end
      end
      StStreamWait: begin
        if (rc_done_i) begin
          if (rc_fault) begin
            raise = 1'b1;
            raise_code = rc_status_i;
            state_d = StErrFill;
          end else if (abort_q) begin
            raise = 1'b1;
            raise_code = ErrAbort;
            state_d = StErrFill;
          end else begin
            next_cmd = 1'b1;
          end
        end
      end

      // register access
      StApbReq: begin
        if (is_poll && abort_q && !apb_held_q) begin
          raise = 1'b1;
          raise_code = ErrAbort;
          state_d = StErrFill;
        end else if (apb_req_ready_i) begin
          state_d = StApbRsp;
        end
      end
      StApbRsp: begin
        if (apb_rsp_valid_i) begin
          state_d = StApbEval;
        end else if (is_poll && abort_q) begin
          raise = 1'b1;
          raise_code = ErrAbort;
          state_d = StErrFill;
        end
      end
      StApbEval: begin
        if (rsp_q.timeout) begin
          raise = 1'b1;
          raise_code = ErrApbTimeout;
          raise_value = WordW'(apb_addr_q);
          state_d = StErrFill;
        end else if (rsp_q.error) begin
          raise = 1'b1;
          raise_code = ErrApb;
          raise_value = WordW'(apb_addr_q);
          state_d = StErrFill;
        end else if (mismatch && ((opcode == OpCheck) || (is_poll && poll_expired_q))) begin
          finish = 1'b1;
          finish_result = verdict;
          finish_value = rsp_q.rdata;
          state_d = StResult;
        end else if (abort_q) begin
          raise = 1'b1;
          raise_code = ErrAbort;
          state_d = StErrFill;
        end else if (mismatch && is_poll) begin
          state_d = StApbReq;
        end else begin
          next_cmd = 1'b1;
        end
      end

      // wait
      StWait: begin
        if (abort_q) begin
          raise = 1'b1;
          raise_code = ErrAbort;
          state_d = StErrFill;
        end else if (ticks_q == '0) begin
          next_cmd = 1'b1;
        end
      end

      // error sequence
      StErrFill: begin
        if (!rw_busy_q || rw_done_i) begin
          state_d = StErrDma;
        end
      end
      StErrDma: begin
        state_d = StErrDmaWait;
      end
      StErrDmaWait: begin
        if (dma_idle_i) begin
          state_d = StErrReset;
        end
      end
      StErrReset: begin
        if (rw_cmd_ready_i) begin
          state_d = StErrResetSend;
        end
      end
      StErrResetSend: begin
        if (rw_done_i) begin
          state_d = StErrDrain;
        end
      end
      StErrDrain: begin
        if (rc_done_i) begin
          state_d = StResult;
        end
      end

      StResult: begin
        state_d = StIdle;
      end

      default: begin
        state_d = StIdle;
      end
    endcase

    if (next_cmd) begin
      state_d = StFetchReq;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= StIdle;
    end else begin
      state_q <= state_d;
    end
  end

  // settings taken at the pick, and the run number, which skips zero
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tile_q <= '0;
      run_q <= '0;
      stride_q <= '0;
      return_timeout_q <= '0;
      poll_timeout_q <= '0;
      apb_timeout_q <= '0;
    end else if (pick_fire) begin
      tile_q <= pick_tile_i;
      run_q <= (run_q == '1) ? RunNumberW'(1) : run_q + RunNumberW'(1);
      stride_q <= stride_i;
      return_timeout_q <= return_timeout_i;
      poll_timeout_q <= poll_timeout_i;
      apb_timeout_q <= apb_timeout_i;
    end
  end

  // The tile base is formed by shift and add, tile bit 4 first, over five
  // cycles after the pick. It is ready long before the first command.
  assign base_addend = base_tile_q[TileIdW-1] ? stride_q : '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      base_q <= '0;
      base_tile_q <= '0;
      base_steps_q <= '0;
    end else if (pick_fire) begin
      base_q <= '0;
      base_tile_q <= pick_tile_i;
      base_steps_q <= BaseStepW'(TileIdW);
    end else if (base_steps_q != '0) begin
      base_q <= {base_q[NetAddrW-2:0], 1'b0} + base_addend;
      base_tile_q <= {base_tile_q[TileIdW-2:0], 1'b0};
      base_steps_q <= base_steps_q - BaseStepW'(1);
    end
  end

  // epoch value, zero when its read failed
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      epoch_q <= '0;
    end else if ((state_q == StEpochRsp) && apb_rsp_valid_i) begin
      epoch_q <= (apb_rsp_i.error || apb_rsp_i.timeout) ? '0 : apb_rsp_i.rdata;
    end
  end

  always_comb begin
    if (pick_fire) begin
      index_d = RunStartIndex;
    end else if (program_start) begin
      index_d = '0;
    end else if (next_cmd) begin
      index_d = index_q + CmdIndexW'(1);
    end else begin
      index_d = index_q;
    end
  end

  // flash address of the next word, command words and index
  always_comb begin
    if (pick_fire) begin
      addr_d = prog_pick;
    end else if (word_take) begin
      addr_d = addr_q + WordBytes;
    end else begin
      addr_d = addr_q;
    end
    if ((state_q == StArgsWord) && word_take) begin
      arg_last_d = word_i.data;
    end else begin
      arg_last_d = arg_last_q;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      addr_q <= '0;
      cmd_addr_q <= '0;
      cmd_q <= '0;
      arg_first_q <= '0;
      arg_last_q <= '0;
      index_q <= RunStartIndex;
    end else begin
      addr_q <= addr_d;

      if ((state_q == StFetchWord) && word_take) begin
        cmd_q <= word_i.data;
        cmd_addr_q <= addr_q;
      end

      if ((state_q == StArgsWord) && word_take) begin
        arg_first_q <= arg_last_q;
      end
      arg_last_q <= arg_last_d;

      index_q <= index_d;
    end
  end

  // apb address, wait ticks and poll time
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      apb_addr_q <= '0;
      ticks_q <= '0;
      poll_left_q <= '0;
      poll_started_q <= 1'b0;
      poll_load_q <= 1'b0;
      poll_expired_q <= 1'b0;
      rsp_q <= '0;
    end else begin
      if (pick_fire) begin
        apb_addr_q <= epoch_addr_i;
      end else if (state_q == StDecode) begin
        apb_addr_q <= access_cmd.addr + (access_cmd.relative ? base_q : '0);
      end

      if (state_q == StDecode) begin
        ticks_q <= wait_cmd.ticks;
      end else if ((state_q == StWait) && tick_i && (ticks_q != '0)) begin
        ticks_q <= ticks_q - WaitW'(1);
      end

      if (state_q == StDecode) begin
        poll_started_q <= 1'b0;
      end else if (poll_fire) begin
        poll_started_q <= 1'b1;
      end

      // The poll time is loaded in the setup cycle of the first read, so it is
      // zero in the cycle after an answer that came POLL_TIMEOUT or more
      // cycles after that setup cycle.
      poll_load_q <= poll_fire && !poll_started_q;
      if (poll_load_q) begin
        poll_left_q <= poll_timeout_q;
      end else if (poll_started_q && (poll_left_q != '0)) begin
        poll_left_q <= poll_left_q - PollTimeoutW'(1);
      end

      if ((state_q == StApbRsp) && apb_rsp_valid_i) begin
        rsp_q <= apb_rsp_i;
        poll_expired_q <= (poll_left_q == '0);
      end
    end
  end

  // handshake state
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rw_busy_q <= 1'b0;
      dma_valid_q <= 1'b0;
      dma_req_q <= '0;
      rw_stream_q <= 1'b0;
      dma_held_q <= 1'b0;
      rw_valid_q <= 1'b0;
      word_ready_q <= 1'b0;
      pick_ready_q <= 1'b1;
      busy_q <= 1'b0;
      result_valid_q <= 1'b0;
      rw_start_q <= 1'b0;
      dma_abort_q <= 1'b0;
      rc_drain_q <= 1'b0;
      apb_valid_q <= 1'b0;
      apb_poll_q <= 1'b0;
      apb_write_q <= 1'b0;
      apb_held_q <= 1'b0;
      dma_taken_q <= 1'b0;
      rw_taken_q <= 1'b0;
      route_q <= 1'b0;
      rc_clear_q <= 1'b0;
      rc_wait_q <= 1'b0;
      abort_q <= 1'b0;
      rc_pending_q <= ErrNone;
    end else begin
      rw_busy_q <= rw_fire || (rw_busy_q && !rw_done_i);
      dma_valid_q <= ((state_d == StFetchReq) && (index_d != '1)) || (state_d == StArgsReq) ||
                     ((state_d == StStreamIssue) && !(dma_taken_q || dma_fire));
      if (state_d == StStreamIssue) begin
        dma_req_q.addr  <= arg_last_d;
        dma_req_q.words <= stream_cmd.length;
      end else begin
        dma_req_q.addr  <= addr_d;
        dma_req_q.words <= (state_d == StArgsReq) ? DmaLenW'(args_needed) : DmaLenW'(1);
      end
      rw_stream_q <= (state_d == StStreamIssue);
      dma_held_q <= dma_req_valid_o && !dma_req_ready_i;
      word_ready_q <= (state_d == StFetchWord) || (state_d == StArgsWord);
      pick_ready_q <= (state_d == StIdle);
      busy_q <= (state_d != StIdle);
      result_valid_q <= (state_d == StResult);
      rw_start_q <= (state_d == StRwStart);
      dma_abort_q <= (state_d == StErrDma);
      rc_drain_q <= (state_d == StErrDrain);
      apb_valid_q <= (state_d == StEpochReq) || (state_d == StApbReq);
      apb_poll_q <= (state_d == StApbReq) && is_poll;
      apb_write_q <= (state_d == StApbReq) && (opcode == OpWrite);
      rw_valid_q <= (state_d == StResetCmd) || (state_d == StErrReset) ||
                    ((state_d == StStreamIssue) && !(rw_taken_q || rw_fire));
      apb_held_q <= apb_req_valid_o && !apb_req_ready_i;
      dma_taken_q <= (state_d == StStreamIssue) && (dma_taken_q || dma_fire);
      rw_taken_q <= (state_d == StStreamIssue) && (rw_taken_q || rw_fire);
      route_q <= (state_d == StStreamIssue) || (state_d == StStreamRun) ||
                 (state_d == StStreamAbort) || ((state_d == StErrFill) && route_q);
      rc_clear_q <= pick_fire;
      rc_wait_q <= (state_d != state_q) && ((state_d == StResetWait) ||
                   (state_d == StStreamWait) || (state_d == StErrDrain));
      if (pick_fire) begin
        abort_q <= 1'b0;
      end else if (abort_i && abort_window) begin
        abort_q <= 1'b1;
      end
      if (state_q == StStreamIssue) begin
        rc_pending_q <= ErrNone;
      end else if ((state_q == StStreamRun) && rc_fault) begin
        rc_pending_q <= rc_status_i;
      end
    end
  end

  // first error of the run and the result
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      err_q <= ErrNone;
      err_value_q <= '0;
      result_q <= '0;
    end else begin
      if (pick_fire) begin
        err_q <= ErrNone;
        err_value_q <= '0;
      end else if (raise && (err_q == ErrNone)) begin
        err_q <= raise_code;
        err_value_q <= raise_value;
      end

      if (finish) begin
        result_q.tile   <= tile_q;
        result_q.result <= finish_result;
        result_q.error  <= ErrNone;
        result_q.index  <= index_q;
        result_q.value  <= finish_value;
      end else if ((state_q == StErrDrain) && rc_done_i) begin
        result_q.tile   <= tile_q;
        result_q.result <= ResultError;
        result_q.error  <= err_q;
        result_q.index  <= index_q;
        result_q.value  <= err_value_q;
      end
    end
  end

  // Requests and the pulses to the other units leave from registers set
  // up for the next state, to keep state decode off the paths into them.
  // An abort withdraws a fetch request that was not yet offered.
  assign dma_req_valid_o = dma_valid_q && !(abort_q && !dma_held_q && !route_q);
  assign dma_req_o = dma_req_q;

  assign dma_abort_o = dma_abort_q;
  assign route_stream_o = route_q;
  assign word_ready_o = word_ready_q;

  // rewriter operations
  assign rw_cmd_valid_o = rw_valid_q;
  // the reset operation ignores length and base
  assign rw_cmd_o.op = rw_stream_q ? RwOpStream : RwOpReset;
  assign rw_cmd_o.retarget = rw_stream_q && stream_cmd.retarget;
  assign rw_cmd_o.length = dma_req_q.words;
  assign rw_cmd_o.base = dma_req_q.addr;

  assign rw_start_o = rw_start_q;
  assign rw_tile_o = tile_q;
  assign rw_epoch_o = epoch_q;

  // return checker
  assign rc_clear_o = rc_clear_q;
  assign rc_start_o = rw_fire;
  assign rc_wait_o = rc_wait_q;
  assign rc_drain_o = rc_drain_q;
  assign rc_timeout_o = return_timeout_q;

  // apb master
  assign apb_req_valid_o = apb_valid_q && !(apb_poll_q && abort_q && !apb_held_q);
  assign apb_req_o.write = apb_write_q;
  assign apb_req_o.addr = apb_addr_q;
  assign apb_req_o.wdata = arg_last_q;
  assign apb_timeout_o = apb_timeout_q;

  // status and outcome
  always_comb begin
    unique case (state_q)
      StIdle: phase_o = PhaseIdle;
      StEpochReq, StEpochRsp, StRwStart, StResetCmd, StResetSend, StResetWait: phase_o = PhaseStart;
      StErrFill, StErrDma, StErrDmaWait, StErrReset, StErrResetSend, StErrDrain:
      phase_o = PhaseCleanup;
      StResult: phase_o = (result_q.result == ResultError) ? PhaseCleanup : PhaseProgram;
      default: phase_o = PhaseProgram;
    endcase
  end

  assign busy_o = busy_q;
  assign tile_o = tile_q;
  assign run_o = run_q;
  assign result_valid_o = result_valid_q;
  assign result_o = result_q;

  // checks
`ifndef SYNTHESIS
  logic dma_flush_q;
  logic dma_stall;
  logic apb_stall;

  assign dma_stall = dma_req_valid_o && !dma_req_ready_i;
  assign apb_stall = apb_req_valid_o && !apb_req_ready_i;

  // from a dma abort until the dma is idle again
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dma_flush_q <= 1'b0;
    end else if (dma_abort_o) begin
      dma_flush_q <= 1'b1;
    end else if (dma_idle_i) begin
      dma_flush_q <= 1'b0;
    end
  end

  `CPN_ASSERT(CmdNoFetchWhileFlush, !(dma_req_valid_o && dma_flush_q), clk_i, rst_ni)
  `CPN_ASSERT(CmdDmaHeld, dma_stall |=> dma_req_valid_o && $stable(dma_req_o), clk_i, rst_ni)
  `CPN_ASSERT(CmdApbHeld, apb_stall |=> apb_req_valid_o && $stable(apb_req_o), clk_i, rst_ni)
`endif

  `CPN_ASSERT(CmdBusyAfterPick, pick_fire |=> busy_o, clk_i, rst_ni)
  `CPN_ASSERT(CmdBusyUntilResult, busy_o && !result_valid_o |=> busy_o, clk_i, rst_ni)
  `CPN_ASSERT(CmdResultEndsRun, result_valid_o |-> busy_o ##1 !busy_o && !result_valid_o, clk_i,
              rst_ni)
  `CPN_ASSERT(CmdOneRequest, !(apb_req_valid_o && (dma_req_valid_o || rw_cmd_valid_o)), clk_i,
              rst_ni)
  `CPN_ASSERT(CmdApbQuiet, apb_req_valid_o |-> !rw_busy_q && !route_q, clk_i, rst_ni)
  `CPN_ASSERT(CmdFetchQuiet, dma_req_valid_o && !route_q |-> !rw_busy_q, clk_i, rst_ni)
  `CPN_ASSERT(CmdOneRewriterOp, rw_fire |-> !rw_busy_q, clk_i, rst_ni)
  `CPN_ASSERT(CmdRwHeld, rw_cmd_valid_o && !rw_cmd_ready_i |=> rw_cmd_valid_o && $stable(rw_cmd_o),
              clk_i, rst_ni)
  `CPN_ASSERT(CmdIndexNoWrap, next_cmd |-> index_q != '1, clk_i, rst_ni)
  `CPN_ASSERT(CmdRunNumber, busy_o |-> run_q != '0, clk_i, rst_ni)
  `CPN_ASSERT(CmdBaseReady, state_q == StDecode |-> base_steps_q == '0, clk_i, rst_ni)
  `CPN_ASSERT(CmdAbortOnlyStream, rw_abort_o |-> rw_busy_q && route_q && !rw_done_i, clk_i, rst_ni)
  `CPN_ASSERT(CmdWordsInRun, word_take |-> busy_o, clk_i, rst_ni)
  `CPN_ASSERT(
      CmdOutputsState,
      {pick_ready_o, busy_o, result_valid_o, rw_start_o, dma_abort_o, rc_drain_o} == {state_q == StIdle, state_q != StIdle, state_q == StResult, state_q == StRwStart, state_q == StErrDma, state_q == StErrDrain},
      clk_i, rst_ni)
  `CPN_ASSERT(CmdWordReadyState,
              word_ready_o == ((state_q == StFetchWord) || (state_q == StArgsWord)), clk_i, rst_ni)
  `CPN_ASSERT(CmdFetchOneWord, state_q == StFetchWord && word_take |-> word_i.last, clk_i, rst_ni)
  `CPN_ASSERT(CmdErrorResult,
              result_valid_o |-> (result_o.result == ResultError) == (result_o.error != ErrNone),
              clk_i, rst_ni)
  `CPN_ASSERT_KNOWN(CmdStateKnown, state_q, clk_i, rst_ni)
  `CPN_ASSERT_KNOWN(CmdResultKnown, result_valid_o, clk_i, rst_ni)

endmodule

`include "cpn_assert.svh"

module cpn_tile_ctl
  import cpn_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic rst_sync_ni,

    // core slice
    input  logic test_req_i,
    input  logic capture_req_i,
    input  logic scan_active_i,
    output logic grant_o,
    output logic refuse_o,
    output logic scan_allow_o,
    output logic capture_done_o,
    output logic capture_err_o,

    // settings
    input logic [ SettleW-1:0] settle_i,
    input logic [TimeoutW-1:0] drain_timeout_i,
    input logic [TimeoutW-1:0] iso_timeout_i,
    input logic [TimeoutW-1:0] reset_timeout_i,
    input logic [TimeoutW-1:0] occ_timeout_i,

    // tile
    output logic drain_req_o,
    input  logic drain_ack_i,
    output logic iso_req_o,
    input  logic iso_ack_i,
    output logic tile_rst_req_o,
    input  logic tile_rst_ack_i,
    output logic occ_req_o,
    input  logic occ_ack_i,

    output core_err_t   err_o,
    output tile_evt_t   evt_o,
    output tile_phase_e phase_o
);

  localparam int unsigned SyncStages = TileSyncStages;
  localparam int unsigned StartW = $clog2(SyncStages + 1);
  localparam int unsigned RestoreSteps = 5;
  localparam int unsigned ResetTimedSteps = 3;
  localparam int unsigned StepSlack = SyncStages + 2;
  localparam int unsigned RequestW = TimeoutW + 3;

  typedef enum logic [3:0] {
    StStart     = 4'd0,
    StIdle      = 4'd1,
    StDrain     = 4'd2,
    StIsolate   = 4'd3,
    StGranted   = 4'd4,
    StQuiesce   = 4'd5,
    StResetRise = 4'd6,
    StResetFall = 4'd7,
    StUnisolate = 4'd8,
    StUndrain   = 4'd9
  } state_e;

  // Every flop here is on rst_sync_ni except the request copies inside the
  // handshakes, which are on rst_ni and drive only the tile ports. The top
  // asserts and releases rst_ni two edges after rst_sync_ni, so on a reset the
  // isolation request falls a cycle after the slice's gated scan enable.

  state_e                   state_q;
  state_e                   state_d;

  logic      [  StartW-1:0] start_count_q;
  logic                     start_done;

  logic                     limit_ready;

  logic                     drain_want;
  logic                     drain_req;
  logic                     drain_ack;
  logic                     drain_up;
  logic                     drain_down;
  logic                     drain_timeout;
  logic                     drain_overdue;
  logic                     drain_waiting;
  logic      [TimeoutW-1:0] drain_limit_q;

  logic                     iso_want;
  logic                     iso_req;
  logic                     iso_ack;
  logic                     iso_up;
  logic                     iso_down;
  logic                     iso_timeout;
  logic                     iso_overdue;
  logic                     iso_waiting;
  logic      [TimeoutW-1:0] iso_limit_q;

  logic                     reset_want;
  logic                     reset_req;
  logic                     reset_ack;
  logic                     reset_up;
  logic                     reset_down;
  logic                     reset_timeout;
  logic                     reset_overdue;
  logic                     reset_waiting;
  logic      [TimeoutW-1:0] reset_limit_q;

  logic                     occ_want;
  logic                     occ_req;
  logic                     occ_ack;
  logic                     occ_up;
  logic                     occ_down;
  logic                     occ_timeout;
  logic                     occ_overdue;
  logic                     occ_waiting;
  logic      [TimeoutW-1:0] occ_limit_q;

  logic                     permit;
  logic                     restoring;
  logic                     refused_q;
  logic                     refused_d;
  logic                     refuse_event;
  logic                     restore_event;
  logic                     restore_failed_q;
  logic                     all_down;
  logic                     any_overdue;
  logic                     step_wait_timeout;
  logic                     step_timeout;
  logic                     released_timeout;
  logic                     stray_event;
  logic                     capture_refused;

  logic                     request_waiting;
  logic      [RequestW-1:0] reset_steps_wait;
  logic      [RequestW-1:0] request_sum;
  logic      [RequestW-1:0] request_limit_q;
  logic      [RequestW-1:0] request_wait_q;
  logic                     request_expired;

  logic      [ SettleW-1:0] settle_count_q;
  logic                     settled;
  logic      [TimeoutW-1:0] quiesce_left_q;
  logic                     quiesce_expired_q;
  logic                     quiesce_timeout;

  logic                     capture_taken_q;
  logic                     capture_answered_q;
  logic                     occ_stuck_q;
  logic                     occ_raise;
  logic                     capture_done;
  logic                     capture_err;

  logic                     grant_q;
  logic                     refuse_q;
  logic                     scan_allow_q;
  logic                     capture_done_q;
  logic                     capture_err_q;
  core_err_t                err_q;
  tile_evt_t                evt_q;
  tile_phase_e              phase;
  tile_phase_e              phase_q;

  // handshakes
  cpn_handshake #(
      .SyncStages(SyncStages)
  ) u_drain (
      .clk_i      (clk_i),
      .rst_ni     (rst_sync_ni),
      .port_rst_ni(rst_ni),
      .want_i     (drain_want),
      .allow_i    (1'b1),
      .timeout_i  (drain_limit_q),
      .req_o      (drain_req_o),
      .ack_i      (drain_ack_i),
      .req_q_o    (drain_req),
      .ack_o      (drain_ack),
      .timeout_o  (drain_timeout),
      .overdue_o  (drain_overdue)
  );

  cpn_handshake #(
      .SyncStages(SyncStages)
  ) u_iso (
      .clk_i      (clk_i),
      .rst_ni     (rst_sync_ni),
      .port_rst_ni(rst_ni),
      .want_i     (iso_want),
      .allow_i    (1'b1),
      .timeout_i  (iso_limit_q),
      .req_o      (iso_req_o),
      .ack_i      (iso_ack_i),
      .req_q_o    (iso_req),
      .ack_o      (iso_ack),
      .timeout_o  (iso_timeout),
      .overdue_o  (iso_overdue)
  );

  cpn_handshake #(
      .SyncStages(SyncStages)
  ) u_reset (
      .clk_i      (clk_i),
      .rst_ni     (rst_sync_ni),
      .port_rst_ni(rst_ni),
      .want_i     (reset_want),
      .allow_i    (1'b1),
      .timeout_i  (reset_limit_q),
      .req_o      (tile_rst_req_o),
      .ack_i      (tile_rst_ack_i),
      .req_q_o    (reset_req),
      .ack_o      (reset_ack),
      .timeout_o  (reset_timeout),
      .overdue_o  (reset_overdue)
  );

  // the live isolation ack gates the rise of the OCC request
  cpn_handshake #(
      .SyncStages(SyncStages)
  ) u_occ (
      .clk_i      (clk_i),
      .rst_ni     (rst_sync_ni),
      .port_rst_ni(rst_ni),
      .want_i     (occ_want),
      .allow_i    (iso_ack),
      .timeout_i  (occ_limit_q),
      .req_o      (occ_req_o),
      .ack_i      (occ_ack_i),
      .req_q_o    (occ_req),
      .ack_o      (occ_ack),
      .timeout_o  (occ_timeout),
      .overdue_o  (occ_overdue)
  );

  assign drain_up = drain_req & drain_ack;
  assign drain_down = ~drain_req & ~drain_ack;
  assign iso_up = iso_req & iso_ack;
  assign iso_down = ~iso_req & ~iso_ack;
  assign reset_up = reset_req & reset_ack;
  assign reset_down = ~reset_req & ~reset_ack;
  assign occ_up = occ_req & occ_ack;
  assign occ_down = ~occ_req & ~occ_ack;
  assign all_down = drain_down & iso_down & reset_down & occ_down;
  assign drain_waiting = drain_req ^ drain_ack;
  assign iso_waiting = iso_req ^ iso_ack;
  assign reset_waiting = reset_req ^ reset_ack;
  assign occ_waiting = occ_req ^ occ_ack;
  assign any_overdue = drain_overdue | iso_overdue | reset_overdue | occ_overdue;

  // start-up wait for the ack synchronizers
  always_ff @(posedge clk_i or negedge rst_sync_ni) begin
    if (!rst_sync_ni) begin
      start_count_q <= '0;
    end else if (!start_done) begin
      start_count_q <= start_count_q + 1'b1;
    end
  end

  assign start_done = (start_count_q == StartW'(SyncStages));
  assign limit_ready = (start_count_q != '0);

  // A wait keeps the timeout of the cycle before it began, so a register
  // write changes only later waits. The acks read high until the start-up
  // check ends, so the waits open then take their timeouts at its end. The
  // reset value only has to exceed the wait count of the first cycle.
  always_ff @(posedge clk_i or negedge rst_sync_ni) begin
    if (!rst_sync_ni) begin
      drain_limit_q <= TimeoutW'(MinTimeout);
      iso_limit_q   <= TimeoutW'(MinTimeout);
      reset_limit_q <= TimeoutW'(MinTimeout);
      occ_limit_q   <= TimeoutW'(MinTimeout);
    end else begin
      if (!drain_waiting || !start_done) begin
        drain_limit_q <= drain_timeout_i;
      end
      if (!iso_waiting || !start_done) begin
        iso_limit_q <= iso_timeout_i;
      end
      if (!reset_waiting || !start_done) begin
        reset_limit_q <= reset_timeout_i;
      end
      if (!occ_waiting || !start_done) begin
        occ_limit_q <= occ_timeout_i;
      end
    end
  end

  // Restore states only hold or drop a request. After a reset with the
  // isolation ack still high the requests are already low, and raising
  // isolation again as the ack falls would reconnect nothing.
  assign permit = (state_q == StGranted);
  assign restoring = (state_q == StStart) || (state_q == StQuiesce) ||
                     (state_q == StResetRise) || (state_q == StResetFall) ||
                     (state_q == StUnisolate) || (state_q == StUndrain);

  always_comb begin
    drain_want = 1'b0;
    iso_want   = 1'b0;
    unique case (state_q)
      StDrain: begin
        drain_want = 1'b1;
      end
      StIsolate, StGranted: begin
        drain_want = 1'b1;
        iso_want   = 1'b1;
      end
      StQuiesce, StResetRise, StResetFall: begin
        drain_want = drain_req;
        iso_want   = iso_req;
      end
      StUnisolate: begin
        drain_want = drain_req;
      end
      default: ;
    endcase
  end

  assign reset_want = (state_q == StResetRise);

  // scan quiet time before the tile reset
  always_ff @(posedge clk_i or negedge rst_sync_ni) begin
    if (!rst_sync_ni) begin
      settle_count_q <= '0;
    end else if ((state_q != StQuiesce) || scan_active_i || scan_allow_q) begin
      settle_count_q <= '0;
    end else if (!settled) begin
      settle_count_q <= settle_count_q + 1'b1;
    end
  end

  assign settled = (settle_count_q >= settle_i);

  // the quiesce wait counts down from the reset timeout it began with
  always_ff @(posedge clk_i or negedge rst_sync_ni) begin
    if (!rst_sync_ni) begin
      quiesce_left_q    <= '0;
      quiesce_expired_q <= 1'b0;
    end else if (state_q != StQuiesce) begin
      quiesce_left_q    <= reset_timeout_i;
      quiesce_expired_q <= 1'b0;
    end else if (!quiesce_expired_q) begin
      if (quiesce_left_q == '0) begin
        quiesce_expired_q <= 1'b1;
      end else begin
        quiesce_left_q <= quiesce_left_q - 1'b1;
      end
    end
  end

  assign quiesce_timeout = (state_q == StQuiesce) & ~quiesce_expired_q & (quiesce_left_q == '0);

  // test request wait before Drain
  // An acknowledge that toggles on its own restarts its handshake's wait, so
  // no handshake times out. The request gets a wait of its own, long enough
  // for a full restore that meets every step's timeout. Quiesce and both
  // edges of the tile reset each wait up to the reset timeout. The limit is
  // summed into a register that holds while the request waits, and the wait
  // is held off in the first cycle after reset, before that register is
  // loaded.
  assign request_waiting = limit_ready & test_req_i & ~refused_q &
                           (restoring | (state_q == StIdle));
  assign reset_steps_wait = RequestW'(ResetTimedSteps) * RequestW'(reset_timeout_i);
  assign request_sum = RequestW'(settle_i)
      + reset_steps_wait
      + RequestW'(iso_timeout_i)
      + RequestW'(drain_timeout_i)
      + RequestW'(RestoreSteps * StepSlack);

  always_ff @(posedge clk_i or negedge rst_sync_ni) begin
    if (!rst_sync_ni) begin
      request_limit_q <= '0;
    end else if (!request_waiting) begin
      request_limit_q <= request_sum;
    end
  end

  always_ff @(posedge clk_i or negedge rst_sync_ni) begin
    if (!rst_sync_ni) begin
      request_wait_q <= '0;
    end else if (!request_waiting) begin
      request_wait_q <= '0;
    end else if (!request_expired) begin
      request_wait_q <= request_wait_q + 1'b1;
    end
  end

  assign request_expired = request_waiting & (request_wait_q >= request_limit_q);

  // sequence
  always_comb begin
    state_d = state_q;
    refused_d = refused_q & test_req_i;
    refuse_event = 1'b0;

    unique case (state_q)
      // After its own reset every request is already low, so the tile may be
      // reconnecting. No tile reset is asked for then, because the tile's own
      // reset comes with this one. The controller only waits for every
      // acknowledge to fall before it takes a new test.
      StStart: begin
        if (start_done) begin
          state_d = StUnisolate;
        end
      end

      // An ack that stays high or toggles in Idle would hold a request off for
      // ever, so once its wait or the request's own wait has run out the
      // request is refused instead.
      StIdle: begin
        if (test_req_i && !refused_q) begin
          if (all_down) begin
            state_d = StDrain;
          end else if (any_overdue || request_expired) begin
            refused_d = 1'b1;
            refuse_event = 1'b1;
          end
        end
      end

      StDrain: begin
        if (!test_req_i) begin
          state_d = StUndrain;
        end else if (drain_up) begin
          state_d = StIsolate;
        end else if (drain_timeout) begin
          refused_d = 1'b1;
          refuse_event = 1'b1;
          state_d = StUndrain;
        end
      end

      StIsolate: begin
        if (!test_req_i) begin
          state_d = StUnisolate;
        end else if (iso_up) begin
          state_d = StGranted;
        end else if (iso_timeout || iso_overdue) begin
          refused_d = 1'b1;
          refuse_event = 1'b1;
          state_d = StUnisolate;
        end
      end

      StGranted: begin
        if (!test_req_i) begin
          state_d = StQuiesce;
        end
      end

      StQuiesce: begin
        if (settled && occ_down) begin
          state_d = StResetRise;
        end
      end

      StResetRise: begin
        if (reset_up) begin
          state_d = StResetFall;
        end
      end

      StResetFall: begin
        if (reset_down) begin
          state_d = StUnisolate;
        end
      end

      StUnisolate: begin
        if (iso_down) begin
          state_d = StUndrain;
        end
      end

      StUndrain: begin
        if (drain_down && reset_down && occ_down) begin
          state_d = StIdle;
        end
      end

      default: begin
        state_d = StStart;
      end
    endcase

    // A test asked for while a restore is stuck is refused at once, so the
    // node holding its header does not wait on a tile that may never return.
    // A wait that timed out just before the restore began counts as well.
    if (restoring && (restore_failed_q || any_overdue || request_expired) && test_req_i &&
        !refused_q) begin
      refused_d = 1'b1;
      refuse_event = 1'b1;
    end
  end

  // A drain or isolation timeout of the step that waits on it is a refusal,
  // or part of the release once the request has fallen. Every other drain,
  // isolation or tile reset timeout outside the restore is a lost or stray
  // ack, such as an ack lost under the permit.
  assign step_wait_timeout = ((state_q == StDrain) & drain_timeout) |
                             ((state_q == StIsolate) & iso_timeout);
  assign step_timeout = test_req_i & step_wait_timeout;
  assign released_timeout = ~test_req_i & step_wait_timeout;
  assign restore_event = released_timeout |
                         (restoring & (drain_timeout | iso_timeout | reset_timeout | occ_timeout |
                                       quiesce_timeout));
  assign stray_event = ~restoring & ((drain_timeout & (state_q != StDrain)) |
                                     (iso_timeout & (state_q != StIsolate)) | reset_timeout);

  always_ff @(posedge clk_i or negedge rst_sync_ni) begin
    if (!rst_sync_ni) begin
      state_q <= StStart;
      refused_q <= 1'b0;
      restore_failed_q <= 1'b0;
    end else begin
      state_q   <= state_d;
      refused_q <= refused_d;
      if (state_q == StIdle) begin
        restore_failed_q <= 1'b0;
      end else if (restore_event) begin
        restore_failed_q <= 1'b1;
      end
    end
  end

  // capture handshake
  // A request outlives the permit until its ack comes, because the clock
  // controller may already be pulsing the tile. Each capture request from
  // the slice gets one answer, done or error, and none once it is withdrawn.
  assign occ_raise = permit & iso_ack & capture_req_i & ~capture_taken_q & ~capture_answered_q &
                     occ_down;
  assign occ_want = occ_raise | (occ_req & ~occ_ack);

  assign capture_done = occ_up & capture_taken_q & ~capture_answered_q & capture_req_i;
  // A capture that cannot start is answered with an error at once, so the
  // slice never waits on a lost tile. That is a capture without the permit (as
  // after this controller's own reset), one while the isolation ack is low
  // under the permit, and one while an OCC handshake that timed out has not
  // yet returned to idle.
  assign capture_err = (occ_timeout | (~capture_taken_q & (~(permit & iso_ack) |
                                                           (occ_stuck_q & ~occ_down)))) &
                       ~capture_answered_q & capture_req_i;
  assign capture_refused = capture_err & ~capture_taken_q & permit & ~iso_ack;

  always_ff @(posedge clk_i or negedge rst_sync_ni) begin
    if (!rst_sync_ni) begin
      capture_taken_q <= 1'b0;
      capture_answered_q <= 1'b0;
    end else if (!capture_req_i) begin
      capture_taken_q <= 1'b0;
      capture_answered_q <= 1'b0;
    end else begin
      if (occ_raise) begin
        capture_taken_q <= 1'b1;
      end
      if (capture_done || capture_err) begin
        capture_answered_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_sync_ni) begin
    if (!rst_sync_ni) begin
      occ_stuck_q <= 1'b0;
    end else if (occ_down) begin
      occ_stuck_q <= 1'b0;
    end else if (occ_timeout) begin
      occ_stuck_q <= 1'b1;
    end
  end

  // phase for the status register
  always_comb begin
    unique case (state_q)
      StIdle:                       phase = TilePhaseIdle;
      StDrain, StIsolate, StGranted: phase = TilePhaseTest;
      default:                      phase = TilePhaseRestore;
    endcase
  end

  // outputs to the slice and the registers
  always_ff @(posedge clk_i or negedge rst_sync_ni) begin
    if (!rst_sync_ni) begin
      grant_q <= 1'b0;
      refuse_q <= 1'b0;
      scan_allow_q <= 1'b0;
      capture_done_q <= 1'b0;
      capture_err_q <= 1'b0;
      err_q <= '0;
      evt_q <= '0;
      phase_q <= TilePhaseRestore;
    end else begin
      grant_q <= permit;
      refuse_q <= refused_q;
      scan_allow_q <= permit & iso_ack;
      capture_done_q <= capture_done;
      capture_err_q <= capture_err;
      err_q.refused <= refuse_event;
      err_q.occ_timeout <= occ_timeout;
      err_q.restore_timeout <= restore_event;
      evt_q.stray_ack <= stray_event;
      evt_q.capture_refused <= capture_refused;
      phase_q <= phase;
    end
  end

  assign grant_o = grant_q;
  assign refuse_o = refuse_q;
  assign scan_allow_o = scan_allow_q;
  assign capture_done_o = capture_done_q;
  assign capture_err_o = capture_err_q;
  assign err_o = err_q;
  assign evt_o = evt_q;
  assign phase_o = phase_q;

  // checks
  `CPN_ASSERT(TcPermitIsolated, $rose(permit) |-> $past(iso_up && drain_req), clk_i, rst_sync_ni)
  `CPN_ASSERT(TcAllowNeedsGrant, scan_allow_o |-> grant_o, clk_i, rst_sync_ni)
  `CPN_ASSERT(TcAllowNeedsIsoAck, scan_allow_o |-> $past(iso_ack), clk_i, rst_sync_ni)
  `CPN_ASSERT(TcGrantOrRefuse, !(grant_o && refuse_o), clk_i, rst_sync_ni)
  `CPN_ASSERT(TcCaptureAnswerAsked, capture_done_o || capture_err_o |-> $past(capture_req_i), clk_i,
              rst_sync_ni)
  `CPN_ASSERT(TcOccRiseNeedsPermit, $rose(occ_req) |-> $past(permit), clk_i, rst_sync_ni)
  `CPN_ASSERT(TcOccPortNeedsIsolation, occ_req_o |-> iso_req_o, clk_i, rst_sync_ni && rst_ni)
  `CPN_ASSERT(TcOccDropsAtAck, occ_up |=> !occ_req, clk_i, rst_sync_ni)
  `CPN_ASSERT(TcIsoHeldWhileScan,
              $fell(iso_req) && !$past(iso_want) |-> !scan_allow_o && !scan_active_i && occ_down,
              clk_i, rst_sync_ni)
  `CPN_ASSERT(TcNoGrantWhileRefused, refused_q |-> !permit, clk_i, rst_sync_ni)
  `CPN_ASSERT(TcDrainBounded, state_q == StDrain && drain_timeout |=> state_q != StDrain, clk_i,
              rst_sync_ni)
  `CPN_ASSERT(TcIsolateBounded, state_q == StIsolate && iso_timeout |=> state_q != StIsolate,
              clk_i, rst_sync_ni)
  `CPN_ASSERT(TcIdleAnswered, state_q == StIdle && test_req_i && !refused_q && !all_down &&
              any_overdue |=> refused_q, clk_i, rst_sync_ni)
  `CPN_ASSERT(TcRequestBounded, request_waiting && request_wait_q >= request_limit_q |=>
              refused_q || state_q == StDrain, clk_i, rst_sync_ni)
  `CPN_ASSERT(TcRequestLimitHeld, request_waiting && $past(request_waiting) |->
              $stable(request_limit_q), clk_i, rst_sync_ni)
  `CPN_ASSERT(TcRequestLimitStage, limit_ready && !request_waiting |=>
              request_limit_q == $past(request_sum), clk_i, rst_sync_ni)
  `CPN_ASSERT(TcTimeoutReported, drain_timeout || iso_timeout || reset_timeout |=>
              err_o.refused || err_o.restore_timeout || evt_o.stray_ack, clk_i, rst_sync_ni)
  `CPN_ASSERT(TcStepTimeoutRefused, step_timeout |=> err_o.refused, clk_i, rst_sync_ni)
  `CPN_ASSERT(TcStrayOutsideRestore, evt_o.stray_ack |-> !$past(restoring), clk_i, rst_sync_ni)
  `CPN_ASSERT(TcCaptureRefusedIsError, evt_o.capture_refused |-> capture_err_o, clk_i,
              rst_sync_ni)
  `CPN_ASSERT(TcWaitKeepsTimeout, start_done && $past(start_done) |->
              (!(drain_waiting && $past(drain_waiting)) || $stable(drain_limit_q)) &&
              (!(iso_waiting && $past(iso_waiting)) || $stable(iso_limit_q)) &&
              (!(reset_waiting && $past(reset_waiting)) || $stable(reset_limit_q)) &&
              (!(occ_waiting && $past(occ_waiting)) || $stable(occ_limit_q)), clk_i, rst_sync_ni)
  `CPN_ASSERT(TcQuiesceTakesTimeout, state_q == StQuiesce && $past(state_q) != StQuiesce |->
              quiesce_left_q == $past(reset_timeout_i), clk_i, rst_sync_ni)
  `CPN_ASSERT(TcPhaseAfterRestoreEvent, restore_event |=> phase_o != TilePhaseIdle, clk_i,
              rst_sync_ni)
  `CPN_ASSERT(TcPhaseLegal, phase_o != tile_phase_e'(2'd3), clk_i, rst_sync_ni)
  `CPN_ASSERT(TcTimeoutLegal, drain_timeout_i >= TimeoutW'(MinTimeout) &&
              iso_timeout_i >= TimeoutW'(MinTimeout) && reset_timeout_i >= TimeoutW'(MinTimeout) &&
              occ_timeout_i >= TimeoutW'(MinTimeout), clk_i, rst_sync_ni)
  `CPN_ASSERT_KNOWN(TcStateKnown, state_q, clk_i, rst_sync_ni)
  `CPN_COVER(TcCoverRefuse, refuse_event, clk_i, rst_sync_ni)
  `CPN_COVER(TcCoverLateOcc, occ_timeout ##[1:$] occ_up, clk_i, rst_sync_ni)
  `CPN_COVER(TcCoverStray, stray_event, clk_i, rst_sync_ni)
  `CPN_COVER(TcCoverCaptureRefused, capture_refused, clk_i, rst_sync_ni)

endmodule

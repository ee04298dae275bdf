`include "cpn_assert.svh"

module cpn_tap_if
  import cpn_pkg::*;
  import cpn_tap_pkg::*;
#(
    parameter int unsigned SyncStages = 2
) (
    // tap side
    input  logic                    tck_i,
    input  logic                    trst_ni,
    input  logic                    launch_i,
    input  reg_req_t                launch_req_i,
    output tap_status_t             status_o,
    output logic        [WordW-1:0] rdata_o,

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

  typedef enum logic [2:0] {
    BusStart = 3'd0,
    BusIdle  = 3'd1,
    BusIssue = 3'd2,
    BusWait  = 3'd3,
    BusAck   = 3'd4,
    BusDrop  = 3'd5
  } bus_state_e;

  localparam int unsigned StartW = $clog2(SyncStages + 1);
  localparam int unsigned AgeLimit = SyncStages + 1;
  localparam int unsigned AgeW = $clog2(AgeLimit + 1);

  // tap side
  logic                        cross_req_q;
  reg_req_t                    hold_req_q;
  logic                        ack_sync;
  logic                        drop_sync;
  logic                        busy_sync;
  logic                        crossing_free;
  logic                        start;
  logic                        drop_at_once;
  logic                        end_answered;
  logic                        end_dropped;
  logic                        access_end;
  logic                        bus_reset_q;
  logic                        bus_reset_sync;
  logic                        bus_reset_clear;
  logic       [      AgeW-1:0] req_age_q;
  logic                        req_old;
  logic                        req_clean_q;
  logic                        error_q;
  logic                        dropped_q;
  logic                        ignored_q;
  logic       [DoneCountW-1:0] done_count_q;
  logic       [     WordW-1:0] rdata_q;

  // bus side
  bus_state_e                  bus_state_q;
  bus_state_e                  bus_state_d;
  logic       [    StartW-1:0] start_count_q;
  logic                        req_sync;
  logic                        armed_q;
  logic                        refuse_stale;
  logic                        ack_q;
  logic                        drop_q;
  logic                        busy_q;
  reg_rsp_t                    hold_rsp_q;

  // The request fields and the answer cross without synchronizers. Each is
  // written only while its side's handshake bits are low and is read only
  // while they are high, so the paths are timed with a max-delay limit.

  // A refusal has its own line instead of a flag beside the answer, so the
  // answer register is never rewritten while the tap side may be sampling it
  // across a short bus reset.
  cpn_sync #(
      .Width     (1),
      .Stages    (SyncStages),
      .ResetValue(1'b1)
  ) u_ack_sync (
      .clk_i (tck_i),
      .rst_ni(trst_ni),
      .d_i   (ack_q),
      .q_o   (ack_sync)
  );

  cpn_sync #(
      .Width     (1),
      .Stages    (SyncStages),
      .ResetValue(1'b1)
  ) u_drop_sync (
      .clk_i (tck_i),
      .rst_ni(trst_ni),
      .d_i   (drop_q),
      .q_o   (drop_sync)
  );

  // Reads high after a tap reset until sampled, so no request rises while
  // the bus side may still be finishing one that the reset cut.
  cpn_sync #(
      .Width     (1),
      .Stages    (SyncStages),
      .ResetValue(1'b1)
  ) u_busy_sync (
      .clk_i (tck_i),
      .rst_ni(trst_ni),
      .d_i   (busy_q),
      .q_o   (busy_sync)
  );

  // bus reset capture
  // Set at once by a bus reset of any length, also while tck is stopped, and
  // cleared on a tck edge only once the crossing is idle again. An access
  // that was waiting is ended on the first tck edges that see it.
  always_ff @(posedge tck_i or negedge bus_rst_ni) begin
    if (!bus_rst_ni) begin
      bus_reset_q <= 1'b1;
    end else if (bus_reset_clear) begin
      bus_reset_q <= 1'b0;
    end
  end

  cpn_sync #(
      .Width     (1),
      .Stages    (SyncStages),
      .ResetValue(1'b0)
  ) u_bus_reset_sync (
      .clk_i (tck_i),
      .rst_ni(trst_ni),
      .d_i   (bus_reset_q),
      .q_o   (bus_reset_sync)
  );

  assign crossing_free = ~cross_req_q & ~ack_sync & ~drop_sync & ~busy_sync;
  assign bus_reset_clear = bus_reset_sync & crossing_free;

  // access start and end
  assign start = launch_i & crossing_free & ~bus_reset_sync;
  assign drop_at_once = launch_i & crossing_free & bus_reset_sync;

  // The flag ends a waiting access only if it was still seen low once the
  // request was older than the flag's synchronizer delay. The reset then
  // surely came after the request and the bus side will refuse it. A
  // younger request may have been raised after a very short reset had
  // already ended, so it waits for the bus side's own answer. An answer
  // seen in the same edge as a drop wins, since its data is complete.
  assign end_answered = cross_req_q & ack_sync;
  assign end_dropped = cross_req_q & (drop_sync | (bus_reset_sync & req_clean_q));
  assign access_end = end_answered | end_dropped | drop_at_once;

  always_ff @(posedge tck_i or negedge trst_ni) begin
    if (!trst_ni) begin
      cross_req_q <= 1'b0;
    end else if (start) begin
      cross_req_q <= 1'b1;
    end else if (end_answered || end_dropped) begin
      cross_req_q <= 1'b0;
    end
  end

  // request age
  always_ff @(posedge tck_i or negedge trst_ni) begin
    if (!trst_ni) begin
      req_age_q   <= '0;
      req_clean_q <= 1'b0;
    end else if (!cross_req_q) begin
      req_age_q   <= '0;
      req_clean_q <= 1'b0;
    end else begin
      if (!req_old) begin
        req_age_q <= req_age_q + 1'b1;
      end
      if (req_old && !bus_reset_sync) begin
        req_clean_q <= 1'b1;
      end
    end
  end

  assign req_old = (req_age_q == AgeW'(AgeLimit));

  // status
  always_ff @(posedge tck_i or negedge trst_ni) begin
    if (!trst_ni) begin
      error_q      <= 1'b0;
      dropped_q    <= 1'b0;
      ignored_q    <= 1'b0;
      done_count_q <= '0;
      rdata_q      <= '0;
    end else begin
      if (launch_i) begin
        ignored_q <= ~crossing_free;
      end
      if (access_end) begin
        done_count_q <= done_count_q + 1'b1;
        error_q      <= end_answered & hold_rsp_q.err;
        dropped_q    <= ~end_answered;
        rdata_q      <= (end_answered && !hold_rsp_q.err) ? hold_rsp_q.rdata : '0;
      end
    end
  end

  assign status_o = '{
          done_count: done_count_q,
          ignored: ignored_q,
          dropped: dropped_q,
          error: error_q,
          busy: ~crossing_free
      };
  assign rdata_o = rdata_q;

  // Not reset: a tap reset alone may come while the bus side is still
  // issuing these fields to the register file.
  always_ff @(posedge tck_i) begin
    if (start) begin
      hold_req_q.write <= launch_req_i.write;
      hold_req_q.addr  <= launch_req_i.addr;
      hold_req_q.wdata <= launch_req_i.write ? launch_req_i.wdata : '0;
    end
  end

  // bus side
  // After a reset the request is not trusted until the synchronizer has
  // refilled. A request that is high then may predate the reset, so it is
  // refused and not performed.
  cpn_sync #(
      .Width     (1),
      .Stages    (SyncStages),
      .ResetValue(1'b1)
  ) u_req_sync (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .d_i   (cross_req_q),
      .q_o   (req_sync)
  );

  assign refuse_stale = (bus_state_q == BusIdle) & req_sync & ~armed_q;

  always_comb begin
    bus_state_d = bus_state_q;
    unique case (bus_state_q)
      BusStart: begin
        if (start_count_q == StartW'(SyncStages)) begin
          bus_state_d = BusIdle;
        end
      end

      BusIdle: begin
        if (req_sync) begin
          bus_state_d = armed_q ? BusIssue : BusDrop;
        end
      end

      BusIssue: begin
        if (req_ready_i) begin
          bus_state_d = BusWait;
        end
      end

      BusWait: begin
        if (rsp_valid_i) begin
          bus_state_d = BusAck;
        end
      end

      BusAck, BusDrop: begin
        if (!req_sync) begin
          bus_state_d = BusIdle;
        end
      end

      default: begin
        bus_state_d = BusStart;
      end
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bus_state_q   <= BusStart;
      start_count_q <= '0;
      armed_q       <= 1'b0;
      ack_q         <= 1'b0;
      drop_q        <= 1'b0;
      busy_q        <= 1'b0;
    end else begin
      bus_state_q <= bus_state_d;
      if (bus_state_q == BusStart) begin
        start_count_q <= start_count_q + 1'b1;
      end
      if (bus_state_q != BusStart && !req_sync) begin
        armed_q <= 1'b1;
      end
      ack_q  <= (bus_state_d == BusAck);
      drop_q <= (bus_state_d == BusDrop);
      busy_q <= (bus_state_d != BusIdle) && (bus_state_d != BusStart);
    end
  end

  // not reset, for the same reason as the request fields
  always_ff @(posedge clk_i) begin
    if (bus_state_q == BusWait && rsp_valid_i) begin
      hold_rsp_q <= rsp_i;
    end
  end

  assign req_o = hold_req_q;
  assign req_valid_o = (bus_state_q == BusIssue);

  // tap side checks
  `CPN_ASSERT(TapReqRiseWhenFree, $rose(cross_req_q) |-> $past(crossing_free && !bus_reset_sync),
              tck_i, trst_ni)
  `CPN_ASSERT(TapReqFallOnAnswer, $fell(cross_req_q) |-> $past
                                  (ack_sync || drop_sync || (bus_reset_sync && req_clean_q)),
              tck_i, trst_ni)
  `CPN_ASSERT(TapHoldStable, cross_req_q && $past(cross_req_q) |-> $stable(hold_req_q), tck_i,
              trst_ni)
  `CPN_ASSERT(TapEndOnce, access_end |-> cross_req_q || drop_at_once, tck_i, trst_ni)
  `CPN_ASSERT(TapEndCounted, access_end |=> done_count_q == $past(done_count_q) + 1'b1, tck_i,
              trst_ni)
  `CPN_ASSERT(TapCountOnlyOnEnd, !access_end |=> $stable(done_count_q), tck_i, trst_ni)
  `CPN_ASSERT(TapResetFlagNoStart, bus_reset_sync |-> !start, tck_i, trst_ni)
  `CPN_ASSERT(TapFlagHeldWhileBusy, bus_reset_q && !crossing_free |=> bus_reset_q, tck_i, trst_ni)

  // bus side checks
  `CPN_ASSERT(BusValidHold, req_valid_o && !req_ready_i |=> req_valid_o && $stable(req_o), clk_i,
              rst_ni)
  `CPN_ASSERT(BusRspOnlyWhenWaiting, rsp_valid_i |-> bus_state_q == BusWait, clk_i, rst_ni)
  `CPN_ASSERT(BusAckOnAnswer, $rose(ack_q) |-> $past(rsp_valid_i), clk_i, rst_ni)
  `CPN_ASSERT(BusDropOnStale, $rose(drop_q) |-> $past(refuse_stale), clk_i, rst_ni)
  `CPN_ASSERT(BusAckDropExclusive, !(ack_q && drop_q), clk_i, rst_ni)
  `CPN_ASSERT(BusStaleNotIssued, refuse_stale |=> !req_valid_o, clk_i, rst_ni)
  `CPN_ASSERT(BusRspStable, ack_q && $past(ack_q) |-> $stable(hold_rsp_q), clk_i, rst_ni)
  `CPN_ASSERT(BusIssueArmed, req_valid_o |-> armed_q, clk_i, rst_ni)
  `CPN_ASSERT_KNOWN(BusStateKnown, bus_state_q, clk_i, rst_ni)
  `CPN_ASSERT_KNOWN(TapReqKnown, cross_req_q, tck_i, trst_ni)

endmodule

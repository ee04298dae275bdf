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
  logic                        bus_reset_flag;
  logic                        bus_reset_sync;
  logic                        req_clean;
  logic                        error_q;
  logic                        dropped_q;
  logic                        ignored_q;
  logic       [DoneCountW-1:0] done_count_q;
  logic       [     WordW-1:0] rdata_q;

  // bus side
  logic                        bus_ack;
  logic                        bus_drop;
  logic                        bus_busy;
  reg_rsp_t                    bus_answer;

  // The request fields and the answer cross without synchronizers. Each is
  // written only while its side's handshake bits are low and is read only
  // while they are high, so the paths are timed with a max-delay limit.

  // The bus reset flag is set also while tck is stopped, and clears on a tck
  // edge only once the crossing is idle again and the flag has been seen. An
  // access that was waiting is ended on the first tck edges that see it.
  cpn_cross_status #(
      .SyncStages(SyncStages)
  ) u_status (
      .clk_i           (tck_i),
      .rst_ni          (trst_ni),
      .bus_rst_ni      (bus_rst_ni),
      .cross_req_i     (cross_req_q),
      .flag_clear_i    (bus_reset_sync & crossing_free),
      .ack_i           (bus_ack),
      .drop_i          (bus_drop),
      .busy_i          (bus_busy),
      .ack_sync_o      (ack_sync),
      .drop_sync_o     (drop_sync),
      .busy_sync_o     (busy_sync),
      .bus_reset_o     (bus_reset_flag),
      .bus_reset_sync_o(bus_reset_sync),
      .req_clean_o     (req_clean)
  );

  assign crossing_free = ~cross_req_q & ~ack_sync & ~drop_sync & ~busy_sync;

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
  assign end_dropped = cross_req_q & (drop_sync | (bus_reset_sync & req_clean));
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
        error_q      <= end_answered & bus_answer.err;
        dropped_q    <= ~end_answered;
        rdata_q      <= (end_answered && !bus_answer.err) ? bus_answer.rdata : '0;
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
  cpn_cross_responder #(
      .SyncStages(SyncStages)
  ) u_responder (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .cross_req_i   (cross_req_q),
      .cross_fields_i(hold_req_q),
      .ack_o         (bus_ack),
      .drop_o        (bus_drop),
      .busy_o        (bus_busy),
      .answer_o      (bus_answer),
      .req_o         (req_o),
      .req_valid_o   (req_valid_o),
      .req_ready_i   (req_ready_i),
      .rsp_i         (rsp_i),
      .rsp_valid_i   (rsp_valid_i)
  );

  // tap side checks
  `CPN_ASSERT(TapReqRiseWhenFree, $rose(cross_req_q) |-> $past(crossing_free && !bus_reset_sync),
              tck_i, trst_ni)
  `CPN_ASSERT(TapReqFallOnAnswer, $fell(cross_req_q) |-> $past
                                  (ack_sync || drop_sync || (bus_reset_sync && req_clean)),
              tck_i, trst_ni)
  `CPN_ASSERT(TapHoldStable, cross_req_q && $past(cross_req_q) |-> $stable(hold_req_q), tck_i,
              trst_ni)
  `CPN_ASSERT(TapEndOnce, access_end |-> cross_req_q || drop_at_once, tck_i, trst_ni)
  `CPN_ASSERT(TapEndCounted, access_end |=> done_count_q == $past(done_count_q) + 1'b1, tck_i,
              trst_ni)
  `CPN_ASSERT(TapCountOnlyOnEnd, !access_end |=> $stable(done_count_q), tck_i, trst_ni)
  `CPN_ASSERT(TapResetFlagNoStart, bus_reset_sync |-> !start, tck_i, trst_ni)
  `CPN_ASSERT(TapFlagHeldWhileBusy, bus_reset_flag && !crossing_free |=> bus_reset_flag, tck_i, trst_ni)

  `CPN_ASSERT_KNOWN(TapReqKnown, cross_req_q, tck_i, trst_ni)

endmodule

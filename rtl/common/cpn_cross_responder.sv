`include "cpn_assert.svh"

module cpn_cross_responder
  import cpn_pkg::*;
#(
    parameter int unsigned SyncStages = 2
) (
    input logic clk_i,
    input logic rst_ni,

    // crossing
    input  logic     cross_req_i,
    input  reg_req_t cross_fields_i,
    output logic     ack_o,
    output logic     drop_o,
    output logic     busy_o,
    output reg_rsp_t answer_o,

    // register file port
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

  bus_state_e              bus_state_q;
  bus_state_e              bus_state_d;
  logic       [StartW-1:0] start_count_q;
  logic                    req_sync;
  logic                    armed_q;
  logic                    refuse_stale;
  logic                    ack_q;
  logic                    drop_q;
  logic                    busy_q;
  reg_rsp_t                answer_q;

  // After a reset the request is not trusted until the synchronizer has
  // refilled. A request that is high then may predate the reset, so it is
  // refused on the drop line and not performed.
  cpn_sync #(
      .Width     (1),
      .Stages    (SyncStages),
      .ResetValue(1'b1)
  ) u_req_sync (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .d_i   (cross_req_i),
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

  // Not reset, and loaded only from the register file. The far side may
  // still be sampling the last answer after a short reset of this side, so
  // a refusal leaves it as it was.
  always_ff @(posedge clk_i) begin
    if (bus_state_q == BusWait && rsp_valid_i) begin
      answer_q <= rsp_i;
    end
  end

  assign ack_o       = ack_q;
  assign drop_o      = drop_q;
  assign busy_o      = busy_q;
  assign answer_o    = answer_q;
  assign req_o       = cross_fields_i;
  assign req_valid_o = (bus_state_q == BusIssue);

  // answer hold
  // The far side may sample the answer from the rise of the acknowledge until
  // it lowers its request, and after a reset of this side its synchronizer
  // may still hold an acknowledge that the reset cleared here. The answer
  // must therefore stay put until the request has been seen low since then.
`ifndef SYNTHESIS
  logic answer_open_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      answer_open_q <= 1'b1;
    end else if (ack_q) begin
      answer_open_q <= 1'b1;
    end else if (!req_sync) begin
      answer_open_q <= 1'b0;
    end
  end
`endif

  `CPN_ASSERT(BusValidHold, req_valid_o && !req_ready_i |=> req_valid_o && $stable(req_o), clk_i,
              rst_ni)
  `CPN_ASSERT(BusRspOnlyWhenWaiting, rsp_valid_i |-> bus_state_q == BusWait, clk_i, rst_ni)
  `CPN_ASSERT(BusAckOnAnswer, $rose(ack_q) |-> $past(rsp_valid_i), clk_i, rst_ni)
  `CPN_ASSERT(BusDropOnStale, $rose(drop_q) |-> $past(refuse_stale), clk_i, rst_ni)
  `CPN_ASSERT(BusAckDropExclusive, !(ack_q && drop_q), clk_i, rst_ni)
  `CPN_ASSERT(BusStaleNotIssued, refuse_stale |=> !req_valid_o, clk_i, rst_ni)
  `CPN_ASSERT(BusRspStable, ack_q && $past(ack_q) |-> $stable(answer_q), clk_i, rst_ni)
  `CPN_ASSERT(BusAnswerHeldWhileOpen, answer_open_q |=> $stable(answer_q), clk_i, rst_ni)
  `CPN_ASSERT(BusIssueArmed, req_valid_o |-> armed_q, clk_i, rst_ni)
  `CPN_ASSERT_KNOWN(BusStateKnown, bus_state_q, clk_i, rst_ni)

endmodule

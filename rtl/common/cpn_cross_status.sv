`include "cpn_assert.svh"

module cpn_cross_status #(
    parameter int unsigned SyncStages = 2
) (
    input logic clk_i,
    input logic rst_ni,
    input logic bus_rst_ni,

    // own request and the flag's clear condition
    input logic cross_req_i,
    input logic flag_clear_i,

    // responder lines
    input logic ack_i,
    input logic drop_i,
    input logic busy_i,

    output logic ack_sync_o,
    output logic drop_sync_o,
    output logic busy_sync_o,
    output logic bus_reset_o,
    output logic bus_reset_sync_o,
    output logic req_clean_o
);

  localparam int unsigned AgeLimit = SyncStages + 1;
  localparam int unsigned AgeW = $clog2(AgeLimit + 1);

  logic            bus_reset_q;
  logic [AgeW-1:0] req_age_q;
  logic            req_old;
  logic            req_clean_q;

  // responder lines
  // They read high after a reset of this side until they have been sampled,
  // so no request rises while the responder may still be finishing one that
  // the reset cut.
  cpn_sync #(
      .Width     (1),
      .Stages    (SyncStages),
      .ResetValue(1'b1)
  ) u_ack_sync (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .d_i   (ack_i),
      .q_o   (ack_sync_o)
  );

  cpn_sync #(
      .Width     (1),
      .Stages    (SyncStages),
      .ResetValue(1'b1)
  ) u_busy_sync (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .d_i   (busy_i),
      .q_o   (busy_sync_o)
  );

  cpn_sync #(
      .Width     (1),
      .Stages    (SyncStages),
      .ResetValue(1'b1)
  ) u_drop_sync (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .d_i   (drop_i),
      .q_o   (drop_sync_o)
  );

  // bus reset capture
  // A bus reset of any length sets the flag at once, also between two edges
  // of this side's clock or while it is stopped. The owner decides when it
  // clears.
  always_ff @(posedge clk_i or negedge bus_rst_ni) begin
    if (!bus_rst_ni) begin
      bus_reset_q <= 1'b1;
    end else if (flag_clear_i) begin
      bus_reset_q <= 1'b0;
    end
  end

  // Reset low is safe here: the responder lines above hold off any new
  // request until this synchronizer has refilled too.
  cpn_sync #(
      .Width     (1),
      .Stages    (SyncStages),
      .ResetValue(1'b0)
  ) u_bus_reset_sync (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .d_i   (bus_reset_q),
      .q_o   (bus_reset_sync_o)
  );

  // request age
  // A request counts as clean once it is older than the flag's synchronizer
  // delay and the flag was still low. A bus reset seen after that surely came
  // after the request, so the responder will refuse it.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_age_q   <= '0;
      req_clean_q <= 1'b0;
    end else if (!cross_req_i) begin
      req_age_q   <= '0;
      req_clean_q <= 1'b0;
    end else begin
      if (!req_old) begin
        req_age_q <= req_age_q + 1'b1;
      end
      if (req_old && !bus_reset_sync_o) begin
        req_clean_q <= 1'b1;
      end
    end
  end

  assign req_old     = (req_age_q == AgeW'(AgeLimit));
  assign bus_reset_o = bus_reset_q;
  assign req_clean_o = req_clean_q;

  `CPN_ASSERT(StatusCleanOnlyWithRequest, req_clean_q |-> cross_req_i || $past(cross_req_i), clk_i,
              rst_ni)

endmodule

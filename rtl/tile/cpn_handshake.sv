`include "cpn_assert.svh"

module cpn_handshake
  import cpn_pkg::*;
#(
    parameter int unsigned SyncStages = 2
) (
    input logic clk_i,
    input logic rst_ni,
    input logic port_rst_ni,

    input logic                want_i,
    input logic                allow_i,
    input logic [TimeoutW-1:0] timeout_i,

    output logic req_o,
    input  logic ack_i,

    output logic req_q_o,
    output logic ack_o,
    output logic timeout_o,
    output logic overdue_o
);

  localparam int unsigned FillW = $clog2(SyncStages + 1);

  logic                ack_sync;
  logic                req_q;
  logic                req_d;
  logic                port_req_q;
  logic [   FillW-1:0] fill_q;
  logic                filled;
  logic                waiting;
  logic                due;
  logic [TimeoutW-1:0] wait_count_q;
  logic                expired_q;

  // The ack reads high until the synchronizer has refilled after reset, so
  // no request rises on an ack left over from before the reset.
  cpn_sync #(
      .Width     (1),
      .Stages    (SyncStages),
      .ResetValue(1'b1)
  ) u_ack_sync (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .d_i   (ack_i),
      .q_o   (ack_sync)
  );

  // four-phase rules
  always_comb begin
    req_d = req_q;
    if (want_i && allow_i && !req_q && !ack_sync) begin
      req_d = 1'b1;
    end else if (!want_i && req_q && ack_sync) begin
      req_d = 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_q <= 1'b0;
    end else begin
      req_q <= req_d;
    end
  end

  // The port copy is loaded beside req_q and is the only flop on
  // port_rst_ni, and nothing inside samples it. It holds while rst_ni is
  // asserted and drops on port_rst_ni, which the top asserts two edges later,
  // so the tile sees scan enable fall a cycle before its requests. Both resets
  // change on clock edges only, so rst_ni serves as a load enable here.
  // Allow gates only the rise of req_q, never the port, so a request once
  // raised stays up until its ack. After a port reset alone the port stays
  // low until req_q rises again, so it never rises on an old ack.
  always_ff @(posedge clk_i or negedge port_rst_ni) begin
    if (!port_rst_ni) begin
      port_req_q <= 1'b0;
    end else if (rst_ni) begin
      port_req_q <= req_d & (port_req_q | ~req_q);
    end
  end

  // The synchronizer reads high until it has refilled after reset, whatever
  // the far side does. A wait is timed from the reset, but a timeout is held
  // back until the refill, so one that was not real never fires.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fill_q <= '0;
    end else if (!filled) begin
      fill_q <= fill_q + 1'b1;
    end
  end

  assign filled = (fill_q == FillW'(SyncStages));

  // phase timer
  assign waiting = req_q ^ ack_sync;
  assign due = wait_count_q >= timeout_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wait_count_q <= '0;
      expired_q <= 1'b0;
    end else if (!waiting) begin
      wait_count_q <= '0;
      expired_q <= 1'b0;
    end else if (!expired_q) begin
      if (due) begin
        expired_q <= filled;
      end else begin
        wait_count_q <= wait_count_q + 1'b1;
      end
    end
  end

  assign timeout_o = filled & waiting & ~expired_q & due;
  assign overdue_o = waiting & expired_q;

  assign req_o = port_req_q;
  assign req_q_o = req_q;
  assign ack_o = ack_sync;

  `CPN_ASSERT(HsNoRiseOnAck, $rose(port_req_q) |-> !$past(ack_sync) && $past(allow_i), clk_i,
              port_rst_ni)
  `CPN_ASSERT(HsNoFallBeforeAck, $fell(port_req_q) && $past(rst_ni) |-> $past(ack_sync), clk_i,
              rst_ni && port_rst_ni)
  `CPN_ASSERT(HsTimerBound, waiting && !expired_q |-> wait_count_q <= timeout_i, clk_i, rst_ni)
  `CPN_ASSERT(HsTimeoutHeld, filled && waiting && $past(filled && waiting) |-> $stable(timeout_i),
              clk_i, rst_ni)
  `CPN_ASSERT(HsTimeoutOnce, timeout_o |=> !timeout_o, clk_i, rst_ni)
  `CPN_ASSERT(HsOverdueAfterTimeout, $rose(overdue_o) |-> $past(timeout_o), clk_i, rst_ni)

endmodule

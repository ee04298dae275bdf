`include "cpn_assert.svh"

module cpn_reg_arb
  import cpn_pkg::*;
  import cpn_reg_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input  reg_req_t apb_req_i,
    input  logic     apb_valid_i,
    output logic     apb_ready_o,

    input  reg_req_t tap_req_i,
    input  logic     tap_valid_i,
    output logic     tap_ready_o,

    output reg_req_t  req_o,
    output logic      valid_o,
    output reg_port_e port_o,

    input logic apb_done_i,
    input logic tap_done_i
);

  logic running_q;
  logic apb_busy_q;
  logic tap_busy_q;
  logic apb_ok;
  logic tap_ok;
  logic take_apb;
  logic take_tap;

  // A port with an access in flight is not served again until it has been
  // answered, and nothing is taken in the cycle reset is released.
  assign apb_ok   = running_q & apb_valid_i & ~apb_busy_q;
  assign tap_ok   = running_q & tap_valid_i & ~tap_busy_q;

  // APB first on a tie. The port just taken is busy in the next cycle, so the
  // request passed over is taken then with no record of who waited.
  assign take_apb = apb_ok;
  assign take_tap = tap_ok & ~apb_ok;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      running_q  <= 1'b0;
      apb_busy_q <= 1'b0;
      tap_busy_q <= 1'b0;
    end else begin
      running_q <= 1'b1;
      if (take_apb) begin
        apb_busy_q <= 1'b1;
      end else if (apb_done_i) begin
        apb_busy_q <= 1'b0;
      end
      if (take_tap) begin
        tap_busy_q <= 1'b1;
      end else if (tap_done_i) begin
        tap_busy_q <= 1'b0;
      end
    end
  end

  assign apb_ready_o = take_apb;
  assign tap_ready_o = take_tap;
  assign valid_o = take_apb | take_tap;
  assign port_o = take_tap ? PortTap : PortApb;
  assign req_o = take_tap ? tap_req_i : apb_req_i;

  `CPN_ASSERT(ArbOneTake, !(take_apb && take_tap), clk_i, rst_ni)
  `CPN_ASSERT(ArbApbAnsweredOnce, apb_done_i |-> apb_busy_q, clk_i, rst_ni)
  `CPN_ASSERT(ArbTapAnsweredOnce, tap_done_i |-> tap_busy_q, clk_i, rst_ni)
  `CPN_ASSERT(ArbApbAnswered, take_apb |-> ##2 apb_done_i, clk_i, rst_ni)
  `CPN_ASSERT(ArbTapAnswered, take_tap |-> ##2 tap_done_i, clk_i, rst_ni)
  `CPN_ASSERT(ArbApbHold, apb_valid_i && !apb_ready_o |=> apb_valid_i && $stable(apb_req_i), clk_i,
              rst_ni)
  `CPN_ASSERT(ArbTapHold, tap_valid_i && !tap_ready_o |=> tap_valid_i && $stable(tap_req_i), clk_i,
              rst_ni)
  `CPN_ASSERT(ArbPassedOverNext, apb_ok && tap_ok |=> take_tap, clk_i, rst_ni)
  `CPN_COVER(ArbCoverTie, apb_ok && tap_ok, clk_i, rst_ni)

endmodule

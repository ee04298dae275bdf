`include "cpn_assert.svh"

module cpn_owner
  import cpn_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic stream_names_i,
    input logic drained_i,
    input logic lbist_start_i,
    input logic lbist_busy_i,

    output owner_e owner_o,
    output logic   stream_claim_o,
    output logic   lbist_accept_o,
    output logic   lbist_refused_o
);

  owner_e owner_q;
  owner_e owner_d;
  logic   stream_claim;
  logic   refused_q;

  // A slice that still holds words of a stream test keeps the stream claim
  // after the layout has turned the core off.
  assign stream_claim = stream_names_i || ((owner_q == OwnerStream) && !drained_i);

  // fixed priority, stream first
  always_comb begin
    owner_d = owner_q;
    lbist_accept_o = 1'b0;
    unique case (owner_q)
      OwnerIdle: begin
        if (stream_claim) begin
          owner_d = OwnerStream;
        end else if (lbist_start_i) begin
          owner_d = OwnerLbist;
          lbist_accept_o = 1'b1;
        end
      end
      OwnerStream: begin
        if (!stream_claim) begin
          owner_d = OwnerIdle;
        end
      end
      OwnerLbist: begin
        if (!lbist_busy_i && drained_i) begin
          owner_d = OwnerIdle;
        end
      end
      /* verilator coverage_off */  // every state value is listed above
      default: begin
        owner_d = OwnerIdle;
      end
      /* verilator coverage_on */
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      owner_q   <= OwnerIdle;
      refused_q <= 1'b0;
    end else begin
      owner_q   <= owner_d;
      refused_q <= lbist_start_i && (owner_q != OwnerLbist) && !lbist_accept_o;
    end
  end

  assign owner_o = owner_q;
  assign stream_claim_o = stream_claim;
  assign lbist_refused_o = refused_q;

  `CPN_ASSERT(OwnerLegal, owner_q inside {OwnerIdle, OwnerStream, OwnerLbist}, clk_i, rst_ni)
  `CPN_ASSERT(OwnerNoStreamToLbist, owner_q == OwnerStream |=> owner_q != OwnerLbist, clk_i, rst_ni)
  `CPN_ASSERT(OwnerNoLbistToStream, owner_q == OwnerLbist |=> owner_q != OwnerStream, clk_i, rst_ni)
  `CPN_ASSERT(OwnerStreamByClaim, owner_q != OwnerStream ##1 owner_q == OwnerStream |-> $past
                                  (stream_claim), clk_i, rst_ni)
  `CPN_ASSERT(OwnerLbistByStart, owner_q != OwnerLbist ##1 owner_q == OwnerLbist |-> $past
                                 (lbist_start_i && !stream_claim), clk_i, rst_ni)
  `CPN_ASSERT(OwnerStreamHeld, owner_q == OwnerStream && stream_claim |=> owner_q == OwnerStream,
              clk_i, rst_ni)
  `CPN_ASSERT(OwnerLbistHeld,
              owner_q == OwnerLbist && (lbist_busy_i || !drained_i) |=> owner_q == OwnerLbist,
              clk_i, rst_ni)
  `CPN_ASSERT(
      OwnerStreamWins,
      owner_q == OwnerIdle && stream_claim && lbist_start_i |=> owner_q == OwnerStream && lbist_refused_o,
      clk_i, rst_ni)
  `CPN_ASSERT(OwnerRefusedUnderStream, lbist_refused_o |-> $past(owner_q) != OwnerLbist && $past
                                       (lbist_start_i) && owner_q != OwnerLbist, clk_i, rst_ni)

endmodule

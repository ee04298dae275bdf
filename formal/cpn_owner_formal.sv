module cpn_owner_formal
  import cpn_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic stream_names_i,
    input logic drained_i,
    input logic lbist_start_i,
    input logic lbist_busy_i
);

  owner_e owner;
  logic   stream_claim;
  logic   lbist_accept;
  logic   lbist_refused;

  cpn_owner u_owner (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .stream_names_i (stream_names_i),
      .drained_i      (drained_i),
      .lbist_start_i  (lbist_start_i),
      .lbist_busy_i   (lbist_busy_i),
      .owner_o        (owner),
      .stream_claim_o (stream_claim),
      .lbist_accept_o (lbist_accept),
      .lbist_refused_o(lbist_refused)
  );

  logic stream_owns;
  logic lbist_owns;

  assign stream_owns = (owner == OwnerStream);
  assign lbist_owns = (owner == OwnerLbist);

  // previous cycle
  logic   started_q;
  logic   live_q;
  owner_e owner_q;
  logic   stream_claim_q;
  logic   lbist_start_q;
  logic   lbist_accept_q;
  logic   lbist_busy_q;
  logic   drained_q;

  initial started_q = 1'b0;

  always @(posedge clk_i) begin
    started_q <= 1'b1;
    live_q <= rst_ni;
    owner_q <= owner;
    stream_claim_q <= stream_claim;
    lbist_start_q <= lbist_start_i;
    lbist_accept_q <= lbist_accept;
    lbist_busy_q <= lbist_busy_i;
    drained_q <= drained_i;
  end

  logic checked;
  logic held;

  assign checked = rst_ni & started_q;
  assign held = checked & live_q;

`ifdef FORMAL
  always_comb begin
    if (!started_q) begin
      assume (!rst_ni);
    end
  end

  // checks for the proof
  always_comb begin
    if (checked) begin
      assert (owner == OwnerIdle || owner == OwnerStream || owner == OwnerLbist);
      assert (!(stream_owns && lbist_owns));
      assert (!lbist_accept || (owner == OwnerIdle && lbist_start_i && !stream_claim));
    end
    if (held) begin
      assert (!(owner_q == OwnerStream && lbist_owns));
      assert (!(owner_q == OwnerLbist && stream_owns));
      assert (!(owner_q != OwnerLbist && lbist_owns) || lbist_accept_q);
      assert (!(owner_q == OwnerStream && stream_claim_q) || stream_owns);
      assert (!(owner_q == OwnerLbist && (lbist_busy_q || !drained_q)) || lbist_owns);
      assert (!(owner_q == OwnerStream && lbist_start_q) || (lbist_refused && !lbist_owns));
      assert (!(owner_q == OwnerIdle && stream_claim_q && lbist_start_q) ||
              (stream_owns && lbist_refused && !lbist_accept_q));
      assert (!(owner_q == OwnerLbist && lbist_start_q) || !lbist_refused);
      assert (!lbist_refused || (lbist_start_q && !lbist_accept_q && owner_q != OwnerLbist));
    end
  end
`else
  // the same checks for the simulator
  OwnerLegalSva: assert property (@(posedge clk_i) disable iff (!rst_ni)
    owner inside {OwnerIdle, OwnerStream, OwnerLbist});
  OwnerOneSva: assert property (@(posedge clk_i) disable iff (!rst_ni)
    !(stream_owns && lbist_owns));
  OwnerAcceptSva: assert property (@(posedge clk_i) disable iff (!rst_ni)
    lbist_accept |-> owner == OwnerIdle && lbist_start_i && !stream_claim);
  OwnerStreamToLbistSva: assert property (@(posedge clk_i) disable iff (!rst_ni)
    stream_owns |=> !lbist_owns);
  OwnerLbistToStreamSva: assert property (@(posedge clk_i) disable iff (!rst_ni)
    lbist_owns |=> !stream_owns);
  OwnerLbistByAcceptSva: assert property (@(posedge clk_i) disable iff (!rst_ni)
    !lbist_owns ##1 lbist_owns |-> $past(lbist_accept));
  OwnerStreamHeldSva: assert property (@(posedge clk_i) disable iff (!rst_ni)
    stream_owns && stream_claim |=> stream_owns);
  OwnerLbistHeldSva: assert property (@(posedge clk_i) disable iff (!rst_ni)
    lbist_owns && (lbist_busy_i || !drained_i) |=> lbist_owns);
  OwnerRefusedUnderStreamSva: assert property (@(posedge clk_i) disable iff (!rst_ni)
    stream_owns && lbist_start_i |=> lbist_refused && !lbist_owns);
  OwnerStreamWinsSva: assert property (@(posedge clk_i) disable iff (!rst_ni)
    owner == OwnerIdle && stream_claim && lbist_start_i |-> !lbist_accept ##1 stream_owns && lbist_refused);
  OwnerStartIgnoredSva: assert property (@(posedge clk_i) disable iff (!rst_ni)
    lbist_owns && lbist_start_i |=> !lbist_refused);
  OwnerRefusedCauseSva: assert property (@(posedge clk_i) disable iff (!rst_ni)
    lbist_refused |-> $past(lbist_start_i && !lbist_accept && !lbist_owns));
`endif

endmodule

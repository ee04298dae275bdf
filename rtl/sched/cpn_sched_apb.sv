`include "cpn_assert.svh"

module cpn_sched_apb
  import cpn_pkg::WordW;
  import cpn_sched_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // request from the command unit
    input  logic                       req_valid_i,
    input  apb_req_t                   req_i,
    output logic                       req_ready_o,
    output logic                       rsp_valid_o,
    output apb_rsp_t                   rsp_o,
    input  logic     [ApbTimeoutW-1:0] timeout_i,

    // network register port
    output logic                psel_o,
    output logic                penable_o,
    output logic                pwrite_o,
    output logic [NetAddrW-1:0] paddr_o,
    output logic [   WordW-1:0] pwdata_o,
    input  logic [   WordW-1:0] prdata_i,
    input  logic                pready_i,
    input  logic                pslverr_i
);

  typedef enum logic [1:0] {
    StIdle   = 2'd0,
    StSetup  = 2'd1,
    StAccess = 2'd2
  } state_e;

  state_e                     state_q;
  state_e                     state_d;
  logic                       psel_q;
  logic                       penable_q;
  logic                       pwrite_q;
  logic     [   NetAddrW-1:0] paddr_q;
  logic     [      WordW-1:0] pwdata_q;
  logic     [ApbTimeoutW-1:0] remaining_q;
  logic                       rsp_valid_q;
  apb_rsp_t                   rsp_q;

  logic                       accept;
  logic                       answer;
  logic                       expire;

  assign req_ready_o = (state_q == StIdle);
  assign accept = req_valid_i && req_ready_o;

  // An access ends when its remaining count is down to one, so a limit of
  // zero still gives the one access cycle that the protocol needs.
  assign answer = (state_q == StAccess) && pready_i;
  assign expire = (state_q == StAccess) && !pready_i && (remaining_q <= ApbTimeoutW'(1));

  always_comb begin
    state_d = state_q;
    unique case (state_q)
      StIdle: begin
        if (accept) begin
          state_d = StSetup;
        end
      end
      StSetup: begin
        state_d = StAccess;
      end
      StAccess: begin
        if (answer || expire) begin
          state_d = StIdle;
        end
      end
      default: begin
        state_d = StIdle;
      end
    endcase
  end

  // bus control
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= StIdle;
      psel_q <= 1'b0;
      penable_q <= 1'b0;
    end else begin
      state_q <= state_d;
      psel_q <= (state_d != StIdle);
      penable_q <= (state_d == StAccess);
    end
  end

  // address, data and limit of the access
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pwrite_q <= 1'b0;
      paddr_q <= '0;
      pwdata_q <= '0;
      remaining_q <= '0;
    end else begin
      if (accept) begin
        pwrite_q <= req_i.write;
        paddr_q <= req_i.addr;
        pwdata_q <= req_i.write ? req_i.wdata : '0;
        remaining_q <= timeout_i;
      end else if ((state_q == StAccess) && (remaining_q != '0)) begin
        remaining_q <= remaining_q - ApbTimeoutW'(1);
      end
    end
  end

  // answer
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsp_valid_q <= 1'b0;
      rsp_q <= '0;
    end else begin
      rsp_valid_q <= answer || expire;
      if (answer) begin
        rsp_q.error   <= pslverr_i;
        rsp_q.timeout <= 1'b0;
        rsp_q.rdata   <= prdata_i;
      end else if (expire) begin
        rsp_q.error   <= 1'b0;
        rsp_q.timeout <= 1'b1;
        rsp_q.rdata   <= '0;
      end
    end
  end

  assign psel_o = psel_q;
  assign penable_o = penable_q;
  assign pwrite_o = pwrite_q;
  assign paddr_o = paddr_q;
  assign pwdata_o = pwdata_q;
  assign rsp_valid_o = rsp_valid_q;
  assign rsp_o = rsp_q;

  // protocol
`ifndef SYNTHESIS
  logic setup;
  logic access_wait;
  logic [NetAddrW+WordW:0] fields;

  assign setup = psel_o && !penable_o;
  assign access_wait = psel_o && penable_o && !pready_i;
  assign fields = {pwrite_o, paddr_o, pwdata_o};
`endif

  `CPN_ASSERT(ApbEnableNeedsSelect, penable_o |-> psel_o, clk_i, rst_ni)
  `CPN_ASSERT(ApbSetupFirst, $rose(psel_o) |-> !penable_o, clk_i, rst_ni)
  `CPN_ASSERT(ApbSetupThenAccess, psel_o && !penable_o |=> psel_o && penable_o, clk_i, rst_ni)
  `CPN_ASSERT(ApbSetupStable, setup |=> $stable(fields), clk_i, rst_ni)
  `CPN_ASSERT(ApbAccessStable, access_wait |=> !psel_o || (penable_o && $stable(fields)), clk_i,
              rst_ni)
  `CPN_ASSERT(ApbIdleAfterAccess, psel_o && penable_o && pready_i |=> !psel_o, clk_i, rst_ni)
  `CPN_ASSERT(ApbTimeoutDrops, expire |=> !psel_o && !penable_o, clk_i, rst_ni)
  `CPN_ASSERT(ApbAcceptOnlyIdle, accept |-> !psel_o, clk_i, rst_ni)
  `CPN_ASSERT(ApbAnswerOnce, rsp_valid_o |-> !psel_o && $past(psel_o && penable_o), clk_i, rst_ni)
  `CPN_ASSERT(ApbAnswerKind, rsp_valid_o |-> !(rsp_o.error && rsp_o.timeout), clk_i, rst_ni)
  `CPN_ASSERT_KNOWN(ApbSelectKnown, psel_o, clk_i, rst_ni)
  `CPN_ASSERT_KNOWN(ApbEnableKnown, penable_o, clk_i, rst_ni)
  `CPN_ASSERT_KNOWN(ApbAnswerKnown, rsp_valid_o, clk_i, rst_ni)

endmodule

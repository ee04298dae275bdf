module sched_integ_apb_arb #(
  parameter int unsigned SlaveAddrW = 13
) (
  input  logic                  clk_i,
  input  logic                  rst_ni,

  input  logic [1:0]            psel_i,
  input  logic [1:0]            penable_i,
  input  logic [1:0]            pwrite_i,
  input  logic [1:0][15:0]      paddr_i,
  input  logic [1:0][31:0]      pwdata_i,
  output logic [1:0][31:0]      prdata_o,
  output logic [1:0]            pready_o,
  output logic [1:0]            pslverr_o,

  output logic                  s_psel_o,
  output logic                  s_penable_o,
  output logic                  s_pwrite_o,
  output logic [SlaveAddrW-1:0] s_paddr_o,
  output logic [31:0]           s_pwdata_o,
  input  logic [31:0]           s_prdata_i,
  input  logic                  s_pready_i,
  input  logic                  s_pslverr_i
);

  typedef enum logic [1:0] {
    ArbIdle,
    ArbSetup,
    ArbAccess,
    ArbDecodeError
  } arb_state_e;

  // a hung slave for one master's accesses to one address, set by the test
  bit block_on = 1'b0;
  int unsigned block_master = 0;
  bit [15:0] block_addr = '0;

  arb_state_e state_q;
  logic [1:0] eligible;
  logic [1:0] pending_q;
  logic       owner_q;
  logic       last_q;
  logic       pick;
  logic       done;

  // A master waits in its access phase while the slave serves a transfer of its own, with a
  // setup cycle and an idle cycle after it. An address above the slave's range is answered
  // here with an error, as the interconnect's decoder would.

  // round robin
  always_comb begin
    for (int m = 0; m < 2; m++) begin
      eligible[m] = pending_q[m] && !(block_on && block_master == m && paddr_i[m] == block_addr);
    end
    pick = last_q;
    if (eligible[!last_q]) pick = !last_q;
    else if (eligible[last_q]) pick = last_q;
  end

  assign done = (state_q == ArbAccess && s_pready_i) || state_q == ArbDecodeError;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= ArbIdle;
      pending_q <= '0;
      owner_q <= 1'b0;
      last_q <= 1'b1;
    end else begin
      // a master that gives up its transfer withdraws it
      for (int m = 0; m < 2; m++) begin
        if (psel_i[m] && !penable_i[m] && !pending_q[m]) pending_q[m] <= 1'b1;
        if (!psel_i[m] && !(state_q != ArbIdle && owner_q == m)) pending_q[m] <= 1'b0;
      end
      if (done) pending_q[owner_q] <= 1'b0;
      case (state_q)
        ArbIdle: begin
          if (eligible != '0) begin
            owner_q <= pick;
            last_q <= pick;
            state_q <= (paddr_i[pick] >> SlaveAddrW) != 0 ? ArbDecodeError : ArbSetup;
          end
        end
        ArbSetup: state_q <= ArbAccess;
        ArbAccess: if (s_pready_i) state_q <= ArbIdle;
        default: state_q <= ArbIdle;
      endcase
    end
  end

  assign s_psel_o = state_q == ArbSetup || state_q == ArbAccess;
  assign s_penable_o = state_q == ArbAccess;
  assign s_pwrite_o = pwrite_i[owner_q];
  assign s_paddr_o = paddr_i[owner_q][SlaveAddrW-1:0];
  assign s_pwdata_o = pwdata_i[owner_q];

  for (genvar m = 0; m < 2; m++) begin : g_master
    assign pready_o[m] = done && owner_q == m;
    assign pslverr_o[m] = pready_o[m] && (state_q == ArbDecodeError || s_pslverr_i);
    assign prdata_o[m] = (pready_o[m] && state_q == ArbAccess) ? s_prdata_i : '0;
  end

  // master rules
  for (genvar m = 0; m < 2; m++) begin : g_check
    property p_master_stable;
      @(posedge clk_i) disable iff (!rst_ni)
        psel_i[m] && !pready_o[m] ##1 psel_i[m] |-> $stable(paddr_i[m]) && $stable(pwrite_i[m]) &&
        $stable(pwdata_i[m]);
    endproperty
    a_master_stable : assert property (p_master_stable)
    else cpn_model_pkg::check_fail($sformatf("APB master %0d changed its transfer before the answer", m));

    property p_master_access;
      @(posedge clk_i) disable iff (!rst_ni) psel_i[m] && !penable_i[m] |=> penable_i[m];
    endproperty
    a_master_access : assert property (p_master_access)
    else cpn_model_pkg::check_fail($sformatf("APB master %0d setup phase not followed by access", m));
  end

endmodule

// The command unit reads the APB master's response only in a cycle with
// rsp_valid_o, so the response is compared in those cycles alone. The valid
// and the response leave as one port, so the equivalence check does not cut
// the circuit at the valid.
module cpn_sched_apb_answer
  import cpn_pkg::WordW;
  import cpn_sched_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input  logic                       req_valid_i,
    input  apb_req_t                   req_i,
    output logic                       req_ready_o,
    output logic     [$bits(apb_rsp_t):0] answer_o,
    input  logic     [ApbTimeoutW-1:0] timeout_i,

    output logic                psel_o,
    output logic                penable_o,
    output logic                pwrite_o,
    output logic [NetAddrW-1:0] paddr_o,
    output logic [   WordW-1:0] pwdata_o,
    input  logic [   WordW-1:0] prdata_i,
    input  logic                pready_i,
    input  logic                pslverr_i
);

  logic     rsp_valid;
  apb_rsp_t rsp;

  cpn_sched_apb u_apb (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .req_valid_i(req_valid_i),
      .req_i      (req_i),
      .req_ready_o(req_ready_o),
      .rsp_valid_o(rsp_valid),
      .rsp_o      (rsp),
      .timeout_i  (timeout_i),
      .psel_o     (psel_o),
      .penable_o  (penable_o),
      .pwrite_o   (pwrite_o),
      .paddr_o    (paddr_o),
      .pwdata_o   (pwdata_o),
      .prdata_i   (prdata_i),
      .pready_i   (pready_i),
      .pslverr_i  (pslverr_i)
  );

  assign answer_o = {rsp_valid, rsp_valid ? rsp : apb_rsp_t'('0)};

endmodule

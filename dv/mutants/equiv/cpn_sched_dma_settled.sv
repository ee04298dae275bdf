// While no request is in progress the odd-word flag is loaded from the request
// port in every cycle, so from the first edge after reset it holds the same
// value whatever its reset value. The flag is shown from then on.
module cpn_sched_dma_settled
  import cpn_pkg::WordW;
  import cpn_sched_pkg::*;
#(
  parameter int unsigned AxiDataW = 64
) (
  input  logic                  clk_i,
  input  logic                  rst_ni,

  input  logic                  req_valid_i,
  input  dma_req_t              req_i,
  output logic                  req_ready_o,
  input  logic                  abort_i,
  output logic                  idle_o,

  output logic                  word_valid_o,
  output dma_word_t             word_o,
  input  logic                  word_ready_i,

  output logic [FlashAddrW-1:0] araddr_o,
  output logic [7:0]            arlen_o,
  output logic [2:0]            arsize_o,
  output logic [1:0]            arburst_o,
  output logic                  arvalid_o,
  input  logic                  arready_i,

  input  logic [AxiDataW-1:0]   rdata_i,
  input  logic [1:0]            rresp_i,
  input  logic                  rlast_i,
  input  logic                  rvalid_i,
  output logic                  rready_o,

  output logic                  odd_o
);

  logic settled_q;

  cpn_sched_dma #(
    .AxiDataW(AxiDataW)
  ) u_dma (.*);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      settled_q <= 1'b0;
    end else begin
      settled_q <= 1'b1;
    end
  end

  assign odd_o = settled_q & u_dma.rd_odd_q;

endmodule

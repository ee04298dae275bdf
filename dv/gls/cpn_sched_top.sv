// The testbench sets NumTiles on cpn_sched_top, which the netlist lacks, so
// the netlist is renamed cpn_sched_top_gates and placed inside this shell.
// The testbench holds one bench per flash width and runs the one that +axi
// names. Only the width of the netlist gets it, and the shell of the other
// width drives its outputs low and stops the run if +axi selects it.
module cpn_sched_top
  import cpn_pkg::WordW;
  import cpn_sched_pkg::*;
#(
  parameter int unsigned NumTiles = 16,
  parameter int unsigned AxiDataW = 64
) (
  input  logic                  clk_i,
  input  logic                  rst_ni,
  input  logic                  psel_i,
  input  logic                  penable_i,
  input  logic                  pwrite_i,
  input  logic [SlaveAddrW-1:0] paddr_i,
  input  logic [WordW-1:0]      pwdata_i,
  output logic [WordW-1:0]      prdata_o,
  output logic                  pready_o,
  output logic                  pslverr_o,
  output logic                  irq_o,
  output logic                  busy_o,
  input  logic [NumTiles-1:0]   tile_idle_i,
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
  output logic [WordW-1:0]      out_data_o,
  output logic                  out_valid_o,
  input  logic                  out_ready_i,
  input  logic [WordW-1:0]      in_data_i,
  input  logic                  in_valid_i,
  output logic                  in_ready_o,
  output logic                  m_psel_o,
  output logic                  m_penable_o,
  output logic                  m_pwrite_o,
  output logic [NetAddrW-1:0]   m_paddr_o,
  output logic [WordW-1:0]      m_pwdata_o,
  input  logic [WordW-1:0]      m_prdata_i,
  input  logic                  m_pready_i,
  input  logic                  m_pslverr_i
);

  localparam bit Netlist = (NumTiles == 16) && (AxiDataW == 64);

  initial begin
    int unsigned axi;
    if (!$value$plusargs("axi=%d", axi)) axi = 64;
    if (axi == AxiDataW && !Netlist) begin
      $fatal(1, "the netlist was synthesized at NumTiles = 16 and AxiDataW = 64, not %0d and %0d",
             NumTiles, AxiDataW);
    end
  end

  if (Netlist) begin : g_gates
    cpn_sched_top_gates u_gates (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .psel_i     (psel_i),
      .penable_i  (penable_i),
      .pwrite_i   (pwrite_i),
      .paddr_i    (paddr_i),
      .pwdata_i   (pwdata_i),
      .prdata_o   (prdata_o),
      .pready_o   (pready_o),
      .pslverr_o  (pslverr_o),
      .irq_o      (irq_o),
      .busy_o     (busy_o),
      .tile_idle_i(tile_idle_i),
      .araddr_o   (araddr_o),
      .arlen_o    (arlen_o),
      .arsize_o   (arsize_o),
      .arburst_o  (arburst_o),
      .arvalid_o  (arvalid_o),
      .arready_i  (arready_i),
      .rdata_i    (rdata_i),
      .rresp_i    (rresp_i),
      .rlast_i    (rlast_i),
      .rvalid_i   (rvalid_i),
      .rready_o   (rready_o),
      .out_data_o (out_data_o),
      .out_valid_o(out_valid_o),
      .out_ready_i(out_ready_i),
      .in_data_i  (in_data_i),
      .in_valid_i (in_valid_i),
      .in_ready_o (in_ready_o),
      .m_psel_o   (m_psel_o),
      .m_penable_o(m_penable_o),
      .m_pwrite_o (m_pwrite_o),
      .m_paddr_o  (m_paddr_o),
      .m_pwdata_o (m_pwdata_o),
      .m_prdata_i (m_prdata_i),
      .m_pready_i (m_pready_i),
      .m_pslverr_i(m_pslverr_i)
    );
  end else begin : g_other_width
    assign {prdata_o, pready_o, pslverr_o, irq_o, busy_o, araddr_o, arlen_o, arsize_o, arburst_o,
            arvalid_o, rready_o, out_data_o, out_valid_o, in_ready_o, m_psel_o, m_penable_o, m_pwrite_o,
            m_paddr_o, m_pwdata_o} = '0;
  end

endmodule

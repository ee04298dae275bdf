// The top-level testbench sets NumCores on cpn_top, which the netlist lacks,
// so the netlist is renamed cpn_top_gates and placed inside this shell.
module cpn_top
  import cpn_pkg::*;
#(
  parameter int unsigned NumCores     = 2,
  parameter int unsigned TimeoutScale = DefaultTimeoutScale,
  parameter int unsigned DrainTimeout = DefaultDrainTimeout,
  parameter int unsigned IsoTimeout   = DefaultIsoTimeout,
  parameter int unsigned ResetTimeout = DefaultResetTimeout,
  parameter int unsigned OccTimeout   = DefaultOccTimeout
) (
  input  logic                               clk_i,
  input  logic                               rst_ni,
  input  logic                               tile_ctl_rst_ni,
  input  logic [WordW-1:0]                   in_data_i,
  input  logic                               in_valid_i,
  output logic                               in_ready_o,
  output logic [WordW-1:0]                   out_data_o,
  output logic                               out_valid_o,
  input  logic                               out_ready_i,
  output logic [NumCores-1:0][NumChains-1:0] scan_in_o,
  input  logic [NumCores-1:0][NumChains-1:0] scan_out_i,
  output logic [NumCores-1:0]                scan_en_o,
  output logic [NumCores-1:0]                shift_o,
  output logic [NumCores-1:0]                occ_req_o,
  input  logic [NumCores-1:0]                occ_ack_i,
  output logic [NumCores-1:0]                drain_req_o,
  input  logic [NumCores-1:0]                drain_ack_i,
  output logic [NumCores-1:0]                iso_req_o,
  input  logic [NumCores-1:0]                iso_ack_i,
  output logic [NumCores-1:0]                tile_rst_req_o,
  input  logic [NumCores-1:0]                tile_rst_ack_i,
  input  logic                               pclk_i,
  input  logic                               presetn_i,
  input  logic                               psel_i,
  input  logic                               penable_i,
  input  logic                               pwrite_i,
  input  logic [RegAddrW-1:0]                paddr_i,
  input  logic [WordW-1:0]                   pwdata_i,
  output logic [WordW-1:0]                   prdata_o,
  output logic                               pready_o,
  output logic                               pslverr_o,
  input  logic                               tck_i,
  input  logic                               trst_ni,
  input  logic                               tms_i,
  input  logic                               tdi_i,
  output logic                               tdo_o,
  output logic                               irq_o
);

  initial begin
    if (NumCores != 2) begin
      $fatal(1, "the netlist was synthesized at NumCores = 2, not %0d", NumCores);
    end
    if (TimeoutScale != DefaultTimeoutScale || DrainTimeout != DefaultDrainTimeout ||
        IsoTimeout != DefaultIsoTimeout || ResetTimeout != DefaultResetTimeout ||
        OccTimeout != DefaultOccTimeout) begin
      $fatal(1, "the netlist was synthesized with the default timeout parameters");
    end
  end

  cpn_top_gates u_gates (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .tile_ctl_rst_ni(tile_ctl_rst_ni),
    .in_data_i      (in_data_i),
    .in_valid_i     (in_valid_i),
    .in_ready_o     (in_ready_o),
    .out_data_o     (out_data_o),
    .out_valid_o    (out_valid_o),
    .out_ready_i    (out_ready_i),
    .scan_in_o      (scan_in_o),
    .scan_out_i     (scan_out_i),
    .scan_en_o      (scan_en_o),
    .shift_o        (shift_o),
    .occ_req_o      (occ_req_o),
    .occ_ack_i      (occ_ack_i),
    .drain_req_o    (drain_req_o),
    .drain_ack_i    (drain_ack_i),
    .iso_req_o      (iso_req_o),
    .iso_ack_i      (iso_ack_i),
    .tile_rst_req_o (tile_rst_req_o),
    .tile_rst_ack_i (tile_rst_ack_i),
    .pclk_i         (pclk_i),
    .presetn_i      (presetn_i),
    .psel_i         (psel_i),
    .penable_i      (penable_i),
    .pwrite_i       (pwrite_i),
    .paddr_i        (paddr_i),
    .pwdata_i       (pwdata_i),
    .prdata_o       (prdata_o),
    .pready_o       (pready_o),
    .pslverr_o      (pslverr_o),
    .tck_i          (tck_i),
    .trst_ni        (trst_ni),
    .tms_i          (tms_i),
    .tdi_i          (tdi_i),
    .tdo_o          (tdo_o),
    .irq_o          (irq_o)
  );

endmodule

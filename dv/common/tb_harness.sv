module tb_harness #(
    parameter int unsigned NumCores = 2,
    parameter realtime ClkPeriod = 2.5,
    parameter int unsigned ApbWaitLimit = 64
) (
    // clocks
    output logic        clk_o,
    output logic        pclk_o,
    output realtime     pclk_period_o,

    // resets
    input  logic        rst_ni,
    input  logic        presetn_i,
    input  logic        tile_ctl_rst_ni,
    input  logic        trst_ni,
    input  logic        bench_rst_ni,

    // stream
    input  logic [31:0] in_data_i,
    input  logic        in_valid_i,
    output logic        in_ready_o,
    output logic [31:0] out_data_o,
    output logic        out_valid_o,

    // apb answer
    output logic [31:0] prdata_o,
    output logic        pready_o,
    output logic        pslverr_o,

    // jtag
    input  logic        tck_i,
    input  logic        tms_i,
    input  logic        tdi_i,
    output logic        tdo_o,

    output logic        irq_o
);

  timeunit 1ns;
  timeprecision 1ps;

  localparam int unsigned Chains = 256;
  localparam int unsigned AckDelay = 3;

  // tiles
  logic [NumCores-1:0][Chains-1:0] scan_in;
  logic [NumCores-1:0] scan_en;
  logic [NumCores-1:0] shift;
  logic [NumCores-1:0] occ_req;
  logic [NumCores-1:0] drain_req;
  logic [NumCores-1:0] iso_req;
  logic [NumCores-1:0] tile_rst_req;
  logic [AckDelay-1:0][NumCores-1:0] occ_pipe;
  logic [AckDelay-1:0][NumCores-1:0] drain_pipe;
  logic [AckDelay-1:0][NumCores-1:0] iso_pipe;
  logic [AckDelay-1:0][NumCores-1:0] tile_rst_pipe;

  cpn_top #(
    .NumCores(NumCores)
  ) u_dut (
    .clk_i          (clk_o),
    .rst_ni         (rst_ni),
    .tile_ctl_rst_ni(tile_ctl_rst_ni),
    .in_data_i      (in_data_i),
    .in_valid_i     (in_valid_i),
    .in_ready_o     (in_ready_o),
    .out_data_o     (out_data_o),
    .out_valid_o    (out_valid_o),
    .out_ready_i    (1'b1),
    .scan_in_o      (scan_in),
    .scan_out_i     ('0),
    .scan_en_o      (scan_en),
    .shift_o        (shift),
    .occ_req_o      (occ_req),
    .occ_ack_i      (occ_pipe[AckDelay-1]),
    .drain_req_o    (drain_req),
    .drain_ack_i    (drain_pipe[AckDelay-1]),
    .iso_req_o      (iso_req),
    .iso_ack_i      (iso_pipe[AckDelay-1]),
    .tile_rst_req_o (tile_rst_req),
    .tile_rst_ack_i (tile_rst_pipe[AckDelay-1]),
    .pclk_i         (pclk_o),
    .presetn_i      (presetn_i),
    .psel_i         (u_apb.psel),
    .penable_i      (u_apb.penable),
    .pwrite_i       (u_apb.write),
    .paddr_i        (u_apb.addr),
    .pwdata_i       (u_apb.wdata),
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

  // clocks
  initial begin
    clk_o = 1'b0;
    forever #(ClkPeriod / 2) clk_o = ~clk_o;
  end

  // pclk_i period from +pclk_ps (default 20000), with a random phase to clk_i
  initial begin
    int unsigned period_ps;
    int unsigned phase_ps;
    if (!$value$plusargs("pclk_ps=%d", period_ps)) period_ps = 20000;
    phase_ps = 37 + $urandom_range(period_ps - 1);
    pclk_period_o = period_ps * 1ps;
    pclk_o = 1'b0;
    #(phase_ps * 1ps);
    forever begin
      pclk_o = 1'b1;
      #((period_ps / 2) * 1ps);
      pclk_o = 1'b0;
      #((period_ps - period_ps / 2) * 1ps);
    end
  end

  apb_master #(
    .WaitLimit(ApbWaitLimit)
  ) u_apb (
    .pclk_i   (pclk_o),
    .presetn_i(presetn_i),
    .prdata_i (prdata_o),
    .pready_i (pready_o),
    .pslverr_i(pslverr_o),
    .hold_i   (!rst_ni)
  );

  // tiles acknowledge each request a few cycles later
  always_ff @(posedge clk_o or negedge bench_rst_ni) begin
    if (!bench_rst_ni) begin
      occ_pipe <= '0;
      drain_pipe <= '0;
      iso_pipe <= '0;
      tile_rst_pipe <= '0;
    end else begin
      occ_pipe <= {occ_pipe[AckDelay-2:0], occ_req};
      drain_pipe <= {drain_pipe[AckDelay-2:0], drain_req};
      iso_pipe <= {iso_pipe[AckDelay-2:0], iso_req};
      tile_rst_pipe <= {tile_rst_pipe[AckDelay-2:0], tile_rst_req};
    end
  end

endmodule

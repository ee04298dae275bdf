module gls_reset_tb;

  import cpn_pkg::*;

  localparam int unsigned NumCores = 2;
  localparam int unsigned ResetCycles = 20;
  localparam int unsigned SettleCycles = 10;
  localparam int unsigned CheckCycles = 200;

  logic                               clk;
  logic                               pclk;
  logic                               tck;
  logic                               rst_n;
  logic                               tile_ctl_rst_n;
  logic                               presetn;
  logic                               trst_n;
  logic [WordW-1:0]                   out_data;
  logic                               in_ready;
  logic                               out_valid;
  logic [NumCores-1:0][NumChains-1:0] scan_in;
  logic [NumCores-1:0]                scan_en;
  logic [NumCores-1:0]                shift;
  logic [NumCores-1:0]                occ_req;
  logic [NumCores-1:0]                drain_req;
  logic [NumCores-1:0]                iso_req;
  logic [NumCores-1:0]                tile_rst_req;
  logic [WordW-1:0]                   prdata;
  logic                               pready;
  logic                               pslverr;
  logic                               tdo;
  logic                               irq;
  int unsigned                        checks;

  // bus, APB and TAP clocks
  initial clk = 1'b0;
  always #1.25ns clk = ~clk;
  initial pclk = 1'b0;
  always #10ns pclk = ~pclk;
  initial tck = 1'b0;
  always #25ns tck = ~tck;

  cpn_top #(
    .NumCores(NumCores)
  ) u_dut (
    .clk_i          (clk),
    .rst_ni         (rst_n),
    .tile_ctl_rst_ni(tile_ctl_rst_n),
    .in_data_i      ('0),
    .in_valid_i     (1'b0),
    .in_ready_o     (in_ready),
    .out_data_o     (out_data),
    .out_valid_o    (out_valid),
    .out_ready_i    (1'b1),
    .scan_in_o      (scan_in),
    .scan_out_i     ('0),
    .scan_en_o      (scan_en),
    .shift_o        (shift),
    .occ_req_o      (occ_req),
    .occ_ack_i      ('0),
    .drain_req_o    (drain_req),
    .drain_ack_i    ('0),
    .iso_req_o      (iso_req),
    .iso_ack_i      ('0),
    .tile_rst_req_o (tile_rst_req),
    .tile_rst_ack_i ('0),
    .pclk_i         (pclk),
    .presetn_i      (presetn),
    .psel_i         (1'b0),
    .penable_i      (1'b0),
    .pwrite_i       (1'b0),
    .paddr_i        ('0),
    .pwdata_i       ('0),
    .prdata_o       (prdata),
    .pready_o       (pready),
    .pslverr_o      (pslverr),
    .tck_i          (tck),
    .trst_ni        (trst_n),
    .tms_i          (1'b1),
    .tdi_i          (1'b0),
    .tdo_o          (tdo),
    .irq_o          (irq)
  );

  // Every register starts unknown. The resets are held low for several edges
  // of the slowest clock, so each reset synchronizer fills with zeros.
  initial begin
    rst_n = 1'b0;
    tile_ctl_rst_n = 1'b0;
    presetn = 1'b0;
    trst_n = 1'b0;
    checks = 0;
    repeat (ResetCycles) @(posedge tck);
    @(negedge clk);
    rst_n = 1'b1;
    tile_ctl_rst_n = 1'b1;
    presetn = 1'b1;
    trst_n = 1'b1;

    repeat (SettleCycles) @(posedge tck);
    repeat (CheckCycles) begin
      @(negedge clk);
      check_outputs();
    end
    if (checks != CheckCycles) begin
      $error("%0d checks ran, %0d expected", checks, CheckCycles);
    end
    $display("reset check: control outputs known and idle at %0d edges after reset", checks);
    $finish;
  end

  task automatic check_outputs();
    if ($isunknown({scan_en, shift, occ_req, drain_req, iso_req, tile_rst_req})) begin
      $error("tile control outputs unknown after reset: scan_en %b shift %b occ %b drain %b iso %b tile_rst %b",
             scan_en, shift, occ_req, drain_req, iso_req, tile_rst_req);
    end
    if ($isunknown({in_ready, out_valid})) begin
      $error("stream handshake unknown after reset: in_ready %b out_valid %b", in_ready, out_valid);
    end
    if ($isunknown({pready, pslverr, irq, tdo})) begin
      $error("register port outputs unknown after reset: pready %b pslverr %b irq %b tdo %b", pready,
             pslverr, irq, tdo);
    end

    // idle values after reset with no request and no error
    if ({scan_en, shift, occ_req, drain_req, iso_req, tile_rst_req} != '0) begin
      $error("a tile request or scan enable is high after reset");
    end
    if (out_valid || pready || pslverr || irq) begin
      $error("out_valid %b pready %b pslverr %b irq %b after reset", out_valid, pready, pslverr, irq);
    end
    checks++;
  endtask

endmodule

module gls_sched_reset_tb;

  import cpn_pkg::WordW;
  import cpn_sched_pkg::*;

  localparam int unsigned NumTiles = 16;
  localparam int unsigned AxiDataW = 64;
  localparam int unsigned ResetCycles = 20;
  localparam int unsigned CheckCycles = 200;

  logic                  clk;
  logic                  rst_n;
  logic [WordW-1:0]      prdata;
  logic                  pready;
  logic                  pslverr;
  logic                  irq;
  logic                  busy;
  logic [FlashAddrW-1:0] araddr;
  logic [7:0]            arlen;
  logic [2:0]            arsize;
  logic [1:0]            arburst;
  logic                  arvalid;
  logic                  rready;
  logic [WordW-1:0]      out_data;
  logic                  out_valid;
  logic                  in_ready;
  logic                  m_psel;
  logic                  m_penable;
  logic                  m_pwrite;
  logic [NetAddrW-1:0]   m_paddr;
  logic [WordW-1:0]      m_pwdata;
  int unsigned           checks;

  // the bus clock of the specification, 400 MHz
  initial clk = 1'b0;
  always #1.25ns clk = ~clk;

  cpn_sched_top #(
    .NumTiles(NumTiles),
    .AxiDataW(AxiDataW)
  ) u_dut (
    .clk_i      (clk),
    .rst_ni     (rst_n),
    .psel_i     (1'b0),
    .penable_i  (1'b0),
    .pwrite_i   (1'b0),
    .paddr_i    ('0),
    .pwdata_i   ('0),
    .prdata_o   (prdata),
    .pready_o   (pready),
    .pslverr_o  (pslverr),
    .irq_o      (irq),
    .busy_o     (busy),
    .tile_idle_i('1),
    .araddr_o   (araddr),
    .arlen_o    (arlen),
    .arsize_o   (arsize),
    .arburst_o  (arburst),
    .arvalid_o  (arvalid),
    .arready_i  (1'b1),
    .rdata_i    ('0),
    .rresp_i    ('0),
    .rlast_i    (1'b0),
    .rvalid_i   (1'b0),
    .rready_o   (rready),
    .out_data_o (out_data),
    .out_valid_o(out_valid),
    .out_ready_i(1'b1),
    .in_data_i  ('0),
    .in_valid_i (1'b0),
    .in_ready_o (in_ready),
    .m_psel_o   (m_psel),
    .m_penable_o(m_penable),
    .m_pwrite_o (m_pwrite),
    .m_paddr_o  (m_paddr),
    .m_pwdata_o (m_pwdata),
    .m_prdata_i ('0),
    .m_pready_i (1'b1),
    .m_pslverr_i(1'b0)
  );

  // Every register starts unknown. The reset is held low for many edges, so
  // the reset synchronizer fills with zeros.
  initial begin
    rst_n = 1'b0;
    checks = 0;
    repeat (ResetCycles) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;

    repeat (4) @(posedge clk);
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
    if ($isunknown({pready, pslverr, irq, busy})) begin
      $error("register port outputs unknown after reset: pready %b pslverr %b irq %b busy %b", pready,
             pslverr, irq, busy);
    end
    if ($isunknown({arvalid, rready, out_valid, in_ready})) begin
      $error("flash or stream handshake unknown after reset: arvalid %b rready %b out_valid %b in_ready %b",
             arvalid, rready, out_valid, in_ready);
    end
    if ($isunknown({m_psel, m_penable})) begin
      $error("network register port control unknown after reset: psel %b penable %b", m_psel, m_penable);
    end

    // idle values after reset with the scheduler disabled and no request
    if (arvalid || out_valid || m_psel || m_penable || busy || irq || pready || pslverr) begin
      $error("arvalid %b out_valid %b psel %b penable %b busy %b irq %b pready %b pslverr %b after reset",
             arvalid, out_valid, m_psel, m_penable, busy, irq, pready, pslverr);
    end
    if (!in_ready || !rready) begin
      $error("in_ready %b rready %b low out of reset", in_ready, rready);
    end
    checks++;
  endtask

endmodule

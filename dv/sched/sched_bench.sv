`include "cpn_assert.svh"

module sched_bench
  import sched_env_pkg::*;
#(
  parameter int unsigned NumTiles = 4,
  parameter int unsigned AxiDataW = 64
) ();

  timeunit 1ns;
  timeprecision 1ps;

  localparam realtime ClkPeriod = 2.5;

  sched_if #(
    .NumTiles(NumTiles),
    .AxiDataW(AxiDataW)
  ) bif ();

  cpn_sched_top #(
    .NumTiles(NumTiles),
    .AxiDataW(AxiDataW)
  ) u_dut (
    .clk_i        (bif.clk),
    .rst_ni       (bif.rst_n),
    .psel_i       (bif.psel),
    .penable_i    (bif.penable),
    .pwrite_i     (bif.pwrite),
    .paddr_i      (bif.paddr),
    .pwdata_i     (bif.pwdata),
    .prdata_o     (bif.prdata),
    .pready_o     (bif.pready),
    .pslverr_o    (bif.pslverr),
    .irq_o        (bif.irq),
    .busy_o       (bif.busy),
    .tile_idle_i  (bif.tile_idle),
    .araddr_o     (bif.araddr),
    .arlen_o      (bif.arlen),
    .arsize_o     (bif.arsize),
    .arburst_o    (bif.arburst),
    .arvalid_o    (bif.arvalid),
    .arready_i    (bif.arready),
    .rdata_i      (bif.rdata),
    .rresp_i      (bif.rresp),
    .rlast_i      (bif.rlast),
    .rvalid_i     (bif.rvalid),
    .rready_o     (bif.rready),
    .out_data_o   (bif.out_data),
    .out_valid_o  (bif.out_valid),
    .out_ready_i  (bif.out_ready),
    .in_data_i    (bif.in_data),
    .in_valid_i   (bif.in_valid),
    .in_ready_o   (bif.in_ready),
    .m_psel_o     (bif.m_psel),
    .m_penable_o  (bif.m_penable),
    .m_pwrite_o   (bif.m_pwrite),
    .m_paddr_o    (bif.m_paddr),
    .m_pwdata_o   (bif.m_pwdata),
    .m_prdata_i   (bif.m_prdata),
    .m_pready_i   (bif.m_pready),
    .m_pslverr_i  (bif.m_pslverr)
  );

  sched_env #(
    .NumTiles(NumTiles),
    .AxiDataW(AxiDataW)
  ) env;
  bit active = 1'b0;

  initial begin
    int unsigned axi;
    env = new();
    env.vif = bif;
    if (!$value$plusargs("axi=%d", axi)) axi = 64;
    if (axi == AxiDataW) begin
      active = 1'b1;
      env.main();
    end
  end

  initial begin
    wait (active);
    forever #(ClkPeriod / 2) bif.clk = ~bif.clk;
  end

  always @(posedge bif.clk) if (active) env.cycle++;
  always @(posedge bif.rst_n) if (active) env.release_cycle = env.cycle;

  // The models and the monitor work at the falling edge, where every port holds the value that the next
  // rising edge takes, because Verilator may show a class method the values after that edge. Their outputs
  // are flops of the rising edge.
  always @(negedge bif.clk) begin
    if (active && env.active) begin
      env.flash_edge();
      env.standin_apb_edge();
      env.monitor_edge();
      env.standin_return_edge();
      env.standin_ready_edge();
      env.irq_edge();
      env.idle_negedge();
      env.reset_check();
    end
  end

  always @(posedge bif.clk or negedge bif.rst_n) begin
    if (!bif.rst_n) begin
      bif.arready <= 1'b0;
      bif.rvalid <= 1'b0;
      bif.rlast <= 1'b0;
      bif.m_pready <= 1'b0;
      bif.in_valid <= 1'b0;
      bif.out_ready <= 1'b0;
    end else if (active && env.active) begin
      bif.arready <= env.arready_q;
      bif.rvalid <= env.rvalid_q;
      bif.rlast <= env.rlast_q;
      bif.rresp <= env.rresp_q;
      bif.rdata <= env.rdata_q;
      bif.m_pready <= env.m_pready_q;
      bif.m_pslverr <= env.m_pslverr_q;
      bif.m_prdata <= env.m_prdata_q;
      bif.in_valid <= env.in_valid_q;
      bif.in_data <= env.in_data_q;
      bif.out_ready <= env.out_ready_q;
    end
  end

  // address held until taken
  property ar_stable_p;
    @(posedge bif.clk) disable iff (!bif.rst_n) bif.arvalid && !bif.arready |=> bif.arvalid && $stable(bif.araddr) &&
                                                                               $stable(bif.arlen);
  endproperty
  assert property (ar_stable_p)
  else $error("flash: address channel changed before it was taken");

endmodule

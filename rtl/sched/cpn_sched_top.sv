`include "cpn_assert.svh"

module cpn_sched_top
  import cpn_pkg::WordW;
  import cpn_sched_pkg::*;
#(
  parameter int unsigned NumTiles = 16,
  parameter int unsigned AxiDataW = 64
) (
  input  logic                     clk_i,
  input  logic                     rst_ni,

  // register port
  input  logic                     psel_i,
  input  logic                     penable_i,
  input  logic                     pwrite_i,
  input  logic [SlaveAddrW-1:0]    paddr_i,
  input  logic [WordW-1:0]         pwdata_i,
  output logic [WordW-1:0]         prdata_o,
  output logic                     pready_o,
  output logic                     pslverr_o,

  output logic                     irq_o,
  output logic                     busy_o,

  // tiles
  input  logic [NumTiles-1:0]      tile_idle_i,

  // flash read port
  output logic [FlashAddrW-1:0]    araddr_o,
  output logic [7:0]               arlen_o,
  output logic [2:0]               arsize_o,
  output logic [1:0]               arburst_o,
  output logic                     arvalid_o,
  input  logic                     arready_i,
  input  logic [AxiDataW-1:0]      rdata_i,
  input  logic [1:0]               rresp_i,
  input  logic                     rlast_i,
  input  logic                     rvalid_i,
  output logic                     rready_o,

  // stream to the network ingress
  output logic [WordW-1:0]         out_data_o,
  output logic                     out_valid_o,
  input  logic                     out_ready_i,

  // stream from the network egress
  input  logic [WordW-1:0]         in_data_i,
  input  logic                     in_valid_i,
  output logic                     in_ready_o,

  // network register port
  output logic                     m_psel_o,
  output logic                     m_penable_o,
  output logic                     m_pwrite_o,
  output logic [NetAddrW-1:0]      m_paddr_o,
  output logic [WordW-1:0]         m_pwdata_o,
  input  logic [WordW-1:0]         m_prdata_i,
  input  logic                     m_pready_i,
  input  logic                     m_pslverr_i
);

  // reset, asserted at once and released on a clock edge
  logic                                rst_n;

  cpn_rst_sync u_rst_sync (
    .clk_i (clk_i),
    .rst_ni(rst_ni),
    .rst_no(rst_n)
  );

  // register file to scheduler
  logic                                sched_enable;
  logic [PrescaleW-1:0]                prescale;
  logic [GraceW-1:0]                   grace;
  logic [NumTiles-1:0]                 tile_enable;
  logic [NumTiles-1:0][PeriodW-1:0]    period;
  logic [NumTiles-1:0]                 run_now_set;
  logic [NumTiles-1:0]                 hold_clear;
  logic [NumTiles-1:0]                 overdue_clear;
  logic                                stopped_clear;
  logic                                counter_clear;

  // scheduler to register file
  logic [NumTiles-1:0]                 due;
  logic [NumTiles-1:0]                 overdue;
  logic [NumTiles-1:0]                 hold;
  logic [NumTiles-1:0]                 run_now_pending;
  logic                                stopped;
  logic                                overdue_event;
  logic [CounterW-1:0]                 overdue_count;
  logic                                tick;

  // register file to command unit
  logic [NumTiles-1:0][FlashAddrW-1:0] prog;
  logic [StrideW-1:0]                  stride;
  logic [NetAddrW-1:0]                 epoch_addr;
  logic [ReturnTimeoutW-1:0]           return_timeout;
  logic [PollTimeoutW-1:0]             poll_timeout;
  logic [ApbTimeoutW-1:0]              apb_timeout;
  logic                                abort;

  // pick and outcome
  logic                                pick_valid;
  logic                                pick_ready;
  logic [TileIdW-1:0]                  pick_tile;
  logic                                busy;
  run_phase_e                          phase;
  logic [TileIdW-1:0]                  run_tile;
  logic [RunNumberW-1:0]               run_number;
  logic                                result_valid;
  run_result_t                         result;

  // read dma
  logic                                dma_req_valid;
  logic                                dma_req_ready;
  dma_req_t                            dma_req;
  logic                                dma_abort;
  logic                                dma_idle;
  logic                                dma_word_valid;
  logic                                dma_word_ready;
  dma_word_t                           dma_word;
  logic                                route_stream;
  logic                                cmd_word_ready;

  // rewriter
  logic                                rw_start;
  logic [TileIdW-1:0]                  rw_tile;
  logic [WordW-1:0]                    rw_epoch;
  logic                                rw_cmd_valid;
  logic                                rw_cmd_ready;
  rw_cmd_t                             rw_cmd;
  logic                                rw_abort;
  logic                                rw_done;
  rw_status_t                          rw_status;
  logic                                rw_word_ready;
  pkt_count_t                          sent;

  // return checker
  logic                                rc_clear;
  logic                                rc_start;
  logic                                rc_wait;
  logic                                rc_drain;
  logic [ReturnTimeoutW-1:0]           rc_timeout;
  logic                                rc_done;
  error_e                              rc_status;

  // apb master
  logic                                apb_req_valid;
  logic                                apb_req_ready;
  apb_req_t                            apb_req;
  logic                                apb_rsp_valid;
  apb_rsp_t                            apb_rsp;
  logic [ApbTimeoutW-1:0]              apb_run_timeout;

  cpn_sched_regs #(
    .NumTiles(NumTiles)
  ) u_regs (
    .clk_i             (clk_i),
    .rst_ni            (rst_n),
    .psel_i            (psel_i),
    .penable_i         (penable_i),
    .pwrite_i          (pwrite_i),
    .paddr_i           (paddr_i),
    .pwdata_i          (pwdata_i),
    .prdata_o          (prdata_o),
    .pready_o          (pready_o),
    .pslverr_o         (pslverr_o),
    .irq_o             (irq_o),
    .enable_o          (sched_enable),
    .prescale_o        (prescale),
    .grace_o           (grace),
    .tile_enable_o     (tile_enable),
    .period_o          (period),
    .run_now_set_o     (run_now_set),
    .hold_clear_o      (hold_clear),
    .overdue_clear_o   (overdue_clear),
    .stopped_clear_o   (stopped_clear),
    .counter_clear_o   (counter_clear),
    .due_i             (due),
    .overdue_i         (overdue),
    .hold_i            (hold),
    .run_now_pending_i (run_now_pending),
    .stopped_i         (stopped),
    .overdue_event_i   (overdue_event),
    .overdue_count_i   (overdue_count),
    .prog_o            (prog),
    .stride_o          (stride),
    .epoch_addr_o      (epoch_addr),
    .return_timeout_o  (return_timeout),
    .poll_timeout_o    (poll_timeout),
    .apb_timeout_o     (apb_timeout),
    .abort_o           (abort),
    .busy_i            (busy),
    .phase_i           (phase),
    .tile_i            (run_tile),
    .result_valid_i    (result_valid),
    .result_i          (result)
  );

  cpn_sched_pick #(
    .NumTiles(NumTiles)
  ) u_pick (
    .clk_i             (clk_i),
    .rst_ni            (rst_n),
    .tile_idle_i       (tile_idle_i),
    .enable_i          (sched_enable),
    .prescale_i        (prescale),
    .grace_i           (grace),
    .tile_enable_i     (tile_enable),
    .period_i          (period),
    .run_now_set_i     (run_now_set),
    .hold_clear_i      (hold_clear),
    .overdue_clear_i   (overdue_clear),
    .stopped_clear_i   (stopped_clear),
    .counter_clear_i   (counter_clear),
    .tick_o            (tick),
    .pick_valid_o      (pick_valid),
    .pick_tile_o       (pick_tile),
    .pick_ready_i      (pick_ready),
    .result_valid_i    (result_valid),
    .result_i          (result),
    .due_o             (due),
    .overdue_o         (overdue),
    .hold_o            (hold),
    .run_now_pending_o (run_now_pending),
    .stopped_o         (stopped),
    .overdue_event_o   (overdue_event),
    .overdue_count_o   (overdue_count)
  );

  cpn_sched_cmd #(
    .NumTiles(NumTiles)
  ) u_cmd (
    .clk_i             (clk_i),
    .rst_ni            (rst_n),
    .pick_valid_i      (pick_valid),
    .pick_tile_i       (pick_tile),
    .pick_ready_o      (pick_ready),
    .prog_i            (prog),
    .stride_i          (stride),
    .epoch_addr_i      (epoch_addr),
    .return_timeout_i  (return_timeout),
    .poll_timeout_i    (poll_timeout),
    .apb_timeout_i     (apb_timeout),
    .abort_i           (abort),
    .tick_i            (tick),
    .busy_o            (busy),
    .phase_o           (phase),
    .tile_o            (run_tile),
    .run_o             (run_number),
    .result_valid_o    (result_valid),
    .result_o          (result),
    .dma_req_valid_o   (dma_req_valid),
    .dma_req_o         (dma_req),
    .dma_req_ready_i   (dma_req_ready),
    .dma_abort_o       (dma_abort),
    .dma_idle_i        (dma_idle),
    .route_stream_o    (route_stream),
    .word_valid_i      (dma_word_valid && !route_stream),
    .word_i            (dma_word),
    .word_ready_o      (cmd_word_ready),
    .rw_start_o        (rw_start),
    .rw_tile_o         (rw_tile),
    .rw_epoch_o        (rw_epoch),
    .rw_cmd_valid_o    (rw_cmd_valid),
    .rw_cmd_o          (rw_cmd),
    .rw_cmd_ready_i    (rw_cmd_ready),
    .rw_abort_o        (rw_abort),
    .rw_done_i         (rw_done),
    .rw_status_i       (rw_status),
    .rc_clear_o        (rc_clear),
    .rc_start_o        (rc_start),
    .rc_wait_o         (rc_wait),
    .rc_drain_o        (rc_drain),
    .rc_timeout_o      (rc_timeout),
    .rc_done_i         (rc_done),
    .rc_status_i       (rc_status),
    .apb_req_valid_o   (apb_req_valid),
    .apb_req_o         (apb_req),
    .apb_req_ready_i   (apb_req_ready),
    .apb_rsp_valid_i   (apb_rsp_valid),
    .apb_rsp_i         (apb_rsp),
    .apb_timeout_o     (apb_run_timeout)
  );

  cpn_sched_dma #(
    .AxiDataW(AxiDataW)
  ) u_dma (
    .clk_i        (clk_i),
    .rst_ni       (rst_n),
    .req_valid_i  (dma_req_valid),
    .req_i        (dma_req),
    .req_ready_o  (dma_req_ready),
    .abort_i      (dma_abort),
    .idle_o       (dma_idle),
    .word_valid_o (dma_word_valid),
    .word_o       (dma_word),
    .word_ready_i (dma_word_ready),
    .araddr_o     (araddr_o),
    .arlen_o      (arlen_o),
    .arsize_o     (arsize_o),
    .arburst_o    (arburst_o),
    .arvalid_o    (arvalid_o),
    .arready_i    (arready_i),
    .rdata_i      (rdata_i),
    .rresp_i      (rresp_i),
    .rlast_i      (rlast_i),
    .rvalid_i     (rvalid_i),
    .rready_o     (rready_o)
  );

  // dma words go to the rewriter during a stream and to the command unit otherwise
  assign dma_word_ready = route_stream ? rw_word_ready : cmd_word_ready;

  cpn_sched_rewrite u_rewrite (
    .clk_i        (clk_i),
    .rst_ni       (rst_n),
    .start_i      (rw_start),
    .tile_i       (rw_tile),
    .run_i        (run_number),
    .epoch_i      (rw_epoch),
    .cmd_valid_i  (rw_cmd_valid),
    .cmd_i        (rw_cmd),
    .cmd_ready_o  (rw_cmd_ready),
    .abort_i      (rw_abort),
    .done_o       (rw_done),
    .status_o     (rw_status),
    .word_valid_i (dma_word_valid && route_stream),
    .word_i       (dma_word),
    .word_ready_o (rw_word_ready),
    .out_data_o   (out_data_o),
    .out_valid_o  (out_valid_o),
    .out_ready_i  (out_ready_i),
    .sent_o       (sent)
  );

  cpn_sched_return u_return (
    .clk_i      (clk_i),
    .rst_ni     (rst_n),
    .in_data_i  (in_data_i),
    .in_valid_i (in_valid_i),
    .in_ready_o (in_ready_o),
    .sent_i     (sent),
    .run_i      (run_number),
    .clear_i    (rc_clear),
    .start_i    (rc_start),
    .wait_i     (rc_wait),
    .drain_i    (rc_drain),
    .timeout_i  (rc_timeout),
    .done_o     (rc_done),
    .status_o   (rc_status)
  );

  cpn_sched_apb u_apb (
    .clk_i       (clk_i),
    .rst_ni      (rst_n),
    .req_valid_i (apb_req_valid),
    .req_i       (apb_req),
    .req_ready_o (apb_req_ready),
    .rsp_valid_o (apb_rsp_valid),
    .rsp_o       (apb_rsp),
    .timeout_i   (apb_run_timeout),
    .psel_o      (m_psel_o),
    .penable_o   (m_penable_o),
    .pwrite_o    (m_pwrite_o),
    .paddr_o     (m_paddr_o),
    .pwdata_o    (m_pwdata_o),
    .prdata_i    (m_prdata_i),
    .pready_i    (m_pready_i),
    .pslverr_i   (m_pslverr_i)
  );

  assign busy_o = busy;

  // parameters
  if (NumTiles < 1 || NumTiles > MaxTiles) begin : g_bad_tiles
    $error("NumTiles must be 1 to %0d", MaxTiles);
  end
  if (AxiDataW != 32 && AxiDataW != 64) begin : g_bad_data
    $error("AxiDataW must be 32 or 64");
  end

  // ports
  `CPN_ASSERT_KNOWN(OutValidKnown, out_valid_o, clk_i, rst_n)
  `CPN_ASSERT_KNOWN(ArvalidKnown, arvalid_o, clk_i, rst_n)
  `CPN_ASSERT_KNOWN(MasterSelKnown, m_psel_o, clk_i, rst_n)
  `CPN_ASSERT_KNOWN(IrqKnown, irq_o, clk_i, rst_n)
  // The reset release is sampled with the ports, so the edge that releases
  // the logic is not judged by the ready of the cycle before it.
  `CPN_ASSERT(InReadyAlways, rst_n |-> in_ready_o, clk_i, rst_n)
  `CPN_ASSERT(OutHeld, out_valid_o && !out_ready_i |=> out_valid_o && $stable(out_data_o),
              clk_i, rst_n)

endmodule

`include "cpn_assert.svh"

module cpn_top
  import cpn_pkg::*;
#(
  parameter int unsigned NumCores     = 16,
  parameter int unsigned TimeoutScale = DefaultTimeoutScale,
  parameter int unsigned DrainTimeout = DefaultDrainTimeout,
  parameter int unsigned IsoTimeout   = DefaultIsoTimeout,
  parameter int unsigned ResetTimeout = DefaultResetTimeout,
  parameter int unsigned OccTimeout   = DefaultOccTimeout
) (
  input  logic                                 clk_i,
  input  logic                                 rst_ni,
  input  logic                                 tile_ctl_rst_ni,

  // stream ingress
  input  logic [WordW-1:0]                     in_data_i,
  input  logic                                 in_valid_i,
  output logic                                 in_ready_o,

  // stream egress
  output logic [WordW-1:0]                     out_data_o,
  output logic                                 out_valid_o,
  input  logic                                 out_ready_i,

  // tile scan ports
  output logic [NumCores-1:0][NumChains-1:0]   scan_in_o,
  input  logic [NumCores-1:0][NumChains-1:0]   scan_out_i,
  output logic [NumCores-1:0]                  scan_en_o,
  output logic [NumCores-1:0]                  shift_o,

  // tile handshakes
  output logic [NumCores-1:0]                  occ_req_o,
  input  logic [NumCores-1:0]                  occ_ack_i,
  output logic [NumCores-1:0]                  drain_req_o,
  input  logic [NumCores-1:0]                  drain_ack_i,
  output logic [NumCores-1:0]                  iso_req_o,
  input  logic [NumCores-1:0]                  iso_ack_i,
  output logic [NumCores-1:0]                  tile_rst_req_o,
  input  logic [NumCores-1:0]                  tile_rst_ack_i,

  // apb
  input  logic                                 pclk_i,
  input  logic                                 presetn_i,
  input  logic                                 psel_i,
  input  logic                                 penable_i,
  input  logic                                 pwrite_i,
  input  logic [RegAddrW-1:0]                  paddr_i,
  input  logic [WordW-1:0]                     pwdata_i,
  output logic [WordW-1:0]                     prdata_o,
  output logic                                 pready_o,
  output logic                                 pslverr_o,

  // tap
  input  logic                                 tck_i,
  input  logic                                 trst_ni,
  input  logic                                 tms_i,
  input  logic                                 tdi_i,
  output logic                                 tdo_o,

  output logic                                 irq_o
);

  // resets
  // Both domains on clk_i take their reset on a clock edge, assert and release
  // alike, so no flop of one domain changes between edges while a flop of the
  // other domain, still running, samples it.
  logic rst_bus_n;
  logic rst_tile_n;
  logic rst_tile_port_n;

  cpn_rst_sync #(
    .SyncAssert(1'b1)
  ) u_rst_bus (
    .clk_i (clk_i),
    .rst_ni(rst_ni),
    .rst_no(rst_bus_n)
  );

  cpn_rst_sync #(
    .SyncAssert(1'b1)
  ) u_rst_tile (
    .clk_i (clk_i),
    .rst_ni(tile_ctl_rst_ni),
    .rst_no(rst_tile_n)
  );

  // two edges later, so the tile requests fall a cycle after the gated scan enable
  cpn_rst_sync #(
    .Stages    (4),
    .SyncAssert(1'b1)
  ) u_rst_tile_port (
    .clk_i (clk_i),
    .rst_ni(tile_ctl_rst_ni),
    .rst_no(rst_tile_port_n)
  );

  // register access
  reg_req_t apb_req;
  logic     apb_req_valid;
  logic     apb_req_ready;
  reg_rsp_t apb_rsp;
  logic     apb_rsp_valid;
  reg_req_t tap_req;
  logic     tap_req_valid;
  logic     tap_req_ready;
  reg_rsp_t tap_rsp;
  logic     tap_rsp_valid;

  width_e                           width;
  stream_evt_t                      ingress_evt;
  stream_evt_t [NumCores-1:0]       node_evt;
  stream_evt_t                      stream_evt;
  layout_t                          active_layout;
  layout_t                          pending_layout;
  logic [NumCores-1:0][SettleW-1:0] settle;
  logic [NumCores-1:0]              core_fail;
  logic [NumCores-1:0]              fail_clear;
  core_err_t [NumCores-1:0]         core_err;
  tile_evt_t [NumCores-1:0]         core_evt;
  tile_phase_e [NumCores-1:0]       tile_phase;
  tile_timeouts_t                   timeouts;
  logic [NumCores-1:0]              grant;

  logic        [NumCores-1:0]                              lbist_start;
  logic        [NumCores-1:0][RingW-1:0]                   lbist_seed;
  logic        [NumCores-1:0][LbistCountW-1:0]             lbist_patterns;
  logic        [NumCores-1:0][MisrW-1:0]                   lbist_expected;
  logic        [NumCores-1:0][NumChains-1:0]               lbist_mask;
  owner_e      [NumCores-1:0]                              owner;
  logic        [NumCores-1:0]                              lbist_refused;
  logic        [NumCores-1:0]                              lbist_busy;
  logic        [NumCores-1:0]                              lbist_done;
  logic        [NumCores-1:0]                              lbist_pass;
  logic        [NumCores-1:0][MisrW-1:0]                   lbist_signature;
  diag_entry_t [NumCores-1:0][DiagEntries-1:0]             diag;
  logic        [NumCores-1:0][$clog2(DiagEntries+1)-1:0]   diag_entries;
  logic        [NumCores-1:0][DiagCountW-1:0]              diag_fail_count;
  logic        [NumCores-1:0]                              diag_clear;

  logic                                 launch;
  logic                                 launch_append;
  logic        [EpochW-1:0]             launch_epoch;
  logic        [FrameLenW-1:0]          launch_frame_len;
  cfg_record_t [NumCores-1:0]           launch_records;
  logic                                 launch_done;
  logic                                 launch_accepted;
  logic                                 launch_refused;
  logic                                 launch_rejected;
  logic                                 launch_hold;
  beat_t                                launch_beat;
  logic                                 launch_beat_valid;
  logic                                 launch_beat_ready;
  logic                                 ingress_between;
  logic                                 ingress_drained;

  cpn_apb_if u_apb_if (
    .pclk_i       (pclk_i),
    .presetn_i    (presetn_i),
    .psel_i       (psel_i),
    .penable_i    (penable_i),
    .pwrite_i     (pwrite_i),
    .paddr_i      (paddr_i),
    .pwdata_i     (pwdata_i),
    .prdata_o     (prdata_o),
    .pready_o     (pready_o),
    .pslverr_o    (pslverr_o),
    .clk_i        (clk_i),
    .rst_ni       (rst_bus_n),
    .bus_rst_ni   (rst_bus_n),
    .req_o        (apb_req),
    .req_valid_o  (apb_req_valid),
    .req_ready_i  (apb_req_ready),
    .rsp_i        (apb_rsp),
    .rsp_valid_i  (apb_rsp_valid)
  );

  cpn_regs #(
    .NumCores    (NumCores),
    .TimeoutScale(TimeoutScale),
    .DrainTimeout(DrainTimeout),
    .IsoTimeout  (IsoTimeout),
    .ResetTimeout(ResetTimeout),
    .OccTimeout  (OccTimeout)
  ) u_regs (
    .clk_i            (clk_i),
    .rst_ni           (rst_bus_n),
    .apb_req_i        (apb_req),
    .apb_req_valid_i  (apb_req_valid),
    .apb_req_ready_o  (apb_req_ready),
    .apb_rsp_o        (apb_rsp),
    .apb_rsp_valid_o  (apb_rsp_valid),
    .tap_req_i        (tap_req),
    .tap_req_valid_i  (tap_req_valid),
    .tap_req_ready_o  (tap_req_ready),
    .tap_rsp_o        (tap_rsp),
    .tap_rsp_valid_o  (tap_rsp_valid),
    .width_o          (width),
    .evt_i            (stream_evt),
    .active_i         (active_layout),
    .pending_i        (pending_layout),
    .settle_o         (settle),
    .core_fail_i      (core_fail),
    .fail_clear_o     (fail_clear),
    .core_err_i       (core_err),
    .core_evt_i       (core_evt),
    .tile_phase_i     (tile_phase),
    .grant_i          (grant),
    .timeouts_o       (timeouts),
    .lbist_start_o    (lbist_start),
    .lbist_seed_o     (lbist_seed),
    .lbist_patterns_o (lbist_patterns),
    .lbist_expected_o (lbist_expected),
    .lbist_mask_o     (lbist_mask),
    .owner_i          (owner),
    .lbist_refused_i  (lbist_refused),
    .lbist_busy_i     (lbist_busy),
    .lbist_done_i     (lbist_done),
    .lbist_pass_i     (lbist_pass),
    .lbist_signature_i(lbist_signature),
    .diag_i           (diag),
    .diag_entries_i   (diag_entries),
    .diag_fail_count_i(diag_fail_count),
    .diag_clear_o     (diag_clear),
    .launch_o           (launch),
    .launch_append_o    (launch_append),
    .launch_epoch_o     (launch_epoch),
    .launch_frame_len_o (launch_frame_len),
    .launch_records_o   (launch_records),
    .launch_done_i      (launch_done),
    .launch_accepted_i  (launch_accepted),
    .launch_refused_i   (launch_refused),
    .launch_rejected_i  (launch_rejected),
    .irq_o            (irq_o)
  );

  // tap
  cpn_tap u_tap (
    .tck_i        (tck_i),
    .trst_ni      (trst_ni),
    .tms_i        (tms_i),
    .tdi_i        (tdi_i),
    .tdo_o        (tdo_o),
    .clk_i        (clk_i),
    .rst_ni       (rst_bus_n),
    .bus_rst_ni   (rst_bus_n),
    .req_o        (tap_req),
    .req_valid_o  (tap_req_valid),
    .req_ready_i  (tap_req_ready),
    .rsp_i        (tap_rsp),
    .rsp_valid_i  (tap_rsp_valid)
  );

  // stream events, stale and layout verdicts counted once at node 0
  always_comb begin
    stream_evt = ingress_evt;
    stream_evt.stale = node_evt[0].stale;
    stream_evt.layout_mismatch = node_evt[0].layout_mismatch;
    stream_evt.cfg_epoch = node_evt[0].cfg_epoch;
    stream_evt.layout_lost = node_evt[0].layout_lost;
    stream_evt.disagree = 1'b0;
    for (int unsigned c = 0; c < NumCores; c++) begin
      stream_evt.disagree |= node_evt[c].disagree;
    end
  end

  // ring
  beat_t [NumCores:0] ring_beat;
  logic  [NumCores:0] ring_valid;
  logic  [NumCores:0] ring_ready;

  cpn_ingress #(
    .NumCores(NumCores)
  ) u_ingress (
    .clk_i        (clk_i),
    .rst_ni       (rst_bus_n),
    .width_i      (width),
    .in_data_i    (in_data_i),
    .in_valid_i   (in_valid_i),
    .in_ready_o   (in_ready_o),
    .beat_o       (ring_beat[0]),
    .beat_valid_o (ring_valid[0]),
    .beat_ready_i (ring_ready[0]),
    .hold_i         (launch_hold),
    .insert_i       (launch_beat),
    .insert_valid_i (launch_beat_valid),
    .insert_ready_o (launch_beat_ready),
    .between_o      (ingress_between),
    .drained_o      (ingress_drained),
    .synced_o     (),
    .evt_o        (ingress_evt)
  );

  // configuration launch
  cpn_launch #(
    .NumCores(NumCores)
  ) u_launch (
    .clk_i          (clk_i),
    .rst_ni         (rst_bus_n),
    .launch_i       (launch),
    .append_i       (launch_append),
    .epoch_i        (launch_epoch),
    .frame_len_i    (launch_frame_len),
    .records_i      (launch_records),
    .done_o         (launch_done),
    .accepted_o     (launch_accepted),
    .refused_o      (launch_refused),
    .rejected_o     (launch_rejected),
    .between_i      (ingress_between),
    .drained_i      (ingress_drained),
    .hold_o         (launch_hold),
    .insert_o       (launch_beat),
    .insert_valid_o (launch_beat_valid),
    .insert_ready_i (launch_beat_ready),
    .beat_i         (ring_beat[0]),
    .beat_valid_i   (ring_valid[0]),
    .beat_ready_i   (ring_ready[0])
  );

  for (genvar c = 0; c < NumCores; c++) begin : g_core
    logic test_req;
    logic capture_req;
    logic scan_active;
    logic refuse;
    logic scan_allow;
    logic capture_done;
    logic capture_err;
    layout_t active;
    layout_t pending;

    cpn_core_slice #(
      .NodeId(c)
    ) u_slice (
      .clk_i          (clk_i),
      .rst_ni         (rst_bus_n),
      .rst_sync_ni    (rst_bus_n),
      .up_beat_i      (ring_beat[c]),
      .up_valid_i     (ring_valid[c]),
      .up_ready_o     (ring_ready[c]),
      .dn_beat_o      (ring_beat[c+1]),
      .dn_valid_o     (ring_valid[c+1]),
      .dn_ready_i     (ring_ready[c+1]),
      .scan_in_o      (scan_in_o[c]),
      .scan_out_i     (scan_out_i[c]),
      .scan_en_o      (scan_en_o[c]),
      .shift_o        (shift_o[c]),
      .test_req_o     (test_req),
      .scan_active_o  (scan_active),
      .capture_req_o  (capture_req),
      .grant_i        (grant[c]),
      .refuse_i       (refuse),
      .scan_allow_i   (scan_allow),
      .capture_done_i (capture_done),
      .capture_err_i  (capture_err),
      .settle_i       (settle[c]),
      .active_o       (active),
      .pending_o      (pending),
      .fail_o         (core_fail[c]),
      .fail_clear_i   (fail_clear[c]),
      .evt_o          (node_evt[c]),
      .lbist_start_i      (lbist_start[c]),
      .lbist_seed_i       (lbist_seed[c]),
      .lbist_patterns_i   (lbist_patterns[c]),
      .lbist_expected_i   (lbist_expected[c]),
      .lbist_mask_i       (lbist_mask[c]),
      .owner_o            (owner[c]),
      .lbist_refused_o    (lbist_refused[c]),
      .lbist_busy_o       (lbist_busy[c]),
      .lbist_done_o       (lbist_done[c]),
      .lbist_pass_o       (lbist_pass[c]),
      .lbist_signature_o  (lbist_signature[c]),
      .diag_o             (diag[c]),
      .diag_entries_o     (diag_entries[c]),
      .diag_fail_count_o  (diag_fail_count[c]),
      .diag_clear_i       (diag_clear[c])
    );

    cpn_tile_ctl u_tile_ctl (
      .clk_i            (clk_i),
      .rst_ni           (rst_tile_port_n),
      .rst_sync_ni      (rst_tile_n),
      .test_req_i       (test_req),
      .capture_req_i    (capture_req),
      .scan_active_i    (scan_active),
      .grant_o          (grant[c]),
      .refuse_o         (refuse),
      .scan_allow_o     (scan_allow),
      .capture_done_o   (capture_done),
      .capture_err_o    (capture_err),
      .settle_i         (settle[c]),
      .drain_timeout_i  (timeouts.drain),
      .iso_timeout_i    (timeouts.iso),
      .reset_timeout_i  (timeouts.reset),
      .occ_timeout_i    (timeouts.occ),
      .drain_req_o      (drain_req_o[c]),
      .drain_ack_i      (drain_ack_i[c]),
      .iso_req_o        (iso_req_o[c]),
      .iso_ack_i        (iso_ack_i[c]),
      .tile_rst_req_o   (tile_rst_req_o[c]),
      .tile_rst_ack_i   (tile_rst_ack_i[c]),
      .occ_req_o        (occ_req_o[c]),
      .occ_ack_i        (occ_ack_i[c]),
      .err_o            (core_err[c]),
      .evt_o            (core_evt[c]),
      .phase_o          (tile_phase[c])
    );

    if (c == 0) begin : g_layout
      assign active_layout = active;
      assign pending_layout = pending;
    end else begin : g_layout_unused
      logic unused_layout;
      assign unused_layout = ^{active, pending};
    end
  end

  cpn_egress u_egress (
    .clk_i        (clk_i),
    .rst_ni       (rst_bus_n),
    .beat_i       (ring_beat[NumCores]),
    .beat_valid_i (ring_valid[NumCores]),
    .beat_ready_o (ring_ready[NumCores]),
    .out_data_o   (out_data_o),
    .out_valid_o  (out_valid_o),
    .out_ready_i  (out_ready_i)
  );

  initial begin
    assert (NumCores >= 1 && NumCores <= MaxCores)
    else $fatal(1, "NumCores must be 1 to %0d", MaxCores);
  end

  // A timeout below the ack synchronizer depth could never be met, and the
  // register file refuses such a count, so its reset value must obey too.
  localparam int unsigned MaxTimeoutCount = (1 << TimeoutCountW) - 1;

  if (DrainTimeout < MinTimeout || DrainTimeout > MaxTimeoutCount ||
      IsoTimeout < MinTimeout || IsoTimeout > MaxTimeoutCount ||
      ResetTimeout < MinTimeout || ResetTimeout > MaxTimeoutCount ||
      OccTimeout < MinTimeout || OccTimeout > MaxTimeoutCount) begin : g_bad_timeout
    $error("tile timeout counts must be %0d to %0d", MinTimeout, MaxTimeoutCount);
  end

  if (TimeoutScale > MaxTimeoutScale) begin : g_bad_timeout_scale
    $error("TimeoutScale must be at most %0d", MaxTimeoutScale);
  end

endmodule

`include "cpn_assert.svh"

module cpn_regs
  import cpn_pkg::*;
  import cpn_reg_pkg::*;
#(
    parameter int unsigned NumCores = 16,
    parameter int unsigned TimeoutScale = DefaultTimeoutScale,
    parameter int unsigned DrainTimeout = DefaultDrainTimeout,
    parameter int unsigned IsoTimeout = DefaultIsoTimeout,
    parameter int unsigned ResetTimeout = DefaultResetTimeout,
    parameter int unsigned OccTimeout = DefaultOccTimeout
) (
    input logic clk_i,
    input logic rst_ni,

    // apb port
    input  reg_req_t apb_req_i,
    input  logic     apb_req_valid_i,
    output logic     apb_req_ready_o,
    output reg_rsp_t apb_rsp_o,
    output logic     apb_rsp_valid_o,

    // tap port
    input  reg_req_t tap_req_i,
    input  logic     tap_req_valid_i,
    output logic     tap_req_ready_o,
    output reg_rsp_t tap_rsp_o,
    output logic     tap_rsp_valid_o,

    // stream
    output width_e      width_o,
    input  stream_evt_t evt_i,
    // only the epoch and valid fields of node 0's sets are shown
    /* verilator lint_off UNUSEDSIGNAL */
    input  layout_t     active_i,
    input  layout_t     pending_i,
    /* verilator lint_on UNUSEDSIGNAL */

    // cores
    output logic      [NumCores-1:0][SettleW-1:0] settle_o,
    input  logic      [NumCores-1:0]              core_fail_i,
    output logic      [NumCores-1:0]              fail_clear_o,
    input  core_err_t   [NumCores-1:0]              core_err_i,
    input  tile_evt_t   [NumCores-1:0]              core_evt_i,
    input  tile_phase_e [NumCores-1:0]              tile_phase_i,
    input  logic        [NumCores-1:0]              grant_i,
    output tile_timeouts_t                          timeouts_o,

    // lbist and diagnosis
    output logic        [NumCores-1:0]                   lbist_start_o,
    output logic        [NumCores-1:0][       RingW-1:0] lbist_seed_o,
    output logic        [NumCores-1:0][ LbistCountW-1:0] lbist_patterns_o,
    output logic        [NumCores-1:0][       MisrW-1:0] lbist_expected_o,
    output logic        [NumCores-1:0][   NumChains-1:0] lbist_mask_o,
    input  owner_e      [NumCores-1:0]                   owner_i,
    input  logic        [NumCores-1:0]                   lbist_refused_i,
    input  logic        [NumCores-1:0]                   lbist_busy_i,
    input  logic        [NumCores-1:0]                   lbist_done_i,
    input  logic        [NumCores-1:0]                   lbist_pass_i,
    input  logic        [NumCores-1:0][       MisrW-1:0] lbist_signature_i,
    input  diag_entry_t [NumCores-1:0][ DiagEntries-1:0] diag_i,
    input  logic        [NumCores-1:0][DiagEntriesW-1:0] diag_entries_i,
    input  logic        [NumCores-1:0][  DiagCountW-1:0] diag_fail_count_i,
    output logic        [NumCores-1:0]                   diag_clear_o,

    // configuration launch
    output logic                        launch_o,
    output logic                        launch_append_o,
    output logic        [   EpochW-1:0] launch_epoch_o,
    output logic        [FrameLenW-1:0] launch_frame_len_o,
    output cfg_record_t [ NumCores-1:0] launch_records_o,
    input  logic                        launch_done_i,
    input  logic                        launch_accepted_i,
    input  logic                        launch_refused_i,
    input  logic                        launch_rejected_i,

    output logic irq_o
);

  localparam logic [CoreIndexW-1:0] FirstCoreWindow = CoreWindowBase[RegAddrW-1:CoreWindowShift];
  localparam int unsigned OffsetW = CoreWindowShift;
  localparam logic [OffsetW-1:0] DiagEntryEnd = OffsetW'(OffsetDiagEntry +
                                                         DiagEntries * DiagEntryStride);
  localparam logic [OffsetW-1:0] LbistMaskEnd = OffsetW'(OffsetLbistMask +
                                                         LbistMaskWords * LbistMaskStride);
  localparam logic [RegAddrW-1:0] StageRecordEnd = RegAddrW'(OffsetStageRecord +
                                                             NumCores * StageRecordStride);
  localparam logic [TimeoutScaleW-1:0] ScaleReset = TimeoutScaleW'(TimeoutScale);
  localparam logic [TimeoutCounts-1:0][TimeoutCountW-1:0] CountReset = {
    TimeoutCountW'(OccTimeout),
    TimeoutCountW'(ResetTimeout),
    TimeoutCountW'(IsoTimeout),
    TimeoutCountW'(DrainTimeout)
  };

  typedef struct packed {
    logic                  valid;
    reg_port_e             port;
    logic                  write;
    reg_sel_e              sel;
    logic [CoreIndexW-1:0] core;
    logic [NodeIdW-1:0]    index;
    logic [WordW-1:0]      wdata;
  } decoded_t;

  // arbitration
  reg_req_t  arb_req;
  logic      arb_valid;
  reg_port_e arb_port;
  logic      apb_rsp_valid_q;
  logic      tap_rsp_valid_q;

  cpn_reg_arb u_arb (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .apb_req_i  (apb_req_i),
      .apb_valid_i(apb_req_valid_i),
      .apb_ready_o(apb_req_ready_o),
      .tap_req_i  (tap_req_i),
      .tap_valid_i(tap_req_valid_i),
      .tap_ready_o(tap_req_ready_o),
      .req_o      (arb_req),
      .valid_o    (arb_valid),
      .port_o     (arb_port),
      .apb_done_i (apb_rsp_valid_q),
      .tap_done_i (tap_rsp_valid_q)
  );

  // decode
  decoded_t                  dec_d;
  decoded_t                  dec_q;
  logic     [CoreIndexW-1:0] window;
  logic     [CoreIndexW-1:0] core_index;
  logic     [   OffsetW-1:0] offset;
  logic     [   OffsetW-1:0] entry_offset;
  logic     [   OffsetW-1:0] mask_offset;
  logic     [  RegAddrW-1:0] record_offset;
  logic                      aligned;

  assign window = arb_req.addr[RegAddrW-1:CoreWindowShift];
  assign core_index = window - FirstCoreWindow;
  assign offset = arb_req.addr[OffsetW-1:0];
  assign entry_offset = offset - OffsetDiagEntry;
  assign mask_offset = offset - OffsetLbistMask;
  assign record_offset = arb_req.addr - OffsetStageRecord;
  assign aligned = (offset[1:0] == 2'b00);

  always_comb begin
    dec_d.valid = arb_valid;
    dec_d.port  = arb_port;
    dec_d.write = arb_req.write;
    dec_d.wdata = arb_req.wdata;
    dec_d.core  = core_index;
    dec_d.index = '0;
    dec_d.sel   = SelNone;
    if (window < FirstCoreWindow) begin
      unique case (arb_req.addr)
        OffsetId:           dec_d.sel = SelId;
        OffsetCtrl:         dec_d.sel = SelCtrl;
        OffsetWidth:        dec_d.sel = SelWidth;
        OffsetErr:          dec_d.sel = SelErr;
        OffsetIrqEn:        dec_d.sel = SelIrqEn;
        OffsetStaleCnt:     dec_d.sel = SelStaleCnt;
        OffsetCrcCnt:       dec_d.sel = SelCrcCnt;
        OffsetEpoch:        dec_d.sel = SelEpoch;
        OffsetTimeoutScale: begin
          dec_d.sel   = SelTimeout;
          dec_d.index = NodeIdW'(TimeoutSlotScale);
        end
        OffsetDrainTimeout: begin
          dec_d.sel   = SelTimeout;
          dec_d.index = NodeIdW'(TimeoutSlotDrain);
        end
        OffsetIsoTimeout: begin
          dec_d.sel   = SelTimeout;
          dec_d.index = NodeIdW'(TimeoutSlotIso);
        end
        OffsetResetTimeout: begin
          dec_d.sel   = SelTimeout;
          dec_d.index = NodeIdW'(TimeoutSlotReset);
        end
        OffsetOccTimeout: begin
          dec_d.sel   = SelTimeout;
          dec_d.index = NodeIdW'(TimeoutSlotOcc);
        end
        OffsetStageEpoch:   dec_d.sel = SelStageEpoch;
        OffsetStageFrame:   dec_d.sel = SelStageFrame;
        OffsetLaunch:       dec_d.sel = SelLaunch;
        OffsetLaunchStatus: dec_d.sel = SelLaunchStatus;
        default: begin
          if (aligned && arb_req.addr >= OffsetStageRecord && arb_req.addr < StageRecordEnd) begin
            dec_d.sel   = SelStageRecord;
            dec_d.index = NodeIdW'(record_offset >> $clog2(StageRecordStride));
          end
        end
      endcase
    end else if (32'(core_index) < NumCores) begin
      unique case (offset)
        OffsetCoreStatus:       dec_d.sel = SelCoreStatus;
        OffsetCoreSettle:       dec_d.sel = SelCoreSettle;
        OffsetLbistCtrl:        dec_d.sel = SelLbistCtrl;
        OffsetLbistPatterns:    dec_d.sel = SelLbistPatterns;
        OffsetLbistSeedLo:      dec_d.sel = SelLbistSeedLo;
        OffsetLbistSeedHi:      dec_d.sel = SelLbistSeedHi;
        OffsetLbistExpectedLo:  dec_d.sel = SelLbistExpectedLo;
        OffsetLbistExpectedHi:  dec_d.sel = SelLbistExpectedHi;
        OffsetLbistSignatureLo: dec_d.sel = SelLbistSignatureLo;
        OffsetLbistSignatureHi: dec_d.sel = SelLbistSignatureHi;
        OffsetDiagCtrl:         dec_d.sel = SelDiagCtrl;
        OffsetDiagCount:        dec_d.sel = SelDiagCount;
        default: begin
          if (aligned && offset >= OffsetDiagEntry && offset < DiagEntryEnd) begin
            dec_d.sel   = entry_offset[DiagEntryShift-1] ? SelDiagEntryB : SelDiagEntryA;
            dec_d.index = NodeIdW'(entry_offset >> DiagEntryShift);
          end else if (aligned && offset >= OffsetLbistMask && offset < LbistMaskEnd) begin
            dec_d.sel   = SelLbistMask;
            dec_d.index = NodeIdW'(mask_offset >> $clog2(LbistMaskStride));
          end
        end
      endcase
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dec_q <= '0;
    end else begin
      dec_q <= dec_d;
    end
  end

  // state
  width_e                            width_q;
  logic   [ErrEventW-1:0]            err_q;
  logic                              summary_q;
  logic                              lbist_done_summary_q;
  logic                              lbist_refused_summary_q;
  logic                              launch_refused_q;
  logic                              layout_lost_q;
  logic                              stray_summary_q;
  logic                              capture_refused_summary_q;
  logic   [     ErrW-1:0]            irq_en_q;
  logic   [ CounterW-1:0]            stale_count_q;
  logic   [ CounterW-1:0]            crc_count_q;
  logic                              irq_q;

  // tile timeouts
  logic [ TimeoutScaleW-1:0]                    scale_q;
  logic [ TimeoutCounts-1:0][TimeoutCountW-1:0] count_q;
  logic [         WordW-1:0]                    timeout_rdata;
  logic [TimeoutCounts-1:0]                     count_hit;
  tile_timeouts_t                               timeouts_q;

  // read, check and write
  logic                              width_refused;
  logic                              timeout_refused;
  logic                              timeout_count_write;
  logic                              core_locked;
  logic                              core_refused;
  logic                              stage_refused;
  logic                              launch_collision;
  logic                              launch_outstanding;
  logic   [    WordW-1:0]            stage_rdata;
  logic                              refused;
  logic                              access_err;
  logic                              perform;
  logic   [    WordW-1:0]            rdata;
  logic   [    WordW-1:0]            core_word;
  logic   [ErrEventW-1:0]            evt_bits;
  logic                              counter_clear;
  logic   [     ErrW-1:0]            err_word;
  logic   [ NumCores-1:0]            core_hit;
  logic   [ NumCores-1:0]            core_locked_each;
  logic   [ NumCores-1:0]            core_error;
  logic   [ NumCores-1:0]            core_lbist_done;
  logic   [ NumCores-1:0]            core_lbist_refused;
  logic   [ NumCores-1:0]            core_stray_ack;
  logic   [ NumCores-1:0]            core_capture_refused;
  logic   [ NumCores-1:0][WordW-1:0] core_rdata;

  for (genvar c = 0; c < NumCores; c++) begin : g_hit
    assign core_hit[c] = core_window(dec_q.sel) && (dec_q.core == CoreIndexW'(c));
  end

  assign width_refused = dec_q.write && (dec_q.sel == SelWidth) && (dec_q.wdata[$bits(
      width_e
  )-1:0] == WidthRsvd);
  assign timeout_count_write = dec_q.write && (dec_q.sel == SelTimeout) &&
                               (dec_q.index != NodeIdW'(TimeoutSlotScale));
  assign timeout_refused = timeout_count_write &&
                           (dec_q.wdata[TimeoutCountW-1:0] < TimeoutCountW'(MinTimeout));
  assign core_locked = |(core_hit & core_locked_each);
  assign core_refused = dec_q.write && core_guarded(dec_q.sel) && core_locked;
  assign stage_refused = dec_q.write && staging_group(dec_q.sel) && launch_outstanding;
  assign launch_collision = dec_q.valid && stage_refused && (dec_q.sel == SelLaunch) &&
                            dec_q.wdata[LaunchBit];
  assign refused = width_refused | timeout_refused | core_refused | stage_refused;
  assign access_err = (dec_q.sel == SelNone) | refused;
  assign perform = dec_q.valid & dec_q.write & ~access_err;
  assign evt_bits = evt_i[ErrEventW-1:0];
  assign err_word = {
    capture_refused_summary_q,
    stray_summary_q,
    layout_lost_q,
    launch_refused_q,
    lbist_refused_summary_q,
    lbist_done_summary_q,
    summary_q,
    err_q
  };
  assign counter_clear = perform & (dec_q.sel == SelCtrl) & dec_q.wdata[CtrlCounterClearBit];

  always_comb begin
    core_word = '0;
    for (int unsigned c = 0; c < NumCores; c++) begin
      core_word |= core_hit[c] ? core_rdata[c] : '0;
    end
  end

  always_comb begin
    rdata = '0;
    unique case (dec_q.sel)
      SelId:       rdata = {IdCode, IdVersion, IdCoresW'(NumCores)};
      SelWidth:    rdata[$bits(width_e)-1:0] = width_q;
      SelErr:      rdata[ErrW-1:0] = err_word;
      SelIrqEn:    rdata[ErrW-1:0] = irq_en_q;
      SelStaleCnt: rdata[CounterW-1:0] = stale_count_q;
      SelCrcCnt:   rdata[CounterW-1:0] = crc_count_q;
      SelTimeout:  rdata = timeout_rdata;
      SelEpoch: begin
        rdata[EpochActiveLsb+:EpochW] = active_i.epoch;
        rdata[EpochActiveValidBit] = active_i.valid;
        rdata[EpochActiveRetiredBit] = active_i.retired;
        rdata[EpochPendingLsb+:EpochW] = pending_i.epoch;
        rdata[EpochPendingValidBit] = pending_i.valid;
      end
      default:     rdata = staging_group(dec_q.sel) ? stage_rdata : core_word;
    endcase
  end

  // timeout registers
  for (genvar k = 0; k < TimeoutCounts; k++) begin : g_count_hit
    assign count_hit[k] = (dec_q.index == NodeIdW'(TimeoutSlotDrain + k));
  end

  always_comb begin
    timeout_rdata = '0;
    if (dec_q.index == NodeIdW'(TimeoutSlotScale)) begin
      timeout_rdata[TimeoutScaleW-1:0] = scale_q;
    end
    for (int unsigned k = 0; k < TimeoutCounts; k++) begin
      timeout_rdata[TimeoutCountW-1:0] |= count_hit[k] ? count_q[k] : '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      scale_q <= ScaleReset;
      count_q <= CountReset;
    end else if (perform && (dec_q.sel == SelTimeout)) begin
      if (dec_q.index == NodeIdW'(TimeoutSlotScale)) begin
        scale_q <= dec_q.wdata[TimeoutScaleW-1:0];
      end
      for (int unsigned k = 0; k < TimeoutCounts; k++) begin
        if (count_hit[k]) begin
          count_q[k] <= dec_q.wdata[TimeoutCountW-1:0];
        end
      end
    end
  end

  // The shift to cycles is a register stage of its own, so the controllers'
  // waits and request limit start from flops.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      timeouts_q.drain <= TimeoutW'(CountReset[0]) << ScaleReset;
      timeouts_q.iso   <= TimeoutW'(CountReset[1]) << ScaleReset;
      timeouts_q.reset <= TimeoutW'(CountReset[2]) << ScaleReset;
      timeouts_q.occ   <= TimeoutW'(CountReset[3]) << ScaleReset;
    end else begin
      timeouts_q.drain <= TimeoutW'(count_q[0]) << scale_q;
      timeouts_q.iso   <= TimeoutW'(count_q[1]) << scale_q;
      timeouts_q.reset <= TimeoutW'(count_q[2]) << scale_q;
      timeouts_q.occ   <= TimeoutW'(count_q[3]) << scale_q;
    end
  end

  assign timeouts_o = timeouts_q;

  // answer
  reg_rsp_t rsp_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsp_q <= '0;
      apb_rsp_valid_q <= 1'b0;
      tap_rsp_valid_q <= 1'b0;
    end else begin
      apb_rsp_valid_q <= dec_q.valid & (dec_q.port == PortApb);
      tap_rsp_valid_q <= dec_q.valid & (dec_q.port == PortTap);
      if (dec_q.valid) begin
        rsp_q.err   <= access_err;
        rsp_q.rdata <= (dec_q.write || access_err) ? '0 : rdata;
      end
    end
  end

  assign apb_rsp_o = rsp_q;
  assign tap_rsp_o = rsp_q;
  assign apb_rsp_valid_o = apb_rsp_valid_q;
  assign tap_rsp_valid_o = tap_rsp_valid_q;

  // global registers
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      width_q  <= Width32;
      irq_en_q <= '0;
    end else if (perform) begin
      if (dec_q.sel == SelWidth) begin
        width_q <= width_e'(dec_q.wdata[$bits(width_e)-1:0]);
      end
      if (dec_q.sel == SelIrqEn) begin
        irq_en_q <= dec_q.wdata[ErrW-1:0];
      end
    end
  end

  // sticky errors, an event wins over a clearing write
  logic [ErrEventW-1:0] err_clear;

  assign err_clear = (perform && (dec_q.sel == SelErr)) ? dec_q.wdata[ErrEventW-1:0] : '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      err_q <= '0;
    end else begin
      err_q <= (err_q & ~err_clear) | evt_bits;
    end
  end

  // the launch refusals, sticky like the stream events
  logic launch_refused_clear;

  assign launch_refused_clear = perform && (dec_q.sel == SelErr) && dec_q.wdata[ErrLaunchRefusedBit];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      launch_refused_q <= 1'b0;
    end else begin
      launch_refused_q <= (launch_refused_q && !launch_refused_clear) || launch_collision ||
                          (launch_done_i && launch_refused_i);
    end
  end

  // layout losses at node 0, sticky like the stream events
  logic layout_lost_clear;

  assign layout_lost_clear = perform && (dec_q.sel == SelErr) && dec_q.wdata[ErrLayoutLostBit];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      layout_lost_q <= 1'b0;
    end else begin
      layout_lost_q <= (layout_lost_q && !layout_lost_clear) || evt_i.layout_lost;
    end
  end

  // staging group
  cpn_reg_stage #(
      .NumCores(NumCores)
  ) u_stage (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .sel_i        (dec_q.sel),
      .index_i      (dec_q.index),
      .write_i      (perform && staging_group(dec_q.sel)),
      .wdata_i      (dec_q.wdata),
      .rdata_o      (stage_rdata),
      .outstanding_o(launch_outstanding),
      .launch_o     (launch_o),
      .append_o     (launch_append_o),
      .epoch_o      (launch_epoch_o),
      .frame_len_o  (launch_frame_len_o),
      .records_o    (launch_records_o),
      .done_i       (launch_done_i),
      .accepted_i   (launch_accepted_i),
      .refused_i    (launch_refused_i),
      .rejected_i   (launch_rejected_i)
  );

  // event counters
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stale_count_q <= '0;
      crc_count_q   <= '0;
    end else begin
      if (counter_clear) begin
        stale_count_q <= CounterW'(evt_i.stale);
        crc_count_q   <= CounterW'(evt_i.crc);
      end else begin
        if (evt_i.stale && (stale_count_q != '1)) begin
          stale_count_q <= stale_count_q + 1'b1;
        end
        if (evt_i.crc && (crc_count_q != '1)) begin
          crc_count_q <= crc_count_q + 1'b1;
        end
      end
    end
  end

  // core windows
  for (genvar c = 0; c < NumCores; c++) begin : g_core
    cpn_reg_core u_core (
        .clk_i            (clk_i),
        .rst_ni           (rst_ni),
        .sel_i            (dec_q.sel),
        .index_i          (dec_q.index),
        .write_i          (perform && core_hit[c]),
        .wdata_i          (dec_q.wdata),
        .refused_i        (dec_q.valid && core_refused && core_hit[c]),
        .rdata_o          (core_rdata[c]),
        .locked_o         (core_locked_each[c]),
        .error_o          (core_error[c]),
        .lbist_done_o     (core_lbist_done[c]),
        .lbist_refused_o  (core_lbist_refused[c]),
        .stray_ack_o      (core_stray_ack[c]),
        .capture_refused_o(core_capture_refused[c]),
        .settle_o         (settle_o[c]),
        .fail_i           (core_fail_i[c]),
        .fail_clear_o     (fail_clear_o[c]),
        .err_i            (core_err_i[c]),
        .evt_i            (core_evt_i[c]),
        .phase_i          (tile_phase_i[c]),
        .grant_i          (grant_i[c]),
        .lbist_start_o    (lbist_start_o[c]),
        .lbist_seed_o     (lbist_seed_o[c]),
        .lbist_patterns_o (lbist_patterns_o[c]),
        .lbist_expected_o (lbist_expected_o[c]),
        .lbist_mask_o     (lbist_mask_o[c]),
        .owner_i          (owner_i[c]),
        .lbist_refused_i  (lbist_refused_i[c]),
        .lbist_busy_i     (lbist_busy_i[c]),
        .lbist_done_i     (lbist_done_i[c]),
        .lbist_pass_i     (lbist_pass_i[c]),
        .lbist_signature_i(lbist_signature_i[c]),
        .diag_i           (diag_i[c]),
        .diag_entries_i   (diag_entries_i[c]),
        .diag_fail_count_i(diag_fail_count_i[c]),
        .diag_clear_o     (diag_clear_o[c])
    );
  end

  // summaries and interrupt
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      summary_q <= 1'b0;
      lbist_done_summary_q <= 1'b0;
      lbist_refused_summary_q <= 1'b0;
      stray_summary_q <= 1'b0;
      capture_refused_summary_q <= 1'b0;
      irq_q <= 1'b0;
    end else begin
      summary_q <= |core_error;
      lbist_done_summary_q <= |core_lbist_done;
      lbist_refused_summary_q <= |core_lbist_refused;
      stray_summary_q <= |core_stray_ack;
      capture_refused_summary_q <= |core_capture_refused;
      irq_q <= |(err_word & irq_en_q);
    end
  end

  assign width_o = width_q;
  assign irq_o   = irq_q;

  `CPN_ASSERT(RegsOneAnswer, !(apb_rsp_valid_q && tap_rsp_valid_q), clk_i, rst_ni)
  `CPN_ASSERT(RegsWidthLegal, width_q != WidthRsvd, clk_i, rst_ni)
  `CPN_ASSERT(RegsErrNotPerformed, dec_q.valid && access_err |-> !perform, clk_i, rst_ni)
  `CPN_ASSERT(RegsCoreInRange,
              dec_q.valid && core_window(dec_q.sel) |-> 32'(dec_q.core) < NumCores, clk_i, rst_ni)
  `CPN_ASSERT(RegsCoreHitOne, $onehot0(core_hit), clk_i, rst_ni)
  `CPN_ASSERT(RegsLockedRefused, dec_q.valid && dec_q.write && core_guarded(dec_q.sel
                                 ) && core_locked |-> access_err, clk_i, rst_ni)
  `CPN_ASSERT(RegsStageRefused, dec_q.valid && stage_refused |-> access_err && !perform, clk_i,
              rst_ni)
  `CPN_ASSERT(RegsTimeoutRefused, dec_q.valid && timeout_refused |-> access_err && !perform, clk_i,
              rst_ni)
  `CPN_ASSERT(RegsTimeoutCountLegal, count_q[0] >= TimeoutCountW'(MinTimeout) &&
              count_q[1] >= TimeoutCountW'(MinTimeout) &&
              count_q[2] >= TimeoutCountW'(MinTimeout) &&
              count_q[3] >= TimeoutCountW'(MinTimeout), clk_i, rst_ni)
  `CPN_ASSERT(RegsTimeoutStage, $past(rst_ni) |-> timeouts_o.drain ==
              TimeoutW'($past(count_q[0])) << $past(scale_q), clk_i, rst_ni)
  `CPN_ASSERT_KNOWN(RegsIrqKnown, irq_o, clk_i, rst_ni)

endmodule

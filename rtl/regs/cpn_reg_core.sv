`include "cpn_assert.svh"

module cpn_reg_core
  import cpn_pkg::*;
  import cpn_reg_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // access
    input  reg_sel_e               sel_i,
    input  logic     [NodeIdW-1:0] index_i,
    input  logic                   write_i,
    input  logic     [  WordW-1:0] wdata_i,
    input  logic                   refused_i,
    output logic     [  WordW-1:0] rdata_o,
    output logic                   locked_o,

    // summaries for ERR
    output logic error_o,
    output logic lbist_done_o,
    output logic lbist_refused_o,
    output logic stray_ack_o,
    output logic capture_refused_o,

    // stream test
    output logic      [SettleW-1:0] settle_o,
    input  logic                    fail_i,
    output logic                    fail_clear_o,
    input  core_err_t               err_i,
    input  tile_evt_t               evt_i,
    input  tile_phase_e             phase_i,
    input  logic                    grant_i,

    // lbist
    output logic                     lbist_start_o,
    output logic   [      RingW-1:0] lbist_seed_o,
    output logic   [LbistCountW-1:0] lbist_patterns_o,
    output logic   [      MisrW-1:0] lbist_expected_o,
    output logic   [  NumChains-1:0] lbist_mask_o,
    input  owner_e                   owner_i,
    input  logic                     lbist_refused_i,
    input  logic                     lbist_busy_i,
    input  logic                     lbist_done_i,
    input  logic                     lbist_pass_i,
    input  logic   [      MisrW-1:0] lbist_signature_i,

    // diagnosis
    input  diag_entry_t [ DiagEntries-1:0] diag_i,
    input  logic        [DiagEntriesW-1:0] diag_entries_i,
    input  logic        [  DiagCountW-1:0] diag_fail_count_i,
    output logic                           diag_clear_o
);

  localparam int unsigned SeedHiW = RingW - WordW;
  localparam int unsigned MaskIndexW = $clog2(LbistMaskWords);
  localparam int unsigned EntryIndexW = $clog2(DiagEntries);

  // the entry and mask index use the low bits of the decoded index only
  /* verilator lint_off UNUSEDSIGNAL */
  logic        [    NodeIdW-1:0] index;
  /* verilator lint_on UNUSEDSIGNAL */
  logic        [ MaskIndexW-1:0] mask_index;
  logic        [EntryIndexW-1:0] entry_index;
  diag_entry_t                   entry;

  assign index = index_i;
  assign mask_index = index[MaskIndexW-1:0];
  assign entry_index = index[EntryIndexW-1:0];
  assign entry = diag_i[entry_index];

  // registers
  logic      [       SettleW-1:0]            settle_q;
  core_err_t                                 err_q;
  logic                                      fail_clear_q;
  logic                                      lbist_refused_q;
  logic                                      lbist_done_q;
  logic                                      write_refused_q;
  tile_evt_t                                 evt_q;
  logic                                      lbist_start_q;
  logic                                      diag_clear_q;
  logic      [   LbistCountW-1:0]            patterns_q;
  logic      [         RingW-1:0]            seed_q;
  logic      [         MisrW-1:0]            expected_q;
  logic      [LbistMaskWords-1:0][WordW-1:0] mask_q;

  logic                                      status_write;
  logic      [         WordW-1:0]            clear_bits;

  assign status_write = write_i && (sel_i == SelCoreStatus);
  assign clear_bits   = status_write ? wdata_i : '0;

  // settle and the one-cycle pulses
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      settle_q <= SettleW'(DefaultSettle);
      fail_clear_q <= 1'b0;
      lbist_start_q <= 1'b0;
      diag_clear_q <= 1'b0;
    end else begin
      fail_clear_q  <= status_write && wdata_i[StatusFailBit];
      lbist_start_q <= write_i && (sel_i == SelLbistCtrl) && wdata_i[LbistStartBit];
      diag_clear_q  <= write_i && (sel_i == SelDiagCtrl) && wdata_i[DiagClearBit];
      if (write_i && (sel_i == SelCoreSettle)) begin
        settle_q <= wdata_i[SettleW-1:0];
      end
    end
  end

  // sticky status, an event wins over a clearing write
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      err_q <= '0;
      lbist_refused_q <= 1'b0;
      lbist_done_q <= 1'b0;
      write_refused_q <= 1'b0;
      evt_q <= '0;
    end else begin
      err_q <= (err_q & ~clear_bits[StatusErrLsb+:CoreErrW]) | err_i;
      lbist_refused_q <= (lbist_refused_q & ~clear_bits[StatusLbistRefusedBit]) | lbist_refused_i;
      lbist_done_q <= (lbist_done_q & ~clear_bits[StatusLbistDoneBit]) | lbist_done_i;
      write_refused_q <= (write_refused_q & ~clear_bits[StatusWriteRefusedBit]) | refused_i;
      evt_q.stray_ack <= (evt_q.stray_ack & ~clear_bits[StatusStrayAckBit]) | evt_i.stray_ack;
      evt_q.capture_refused <= (evt_q.capture_refused & ~clear_bits[StatusCaptureRefusedBit]) |
          evt_i.capture_refused;
    end
  end

  // run inputs, written only while the core is idle
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      patterns_q <= '0;
      seed_q <= '0;
      expected_q <= '0;
      mask_q <= '1;
    end else if (write_i) begin
      unique case (sel_i)
        SelLbistPatterns:   patterns_q <= wdata_i[LbistCountW-1:0];
        SelLbistSeedLo:     seed_q[WordW-1:0] <= wdata_i;
        SelLbistSeedHi:     seed_q[RingW-1:WordW] <= wdata_i[SeedHiW-1:0];
        SelLbistExpectedLo: expected_q[WordW-1:0] <= wdata_i;
        SelLbistExpectedHi: expected_q[MisrW-1:WordW] <= wdata_i;
        SelLbistMask:       mask_q[mask_index] <= wdata_i;
        default:            ;
      endcase
    end
  end

  assign locked_o = (owner_i != OwnerIdle) || lbist_start_q;

  // read
  always_comb begin
    rdata_o = '0;
    unique case (sel_i)
      SelCoreStatus: begin
        rdata_o[StatusFailBit] = fail_i;
        rdata_o[StatusErrLsb+:CoreErrW] = err_q;
        rdata_o[StatusLbistRefusedBit] = lbist_refused_q;
        rdata_o[StatusLbistDoneBit] = lbist_done_q;
        rdata_o[StatusLbistPassBit] = lbist_pass_i;
        rdata_o[StatusLbistBusyBit] = lbist_busy_i;
        rdata_o[StatusGrantBit] = grant_i;
        rdata_o[StatusOwnerLsb+:$bits(owner_e)] = owner_i;
        rdata_o[StatusWriteRefusedBit] = write_refused_q;
        rdata_o[StatusStrayAckBit] = evt_q.stray_ack;
        rdata_o[StatusCaptureRefusedBit] = evt_q.capture_refused;
        rdata_o[StatusPhaseLsb+:$bits(tile_phase_e)] = phase_i;
      end
      SelCoreSettle:       rdata_o[SettleW-1:0] = settle_q;
      SelLbistPatterns:    rdata_o[LbistCountW-1:0] = patterns_q;
      SelLbistSeedLo:      rdata_o = seed_q[WordW-1:0];
      SelLbistSeedHi:      rdata_o[SeedHiW-1:0] = seed_q[RingW-1:WordW];
      SelLbistExpectedLo:  rdata_o = expected_q[WordW-1:0];
      SelLbistExpectedHi:  rdata_o = expected_q[MisrW-1:WordW];
      SelLbistSignatureLo: rdata_o = lbist_signature_i[WordW-1:0];
      SelLbistSignatureHi: rdata_o = lbist_signature_i[MisrW-1:WordW];
      SelDiagCount: begin
        rdata_o[DiagCountW-1:0] = diag_fail_count_i;
        rdata_o[DiagCountEntriesLsb+:DiagEntriesW] = diag_entries_i;
      end
      SelDiagEntryA: begin
        rdata_o[PatternCountW-1:0] = entry.pattern;
        rdata_o[DiagEntryShiftLsb+:ShiftIndexW] = entry.shift;
      end
      SelDiagEntryB: begin
        rdata_o[CompactW-1:0] = entry.compacted;
        rdata_o[DiagEntryMismatchLsb+:CompactW] = entry.mismatch;
      end
      SelLbistMask:        rdata_o = mask_q[mask_index];
      default:             rdata_o = '0;
    endcase
  end

  assign error_o = (|err_q) || lbist_refused_q;
  assign lbist_done_o = lbist_done_q;
  assign lbist_refused_o = lbist_refused_q;
  assign stray_ack_o = evt_q.stray_ack;
  assign capture_refused_o = evt_q.capture_refused;

  assign settle_o = settle_q;
  assign fail_clear_o = fail_clear_q;
  assign lbist_start_o = lbist_start_q;
  assign lbist_seed_o = seed_q;
  assign lbist_patterns_o = patterns_q;
  assign lbist_expected_o = expected_q;
  assign lbist_mask_o = mask_q;
  assign diag_clear_o = diag_clear_q;

  // a run keeps its inputs from the start pulse to done
  `CPN_ASSERT(RegCoreRunInputsHeld, locked_o |=> $stable({seed_q, patterns_q, expected_q, mask_q}),
              clk_i, rst_ni)
  `CPN_ASSERT(RegCoreGuardedWrite, write_i && core_guarded(sel_i) |-> !locked_o, clk_i, rst_ni)
  `CPN_ASSERT(RegCoreRefusedOnlyGuarded, refused_i |-> core_guarded(sel_i) && locked_o, clk_i,
              rst_ni)
  `CPN_ASSERT(RegCoreNotBoth, !(write_i && refused_i), clk_i, rst_ni)
  `CPN_ASSERT(RegCoreEntryIndex,
              sel_i inside {SelDiagEntryA, SelDiagEntryB} |-> 32'(index_i) < DiagEntries, clk_i,
              rst_ni)
  `CPN_ASSERT(RegCoreMaskIndex, sel_i == SelLbistMask |-> 32'(index_i) < LbistMaskWords, clk_i,
              rst_ni)

endmodule

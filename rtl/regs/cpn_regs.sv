`include "cpn_assert.svh"

module cpn_regs
  import cpn_pkg::*;
  import cpn_reg_pkg::*;
#(
    parameter int unsigned NumCores = 16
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
    input  core_err_t [NumCores-1:0]              core_err_i,
    input  logic      [NumCores-1:0]              grant_i,

    output logic irq_o
);

  localparam logic [CoreIndexW-1:0] FirstCoreWindow = CoreWindowBase[RegAddrW-1:CoreWindowShift];

  typedef struct packed {
    logic                  valid;
    reg_port_e             port;
    logic                  write;
    reg_sel_e              sel;
    logic [CoreIndexW-1:0] core;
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

  assign window = arb_req.addr[RegAddrW-1:CoreWindowShift];
  assign core_index = window - FirstCoreWindow;

  always_comb begin
    dec_d.valid = arb_valid;
    dec_d.port  = arb_port;
    dec_d.write = arb_req.write;
    dec_d.wdata = arb_req.wdata;
    dec_d.core  = core_index;
    dec_d.sel   = SelNone;
    if (window < FirstCoreWindow) begin
      unique case (arb_req.addr)
        OffsetId:       dec_d.sel = SelId;
        OffsetCtrl:     dec_d.sel = SelCtrl;
        OffsetWidth:    dec_d.sel = SelWidth;
        OffsetErr:      dec_d.sel = SelErr;
        OffsetIrqEn:    dec_d.sel = SelIrqEn;
        OffsetStaleCnt: dec_d.sel = SelStaleCnt;
        OffsetCrcCnt:   dec_d.sel = SelCrcCnt;
        OffsetEpoch:    dec_d.sel = SelEpoch;
        default:        dec_d.sel = SelNone;
      endcase
    end else if (32'(core_index) < NumCores) begin
      unique case (arb_req.addr[CoreWindowShift-1:0])
        OffsetCoreStatus: dec_d.sel = SelCoreStatus;
        OffsetCoreSettle: dec_d.sel = SelCoreSettle;
        default:          dec_d.sel = SelNone;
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
  width_e                                 width_q;
  logic      [ErrEventW-1:0]              err_q;
  logic                                   summary_q;
  logic      [     ErrW-1:0]              irq_en_q;
  logic      [ CounterW-1:0]              stale_count_q;
  logic      [ CounterW-1:0]              crc_count_q;
  logic      [ NumCores-1:0][SettleW-1:0] settle_q;
  core_err_t [ NumCores-1:0]              core_err_q;
  logic      [ NumCores-1:0]              fail_clear_q;
  logic                                   irq_q;

  // read, check and write
  logic                                   refused;
  logic                                   access_err;
  logic                                   perform;
  logic      [    WordW-1:0]              rdata;
  logic      [    WordW-1:0]              core_word;
  logic      [ErrEventW-1:0]              evt_bits;
  logic                                   counter_clear;
  logic      [     ErrW-1:0]              err_word;

  assign refused = dec_q.write && (dec_q.sel == SelWidth) && (dec_q.wdata[$bits(
      width_e
  )-1:0] == WidthRsvd);
  assign access_err = (dec_q.sel == SelNone) | refused;
  assign perform = dec_q.valid & dec_q.write & ~access_err;
  assign evt_bits = evt_i;
  assign err_word = {summary_q, err_q};
  assign counter_clear = perform & (dec_q.sel == SelCtrl) & dec_q.wdata[CtrlCounterClearBit];

  always_comb begin
    core_word = '0;
    for (int unsigned c = 0; c < NumCores; c++) begin
      if (dec_q.core == CoreIndexW'(c)) begin
        if (dec_q.sel == SelCoreSettle) begin
          core_word[SettleW-1:0] = settle_q[c];
        end else begin
          core_word[StatusFailBit] = core_fail_i[c];
          core_word[StatusErrLsb+:CoreErrW] = core_err_q[c];
          core_word[StatusGrantBit] = grant_i[c];
        end
      end
    end
  end

  always_comb begin
    rdata = '0;
    unique case (dec_q.sel)
      SelId:                        rdata = {IdCode, IdVersion, 8'(NumCores)};
      SelWidth:                     rdata[$bits(width_e)-1:0] = width_q;
      SelErr:                       rdata[ErrW-1:0] = err_word;
      SelIrqEn:                     rdata[ErrW-1:0] = irq_en_q;
      SelStaleCnt:                  rdata[CounterW-1:0] = stale_count_q;
      SelCrcCnt:                    rdata[CounterW-1:0] = crc_count_q;
      SelEpoch: begin
        rdata[EpochW-1:0] = active_i.epoch;
        rdata[4] = active_i.valid;
        rdata[8+:EpochW] = pending_i.epoch;
        rdata[12] = pending_i.valid;
      end
      SelCoreStatus, SelCoreSettle: rdata = core_word;
      default:                      rdata = '0;
    endcase
  end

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
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      err_q <= '0;
    end else begin
      if (perform && (dec_q.sel == SelErr)) begin
        err_q <= (err_q & ~dec_q.wdata[ErrEventW-1:0]) | evt_bits;
      end else begin
        err_q <= err_q | evt_bits;
      end
    end
  end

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

  // per-core registers
  for (genvar c = 0; c < NumCores; c++) begin : g_core
    logic hit;

    assign hit = perform && (dec_q.core == CoreIndexW'(c));

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        settle_q[c] <= SettleW'(DefaultSettle);
        core_err_q[c] <= '0;
        fail_clear_q[c] <= 1'b0;
      end else begin
        fail_clear_q[c] <= hit && (dec_q.sel == SelCoreStatus) && dec_q.wdata[StatusFailBit];
        if (hit && (dec_q.sel == SelCoreSettle)) begin
          settle_q[c] <= dec_q.wdata[SettleW-1:0];
        end
        if (hit && (dec_q.sel == SelCoreStatus)) begin
          core_err_q[c] <= (core_err_q[c] & ~dec_q.wdata[StatusErrLsb+:CoreErrW]) | core_err_i[c];
        end else begin
          core_err_q[c] <= core_err_q[c] | core_err_i[c];
        end
      end
    end
  end

  // summary and interrupt
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      summary_q <= 1'b0;
      irq_q <= 1'b0;
    end else begin
      summary_q <= |core_err_q;
      irq_q <= |(err_word & irq_en_q);
    end
  end

  assign width_o = width_q;
  assign settle_o = settle_q;
  assign fail_clear_o = fail_clear_q;
  assign irq_o = irq_q;

  `CPN_ASSERT(RegsOneAnswer, !(apb_rsp_valid_q && tap_rsp_valid_q), clk_i, rst_ni)
  `CPN_ASSERT(RegsWidthLegal, width_q != WidthRsvd, clk_i, rst_ni)
  `CPN_ASSERT(RegsErrNotPerformed, dec_q.valid && access_err |-> !perform, clk_i, rst_ni)
  `CPN_ASSERT(
      RegsCoreInRange,
      dec_q.valid && (dec_q.sel == SelCoreStatus || dec_q.sel == SelCoreSettle) |-> 32'(dec_q.core) < NumCores,
      clk_i, rst_ni)
  `CPN_ASSERT_KNOWN(RegsIrqKnown, irq_o, clk_i, rst_ni)

endmodule

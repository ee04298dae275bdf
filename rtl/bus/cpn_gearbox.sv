`include "cpn_assert.svh"

module cpn_gearbox
  import cpn_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input width_e             width_i,
    input logic   [WordW-1:0] lanes_i,
    input logic               take_i,
    input logic               synced_i,
    input logic               boundary_i,

    output logic   [WordW-1:0] word_o,
    output logic               word_done_o,
    output width_e             width_o
);

  localparam int unsigned ByteW = 8;
  localparam int unsigned PhaseW = 3;
  localparam logic [PhaseW-1:0] WordBytes = PhaseW'(WordW / ByteW);
  localparam int unsigned HistoryW = WordW - ByteW;

  width_e                width_q;
  logic   [HistoryW-1:0] window_q;
  logic   [  PhaseW-1:0] phase_q;

  logic   [   WordW-1:0] window_d;
  logic   [  PhaseW-1:0] step;
  logic   [  PhaseW-1:0] phase_sum;
  logic   [  PhaseW-1:0] phase_d;
  logic                  sync_match;

  // shift in one transfer
  always_comb begin
    unique case (width_q)
      Width8: begin
        window_d = {lanes_i[ByteW-1:0], window_q};
        step = PhaseW'(1);
      end
      Width16: begin
        window_d = {lanes_i[2*ByteW-1:0], window_q[HistoryW-1:ByteW]};
        step = PhaseW'(2);
      end
      default: begin
        window_d = lanes_i;
        step = WordBytes;
      end
    endcase
  end

  assign phase_sum  = phase_q + step;
  // While unsynchronized the window is compared after every transfer, not
  // only at word boundaries, so a source that resumes in mid-word is found.
  assign sync_match = (window_d == SyncWord);

  // word boundary
  always_comb begin
    word_done_o = 1'b0;
    phase_d = phase_q;
    if (take_i) begin
      if (synced_i) begin
        word_done_o = (phase_sum == WordBytes);
        phase_d = word_done_o ? '0 : phase_sum;
      end else begin
        word_done_o = sync_match;
        phase_d = '0;
      end
    end
  end

  assign word_o  = window_d;
  assign width_o = width_q;

  // The width register follows width_i only where no partial word is held
  // and the framer expects a header or is searching, so every transfer of one
  // packet is taken at one width.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      width_q  <= Width32;
      window_q <= '0;
      phase_q  <= '0;
    end else begin
      if (take_i) begin
        window_q <= window_d[WordW-1:ByteW];
      end
      phase_q <= phase_d;
      if (phase_d == '0 && boundary_i && width_i != WidthRsvd) begin
        width_q <= width_i;
      end
    end
  end

  `CPN_ASSERT(GearboxPhaseRange, phase_q < WordBytes, clk_i, rst_ni)
  `CPN_ASSERT(GearboxPhaseAligned,
              (width_q == Width32 -> phase_q == '0) && (width_q == Width16 -> !phase_q[0]), clk_i,
              rst_ni)
  `CPN_ASSERT(GearboxSearchAligned, !synced_i |-> phase_q == '0, clk_i, rst_ni)
  `CPN_ASSERT(GearboxWidthLegal, width_q != WidthRsvd, clk_i, rst_ni)
  `CPN_ASSERT(GearboxWidthAtBoundary, $changed(width_q) |-> $past(phase_d == '0 && boundary_i),
              clk_i, rst_ni)

endmodule

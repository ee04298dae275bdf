`include "cpn_assert.svh"

module cpn_diag
  import cpn_pkg::*;
#(
    localparam int unsigned EntryCountW = $clog2(DiagEntries + 1)
) (
    input logic clk_i,
    input logic rst_ni,

    // compactor results, one per word in word order
    input logic                   result_valid_i,
    input logic                   result_first_i,
    input logic                   result_sample_i,
    input logic [ShiftIndexW-1:0] result_index_i,
    input logic                   result_fail_i,
    input logic [   CompactW-1:0] compacted_i,
    input logic [   CompactW-1:0] mismatch_i,

    input logic clear_i,

    output diag_entry_t [DiagEntries-1:0] entries_o,
    output logic        [EntryCountW-1:0] entry_count_o,
    output logic        [ DiagCountW-1:0] fail_count_o
);

  localparam int unsigned EntryIndexW = $clog2(DiagEntries);

  // pattern number of the word at the result stage
  logic [PatternCountW-1:0] pattern_q;
  logic [PatternCountW-1:0] pattern;
  logic                     pattern_end;

  assign pattern = result_first_i ? '0 : pattern_q;
  assign pattern_end = result_sample_i && (result_index_i == ShiftIndexW'(ShiftWords - 1));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pattern_q <= '0;
    end else if (result_valid_i) begin
      pattern_q <= pattern_end ? pattern + 1'b1 : pattern;
    end
  end

  // first-fail log
  diag_entry_t [DiagEntries-1:0] entries_q;
  logic        [EntryCountW-1:0] entry_count_q;
  logic        [EntryCountW-1:0] entry_count;
  logic        [ DiagCountW-1:0] fail_count_q;
  logic        [ DiagCountW-1:0] fail_count;
  logic                          record;
  diag_entry_t                   entry_new;

  // A clear and a failing cycle together leave the failing cycle as the
  // first entry, so no failure is lost to a clear.
  assign entry_count = clear_i ? '0 : entry_count_q;
  assign fail_count = clear_i ? '0 : fail_count_q;
  assign record = result_fail_i && (entry_count < EntryCountW'(DiagEntries));

  assign entry_new = '{
          pattern: pattern,
          shift: result_index_i,
          compacted: compacted_i,
          mismatch: mismatch_i
      };

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      entries_q <= '0;
      entry_count_q <= '0;
      fail_count_q <= '0;
    end else begin
      for (int unsigned i = 0; i < DiagEntries; i++) begin
        if (record && (entry_count[EntryIndexW-1:0] == EntryIndexW'(i))) begin
          entries_q[i] <= entry_new;
        end else if (clear_i) begin
          entries_q[i] <= '0;
        end
      end
      entry_count_q <= entry_count + EntryCountW'(record);
      if (result_fail_i && (fail_count != '1)) begin
        fail_count_q <= fail_count + 1'b1;
      end else begin
        fail_count_q <= fail_count;
      end
    end
  end

  assign entries_o = entries_q;
  assign entry_count_o = entry_count_q;
  assign fail_count_o = fail_count_q;

  `CPN_ASSERT(DiagFailIsSample, result_fail_i |-> result_valid_i && result_sample_i, clk_i, rst_ni)
  `CPN_ASSERT(DiagCountBound, entry_count_q <= EntryCountW'(DiagEntries), clk_i, rst_ni)
  `CPN_ASSERT(DiagCountStep, !clear_i |=> entry_count_q - $past(entry_count_q) <= EntryCountW'(1),
              clk_i, rst_ni)
  `CPN_ASSERT(DiagEntriesWithinCount, DiagCountW'(entry_count_q) <= fail_count_q, clk_i, rst_ni)

  // Entries fill in order and a filled entry holds until a clear.
  for (genvar i = 0; i < DiagEntries; i++) begin : g_order
    `CPN_ASSERT(DiagEntryHeld,
                !clear_i && entry_count_q > EntryCountW'(i) |=> $stable(entries_q[i]), clk_i,
                rst_ni)
    `CPN_ASSERT(
        DiagEntryInOrder,
        !$stable(entries_q[i]) && !$past(clear_i) |-> $past(entry_count_q) == EntryCountW'(i),
        clk_i, rst_ni)
    `CPN_ASSERT(DiagEntryEmpty, entry_count_q <= EntryCountW'(i) |-> entries_q[i] == '0, clk_i,
                rst_ni)
  end

  initial begin
    assert (2 ** EntryIndexW == DiagEntries)
    else $fatal(1, "diagnosis entry count must be a power of two");
  end

endmodule

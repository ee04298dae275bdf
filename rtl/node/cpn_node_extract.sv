`include "cpn_assert.svh"

module cpn_node_extract
  import cpn_pkg::*;
  import cpn_node_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input  beat_t           beat_i,
    input  logic            valid_i,
    output logic            ready_o,
    input  logic            process_i,
    input  field_span_t     span_i,
    input  segment_switch_t switch_i,

    output queue_entry_t entry_o,
    output logic         entry_valid_o,
    input  logic         entry_ready_i,

    output core_word_t word_o,
    output logic       word_valid_o,
    input  logic       word_ready_i,
    input  logic       word_credit_i,

    output logic                       busy_o,
    output logic [AssemblerCountW-1:0] bits_o
);

  logic take;

  assign take = valid_i && ready_o;

  // A0: word position within the frame
  logic [FrameLenW-1:0] word_index_q;
  logic                 is_payload;
  logic                 at_first;
  logic                 at_last;
  logic                 in_span;

  assign is_payload = beat_i.tag.kind == BeatPayload;
  assign at_first = word_index_q == span_i.first_word;
  assign at_last = word_index_q == span_i.last_word;
  assign in_span = (word_index_q >= span_i.first_word) && (word_index_q <= span_i.last_word);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      word_index_q <= '0;
    end else if (take) begin
      word_index_q <= is_payload ? word_index_q + 1'b1 : '0;
    end
  end

  // A1 register
  logic                           a1_valid_q;
  beat_t                          a1_beat_q;
  logic                           a1_field_q;
  logic            [WordBitW-1:0] a1_lo_q;
  logic            [WordBitW-1:0] a1_hi_q;
  segment_switch_t                a1_switch_q;
  logic                           a1_advance;
  logic                           a2_ready;

  assign a1_advance = a1_valid_q && a2_ready;
  assign ready_o = !a1_valid_q || a2_ready;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      a1_valid_q <= 1'b0;
    end else if (ready_o) begin
      a1_valid_q <= valid_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      a1_beat_q <= '0;
      a1_field_q <= 1'b0;
      a1_lo_q <= '0;
      a1_hi_q <= '0;
      a1_switch_q <= '0;
    end else if (take) begin
      a1_beat_q <= beat_i;
      a1_field_q <= process_i && is_payload && in_span;
      a1_lo_q <= at_first ? span_i.first_bit : '0;
      a1_hi_q <= at_last ? span_i.last_bit : '1;
      a1_switch_q <= switch_i;
    end
  end

  // A1: field mask and extract barrel
  logic [    WordW-1:0] a1_upto_mask;
  logic [    WordW-1:0] a1_bits;
  logic [BitCountW-1:0] a1_count;

  always_comb begin
    for (int unsigned i = 0; i < WordW; i++) begin
      a1_upto_mask[i] = WordBitW'(i) <= a1_hi_q;
    end
  end

  assign a1_bits  = a1_field_q ? (a1_beat_q.data & a1_upto_mask) >> a1_lo_q : '0;
  assign a1_count = a1_field_q ? BitCountW'(a1_hi_q) - BitCountW'(a1_lo_q) + 1'b1 : '0;

  // A2 register
  logic                                  a2_valid_q;
  beat_t                                 a2_beat_q;
  logic            [       WordBitW-1:0] a2_lo_q;
  logic            [       WordBitW-1:0] a2_hi_q;
  logic            [      BitCountW-1:0] a2_count_q;
  logic            [          WordW-1:0] a2_bits_q;
  segment_switch_t                       a2_switch_q;
  logic                                  a2_field;
  logic                                  a2_go;
  logic                                  a2_advance;

  // shift-word assembler state, declared here for the A2 conditions
  logic            [     AssemblerW-1:0] store_q;
  logic            [AssemblerCountW-1:0] count_q;
  logic                                  room_q;
  logic                                  boundary_q;

  assign a2_field = a2_count_q != '0;
  assign a2_go = (!a2_field || room_q) && (!a2_switch_q.valid || !boundary_q);
  assign a2_advance = a2_valid_q && a2_go && entry_ready_i;
  assign a2_ready = !a2_valid_q || a2_advance;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      a2_valid_q <= 1'b0;
    end else if (a2_ready) begin
      a2_valid_q <= a1_valid_q;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      a2_beat_q <= '0;
      a2_lo_q <= '0;
      a2_hi_q <= '0;
      a2_count_q <= '0;
      a2_bits_q <= '0;
      a2_switch_q <= '0;
    end else if (a1_advance) begin
      a2_beat_q <= a1_beat_q;
      a2_lo_q <= a1_lo_q;
      a2_hi_q <= a1_hi_q;
      a2_count_q <= a1_count;
      a2_bits_q <= a1_bits;
      a2_switch_q <= a1_switch_q;
    end
  end

  // A2: queue push
  always_comb begin
    entry_o.beat = a2_beat_q;
    entry_o.lo = a2_lo_q;
    entry_o.hi = a2_hi_q;
    entry_o.count = a2_count_q;
  end

  assign entry_valid_o = a2_valid_q && a2_go;

  // shift-word assembler
  // the store register drives word_o directly, so a shift word is offered in
  // the cycle after its last bit arrives. a switch waits until the words of the
  // old layout have left with the old attributes.
  mode_e                       current_mode_q;
  logic                        current_reload_q;
  logic                        restart_q;
  logic  [AssemblerCountW-1:0] old_left_q;
  mode_e                       next_mode_q;
  logic                        next_reload_q;
  logic                        next_restart_q;
  logic                        marker_q;

  logic                        current_compare;
  logic  [AssemblerCountW-1:0] current_width;
  logic                        old_done;
  logic                        have_word;
  logic                        pop;
  logic                        switch_now;
  logic                        append;
  logic                        open_boundary;
  logic  [     AssemblerW-1:0] merged;
  logic  [     AssemblerW-1:0] store_d;
  logic  [AssemblerCountW-1:0] count_d;
  logic                        old_done_q;
  logic                        have_word_q;
  logic                        boundary_d;
  logic  [AssemblerCountW-1:0] old_left_d;
  mode_e                       mode_d;
  logic  [AssemblerCountW-1:0] width_d;

  assign current_compare = current_mode_q == ModeCompare;
  assign current_width = current_compare ? AssemblerCountW'(CompareWordBits) : AssemblerCountW'(StreamWordBits);
  assign old_done = old_done_q;
  assign have_word = have_word_q;

  assign word_valid_o = old_done ? marker_q : (have_word && word_credit_i);
  assign pop = !old_done && word_valid_o && word_ready_i;
  assign switch_now = old_done && (!marker_q || word_ready_i);

  always_comb begin
    word_o = '0;
    word_o.last = old_done;
    word_o.restart = !old_done && restart_q;
    word_o.mode = current_mode_q;
    word_o.mask_reload = current_reload_q;
    if (!old_done) begin
      word_o.data = current_compare ? store_q[ShiftWordW-1:0] : ShiftWordW'(store_q[StreamWordBits-1:0]);
    end
  end

  assign append = a2_advance && a2_field;
  assign open_boundary = a2_advance && a2_switch_q.valid;
  assign merged = append ? store_q | (AssemblerW'(a2_bits_q) << count_q) : store_q;

  always_comb begin
    store_d = merged;
    count_d = count_q;
    if (append) begin
      count_d = count_d + AssemblerCountW'(a2_count_q);
    end
    if (pop) begin
      store_d = current_compare ? merged >> CompareWordBits : merged >> StreamWordBits;
      count_d = count_d - current_width;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      store_q <= '0;
      count_q <= '0;
      room_q  <= 1'b0;
    end else begin
      store_q <= store_d;
      count_q <= count_d;
      room_q  <= count_d <= AssemblerCountW'(AssemblerW - WordW);
    end
  end

  // word offer flags
  // Both flags are registered from the next state, so the shift-word handshake
  // starts at a flop and not behind the count and boundary compares.
  always_comb begin
    boundary_d = boundary_q;
    old_left_d = old_left_q;
    mode_d = current_mode_q;
    if (pop && boundary_q) begin
      old_left_d = old_left_q - current_width;
    end
    if (open_boundary) begin
      boundary_d = 1'b1;
      old_left_d = count_d;
    end
    if (switch_now) begin
      boundary_d = 1'b0;
      mode_d = next_mode_q;
    end
  end

  assign width_d = (mode_d == ModeCompare) ? AssemblerCountW'(CompareWordBits) : AssemblerCountW'(StreamWordBits);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      old_done_q <= 1'b0;
      have_word_q <= 1'b0;
    end else begin
      old_done_q <= boundary_d && (old_left_d == '0);
      have_word_q <= (mode_d != ModeOff) && (count_d >= width_d);
    end
  end

  // attribute change at a layout switch
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      current_mode_q <= ModeOff;
      current_reload_q <= 1'b0;
      restart_q <= 1'b0;
      boundary_q <= 1'b0;
      old_left_q <= '0;
      next_mode_q <= ModeOff;
      next_reload_q <= 1'b0;
      next_restart_q <= 1'b0;
      marker_q <= 1'b0;
    end else begin
      if (pop) begin
        restart_q <= 1'b0;
        if (boundary_q) begin
          old_left_q <= old_left_q - current_width;
        end
      end
      if (open_boundary) begin
        boundary_q <= 1'b1;
        old_left_q <= count_d;
        next_mode_q <= a2_switch_q.mode;
        next_reload_q <= a2_switch_q.mask_reload;
        next_restart_q <= a2_switch_q.restart;
        marker_q <= a2_switch_q.marker;
      end
      if (switch_now) begin
        boundary_q <= 1'b0;
        current_mode_q <= next_mode_q;
        current_reload_q <= next_reload_q;
        restart_q <= next_restart_q;
        marker_q <= 1'b0;
      end
    end
  end

  assign busy_o = (a1_valid_q && (a1_field_q || a1_switch_q.valid))
      || (a2_valid_q && (a2_field || a2_switch_q.valid)) || boundary_q;
  assign bits_o = count_q;

  `CPN_ASSERT(ExtractOldDoneFlag, old_done_q == (boundary_q && (old_left_q == '0)), clk_i, rst_ni)
  `CPN_ASSERT(ExtractHaveWordFlag,
              have_word_q == ((current_mode_q != ModeOff) && (count_q >= current_width)), clk_i,
              rst_ni)
  `CPN_ASSERT(ExtractPushReady, a2_advance |-> entry_valid_o && entry_ready_i, clk_i, rst_ni)
  `CPN_ASSERT(ExtractEntryHold, entry_valid_o && !entry_ready_i |=> entry_valid_o && $stable
                                (entry_o), clk_i, rst_ni)
  `CPN_ASSERT(ExtractStoreBound, count_q <= AssemblerCountW'(AssemblerW), clk_i, rst_ni)
  `CPN_ASSERT(ExtractStoreRoom, append |-> count_q <= AssemblerCountW'(AssemblerW - WordW), clk_i,
              rst_ni)
  `CPN_ASSERT(ExtractOffEmpty, current_mode_q == ModeOff && !boundary_q |-> count_q == '0, clk_i,
              rst_ni)
  `CPN_ASSERT(ExtractOldWhole, boundary_q && old_left_q != '0 |-> old_left_q >= current_width,
              clk_i, rst_ni)
  `CPN_ASSERT(ExtractOldInBuffer, boundary_q |-> old_left_q <= count_q, clk_i, rst_ni)
  `CPN_ASSERT(ExtractMarkerEmpty, word_valid_o && word_o.last |-> count_q == '0, clk_i, rst_ni)
  `CPN_ASSERT(ExtractCountRange, a1_field_q |-> a1_lo_q <= a1_hi_q, clk_i, rst_ni)
  `CPN_ASSERT(ExtractSofFirst, take && is_payload && beat_i.tag.sof |-> word_index_q == '0, clk_i,
              rst_ni)

endmodule

// Stage A alone. One field bit is picked as its beat is taken, and it must
// leave in the shift word and at the bit that the field bits ahead of it give.
// A mode change is offered only between whole shift words of the old layout
// and when no other change is on its way.
module cpn_node_extract_formal
  import cpn_pkg::*;
  import cpn_node_pkg::*;
#(
  localparam int unsigned PendingW = 9
) (
  input logic                 clk_i,
  input logic                 rst_ni,

  input beat_t                beat_i,
  input logic                 valid_i,
  input logic                 process_i,
  input field_span_t          span_i,
  input segment_switch_t      switch_i,
  input logic                 entry_ready_i,
  input logic                 word_ready_i,
  input logic                 word_credit_i,

  input logic                 pick_i,
  input logic [WordBitW-1:0]  pick_bit_i,
  input logic                 chosen_value_i
);

  logic                       ready;
  queue_entry_t               entry;
  logic                       entry_valid;
  core_word_t                 word;
  logic                       word_valid;
  logic                       busy;
  logic [AssemblerCountW-1:0] bits;

  cpn_node_extract u_extract (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .beat_i       (beat_i),
    .valid_i      (valid_i),
    .ready_o      (ready),
    .process_i    (process_i),
    .span_i       (span_i),
    .switch_i     (switch_i),
    .entry_o      (entry),
    .entry_valid_o(entry_valid),
    .entry_ready_i(entry_ready_i),
    .word_o       (word),
    .word_valid_o (word_valid),
    .word_ready_i (word_ready_i),
    .word_credit_i(word_credit_i),
    .busy_o       (busy),
    .bits_o       (bits)
  );

  logic take;
  logic pop;

  assign take = valid_i && ready;
  assign pop = word_valid && word_ready_i && !word.last;

  // field bits of the beat offered, from the frame position and the span
  logic [FrameLenW-1:0] index_q;
  logic                 is_payload;
  logic                 word_in_field;
  logic [WordBitW-1:0]  lo;
  logic [WordBitW-1:0]  hi;
  logic [BitCountW-1:0] field_bits;
  logic                 pick_in_field;

  assign is_payload = beat_i.tag.kind == BeatPayload;
  assign word_in_field = process_i && is_payload && index_q >= span_i.first_word
      && index_q <= span_i.last_word;
  assign lo = (index_q == span_i.first_word) ? span_i.first_bit : '0;
  assign hi = (index_q == span_i.last_word) ? span_i.last_bit : '1;
  assign field_bits = word_in_field ? BitCountW'(hi) - BitCountW'(lo) + 1'b1 : '0;
  assign pick_in_field = word_in_field && pick_bit_i >= lo && pick_bit_i <= hi;

  // layout in force, field bits not yet sent, and the picked bit's place
  mode_e               mode_q;
  mode_e               old_mode_q;
  logic [PendingW-1:0] pending_q;
  logic [PendingW-1:0] old_pending_q;
  logic [PendingW-1:0] new_width;
  logic [PendingW-1:0] old_width;
  mode_e               word_mode;
  logic [PendingW-1:0] ahead_q;
  logic                tracking_q;
  logic [PendingW-1:0] width;
  logic [PendingW-1:0] popped;
  logic                pick;
  logic                picked_pop;

  // shift words of the old layout leave first, at the old width
  assign new_width = (mode_q == ModeCompare) ? PendingW'(CompareWordBits) : PendingW'(StreamWordBits);
  assign old_width = (old_mode_q == ModeCompare) ? PendingW'(CompareWordBits) : PendingW'(StreamWordBits);
  assign width = (old_pending_q != '0) ? old_width : new_width;
  assign word_mode = (old_pending_q != '0) ? old_mode_q : mode_q;
  assign popped = pop ? width : '0;
  assign pick = take && pick_i && pick_in_field && !tracking_q;
  assign picked_pop = pop && tracking_q && ahead_q < width;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      index_q <= '0;
      mode_q <= ModeOff;
      old_mode_q <= ModeOff;
      pending_q <= '0;
      old_pending_q <= '0;
      ahead_q <= '0;
      tracking_q <= 1'b0;
    end else begin
      if (take) begin
        index_q <= is_payload ? index_q + 1'b1 : '0;
      end
      if (take && switch_i.valid) begin
        mode_q <= switch_i.mode;
        old_mode_q <= mode_q;
        old_pending_q <= pending_q - popped;
      end else if (pop && old_pending_q != '0) begin
        old_pending_q <= old_pending_q - old_width;
      end
      pending_q <= pending_q + (take ? PendingW'(field_bits) : '0) - popped;
      if (pick) begin
        tracking_q <= 1'b1;
        ahead_q <= pending_q - popped + PendingW'(pick_bit_i - lo);
      end else if (pop && tracking_q) begin
        tracking_q <= ahead_q >= width;
        ahead_q <= ahead_q - width;
      end
    end
  end

  // previous cycle
  logic                 started_q;
  logic                 live_q;
  logic                 stall_q;
  beat_t                beat_q;
  logic                 process_q;
  field_span_t          span_q;
  segment_switch_t      switch_q;
  logic [WordBitW-1:0]  pick_bit_q;
  logic                 chosen_value_q;

  initial started_q = 1'b0;

  always @(posedge clk_i) begin
    started_q <= 1'b1;
    live_q <= rst_ni;
    stall_q <= valid_i & ~ready;
    beat_q <= beat_i;
    process_q <= process_i;
    span_q <= span_i;
    switch_q <= switch_i;
    pick_bit_q <= pick_bit_i;
    chosen_value_q <= chosen_value_i;
  end

  // induction helpers on the pipeline and the assembler
  logic [PendingW-1:0]   a1_bits;
  logic [PendingW-1:0]   a2_bits;
  logic [WordBitW-1:0]   a1_place;
  logic [WordBitW-1:0]   a2_place;
  logic                  a1_switch;
  logic                  a2_switch;
  logic [AssemblerW-1:0] above_count;
  logic                  at_a1;
  logic                  at_a2;
  logic                  at_store;
  logic                  pipeline_hold;
  logic                  layout_hold;
  logic                  helpers_hold;

  assign a1_bits = (u_extract.a1_valid_q && u_extract.a1_field_q) ? PendingW'(u_extract.a1_count) : '0;
  assign a2_bits = u_extract.a2_valid_q ? PendingW'(u_extract.a2_count_q) : '0;
  assign a1_place = pick_bit_i - u_extract.a1_lo_q;
  assign a2_place = pick_bit_i - u_extract.a2_lo_q;
  assign a1_switch = u_extract.a1_valid_q && u_extract.a1_switch_q.valid;
  assign a2_switch = u_extract.a2_valid_q && u_extract.a2_switch_q.valid;

  always_comb begin
    for (int unsigned i = 0; i < AssemblerW; i++) begin
      above_count[i] = AssemblerCountW'(i) >= u_extract.count_q;
    end
  end

  assign at_a1 = u_extract.a1_valid_q && u_extract.a1_field_q
      && u_extract.a1_beat_q.data[pick_bit_i] == chosen_value_i
      && pick_bit_i >= u_extract.a1_lo_q && pick_bit_i <= u_extract.a1_hi_q
      && ahead_q == PendingW'(u_extract.count_q) + a2_bits + PendingW'(a1_place);
  assign at_a2 = u_extract.a2_valid_q && BitCountW'(a2_place) < u_extract.a2_count_q
      && u_extract.a2_bits_q[a2_place] == chosen_value_i
      && ahead_q == PendingW'(u_extract.count_q) + PendingW'(a2_place);
  assign at_store = ahead_q < PendingW'(u_extract.count_q)
      && u_extract.store_q[ahead_q[AssemblerCountW-2:0]] == chosen_value_i;

  assign pipeline_hold = index_q == u_extract.word_index_q
      && pending_q == PendingW'(u_extract.count_q) + a2_bits + a1_bits
      && u_extract.count_q <= AssemblerCountW'(AssemblerW)
      && (u_extract.store_q & above_count) == '0
      && (!u_extract.a1_field_q || u_extract.a1_lo_q <= u_extract.a1_hi_q)
      && (!u_extract.a1_field_q || u_extract.a1_beat_q.tag.kind == BeatPayload)
      && (!u_extract.a2_valid_q || u_extract.a2_count_q <= BitCountW'(WordW))
      && (!u_extract.a2_valid_q || (u_extract.a2_bits_q >> u_extract.a2_count_q) == '0)
      && (!u_extract.room_q || u_extract.count_q <= AssemblerCountW'(AssemblerW - WordW))
      && (!live_q || u_extract.room_q == (u_extract.count_q <= AssemblerCountW'(AssemblerW - WordW)))
      && u_extract.have_word_q == (u_extract.current_mode_q != ModeOff
                                   && u_extract.count_q >= u_extract.current_width)
      && u_extract.old_done_q == (u_extract.boundary_q && u_extract.old_left_q == '0)
      && (!tracking_q || at_a1 || at_a2 || at_store);

  assign layout_hold = (32'(a1_switch) + 32'(a2_switch) + 32'(u_extract.boundary_q)) <= 1
      && (!a1_switch || (old_pending_q == PendingW'(u_extract.count_q) + a2_bits
                         && u_extract.a1_switch_q.mode == mode_q))
      && (!a2_switch || (old_pending_q == PendingW'(u_extract.count_q) && u_extract.a2_count_q == '0
                         && u_extract.a2_switch_q.mode == mode_q))
      && (!a1_switch || !u_extract.a1_field_q)
      && (!a1_switch || u_extract.a1_switch_q.marker == (mode_q == ModeOff))
      && (!a2_switch || u_extract.a2_switch_q.marker == (mode_q == ModeOff))
      && (!u_extract.boundary_q || u_extract.marker_q == (mode_q == ModeOff))
      && (!u_extract.marker_q || u_extract.boundary_q)
      && (!u_extract.boundary_q || (PendingW'(u_extract.old_left_q) == old_pending_q
                                    && u_extract.next_mode_q == mode_q))
      && (a1_switch || a2_switch || u_extract.boundary_q || old_pending_q == '0)
      && old_pending_q % old_width == '0
      && old_pending_q <= pending_q
      && (!(a1_switch || a2_switch || u_extract.boundary_q) || u_extract.current_mode_q == old_mode_q)
      && (a1_switch || a2_switch || u_extract.boundary_q || u_extract.current_mode_q == mode_q)
      && mode_q != ModeRsvd
      && (mode_q != ModeOff || pending_q == old_pending_q)
      && (old_mode_q != ModeOff || old_pending_q == '0);

  assign helpers_hold = pipeline_hold && layout_hold;

  logic checked;
  logic held;
  logic switch_allowed;

  assign checked = rst_ni & started_q;
  assign held = checked & live_q;
  assign switch_allowed = (pending_q - (pop ? width : '0)) % new_width == '0 && !a1_switch && !a2_switch
      && !u_extract.boundary_q;

`ifdef FORMAL
  // environment
  always_comb begin
    if (!started_q) begin
      assume (!rst_ni);
    end
    if (started_q) begin
      assume (pick_bit_i == pick_bit_q);
      assume (chosen_value_i == chosen_value_q);
    end
    if (held && stall_q) begin
      assume (valid_i && beat_i == beat_q && process_i == process_q && span_i == span_q
              && switch_i == switch_q);
    end
    assume (span_i.first_word < span_i.last_word
            || (span_i.first_word == span_i.last_word && span_i.first_bit <= span_i.last_bit));
    if (valid_i && switch_i.valid) begin
      assume (beat_i.tag.kind == BeatHeader);
      assume (switch_i.mode != ModeRsvd && switch_i.mode != mode_q);
      assume (switch_i.restart == (switch_i.mode != ModeOff));
      assume (switch_i.marker == (switch_i.mode == ModeOff));
      assume (switch_allowed);
    end
    if (valid_i && word_in_field) begin
      assume (mode_q != ModeOff);
    end
    // stage A never looks at payload bits, so only the picked one is free
    if (checked && pick) begin
      assume (beat_i.data == WordW'(chosen_value_i) << pick_bit_i);
    end
    if (checked && take && !pick) begin
      assume (beat_i.data == '0 || !is_payload);
    end
  end

  // checks for the proof
  always_comb begin
    if (checked) begin
      if (pop) begin
        assert (pending_q >= width);
        assert (word.mode == word_mode);
        assert ((word.data >> width) == '0);
      end
      if (picked_pop) begin
        assert (word.data[ahead_q[4:0]] == chosen_value_i);
      end
      if (word_valid && word.last) begin
        assert (pending_q == '0 && mode_q == ModeOff);
      end
      assert (helpers_hold);
    end
  end

  // reachability
  always_comb begin
    if (checked) begin
      cover (picked_pop && mode_q == ModeCompare && ahead_q == PendingW'(23));
      cover (picked_pop && mode_q == ModeStream && pending_q >= PendingW'(64));
      cover (word_valid && word.last && word_ready_i);
      cover (picked_pop && mode_q == ModeCompare && old_mode_q == ModeStream);
      cover (picked_pop && u_extract.boundary_q && u_extract.old_left_q != '0 && mode_q != ModeOff);
    end
  end
`else
  // the same rules and checks for the simulator
  ExtractHoldEnv: assume property (@(posedge clk_i) disable iff (!rst_ni)
    valid_i && !ready |=> valid_i && $stable(beat_i) && $stable(process_i) && $stable(span_i)
      && $stable(switch_i));
  ExtractSwitchEnv: assume property (@(posedge clk_i) disable iff (!rst_ni)
    valid_i && switch_i.valid |-> switch_allowed && beat_i.tag.kind == BeatHeader);
  ExtractFieldEnv: assume property (@(posedge clk_i) disable iff (!rst_ni)
    valid_i && word_in_field |-> mode_q != ModeOff);
  ExtractPickEnv: assume property (@(posedge clk_i) disable iff (!rst_ni)
    pick |-> beat_i.data[pick_bit_i] == chosen_value_i);
  ExtractWordSva: assert property (@(posedge clk_i) disable iff (!rst_ni)
    pop |-> pending_q >= width && word.mode == word_mode && (word.data >> width) == '0);
  ExtractPickedSva: assert property (@(posedge clk_i) disable iff (!rst_ni)
    picked_pop |-> word.data[ahead_q[4:0]] == chosen_value_i);
  ExtractMarkerSva: assert property (@(posedge clk_i) disable iff (!rst_ni)
    word_valid && word.last |-> pending_q == '0 && mode_q == ModeOff);
  ExtractHelpersSva: assert property (@(posedge clk_i) disable iff (!rst_ni)
    helpers_hold);
`endif

endmodule

// Stage B alone. One response bit is picked as its response is accepted, and
// it must leave in the beat whose field uses it, at lo plus the number of
// field bits of that beat ahead of it. Every beat must leave with its tag and
// the bits outside its field unchanged.
module cpn_node_insert_formal
  import cpn_pkg::*;
  import cpn_node_pkg::*;
#(
  localparam int unsigned StoredW = 8,
  localparam int unsigned ShiftBitW = 5
) (
  input logic                  clk_i,
  input logic                  rst_ni,

  input queue_entry_t          entry_i,
  input logic                  entry_valid_i,
  input logic [ShiftWordW-1:0] resp_i,
  input logic                  resp_valid_i,
  input logic                  resp_compare_i,
  input logic                  ready_i,

  input logic                  pick_i,
  input logic [ShiftBitW-1:0]  pick_bit_i,
  input logic                  chosen_value_i
);

  logic                  entry_ready;
  logic                  resp_ready;
  beat_t                 beat;
  logic                  valid;
  logic                  waiting;
  logic [RespCountW-1:0] bits;

  cpn_node_insert u_insert (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .entry_i       (entry_i),
    .entry_valid_i (entry_valid_i),
    .entry_ready_o (entry_ready),
    .resp_i        (resp_i),
    .resp_valid_i  (resp_valid_i),
    .resp_ready_o  (resp_ready),
    .resp_compare_i(resp_compare_i),
    .beat_o        (beat),
    .valid_o       (valid),
    .ready_i       (ready_i),
    .waiting_o     (waiting),
    .bits_o        (bits)
  );

  logic                 accept;
  logic                 pop;
  logic                 leave;
  logic [StoredW-1:0]   resp_width;
  logic [StoredW-1:0]   pop_count;

  assign accept = resp_valid_i && resp_ready;
  assign pop = entry_valid_i && entry_ready;
  assign leave = valid && ready_i;
  assign resp_width = resp_compare_i ? StoredW'(CompareWordBits) : StoredW'(StreamWordBits);
  assign pop_count = pop ? StoredW'(entry_i.count) : '0;

  // response bits held, and the picked bit's place
  typedef enum logic [1:0] {
    TrackNone,
    TrackStore,
    TrackBeat
  } track_e;

  track_e             track_q;
  logic [StoredW-1:0] stored_q;
  logic [StoredW-1:0] ahead_q;
  logic [WordBitW-1:0] out_bit_q;
  logic [WordBitW-1:0] offset_q;
  queue_entry_t        last_q;
  logic                pick;

  assign pick = accept && pick_i && track_q == TrackNone;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      track_q <= TrackNone;
      stored_q <= '0;
      ahead_q <= '0;
      out_bit_q <= '0;
      offset_q <= '0;
      last_q <= '0;
    end else begin
      stored_q <= stored_q + (accept ? resp_width : '0) - pop_count;
      if (pop) begin
        last_q <= entry_i;
      end
      if (pick) begin
        track_q <= TrackStore;
        ahead_q <= stored_q - pop_count + StoredW'(pick_bit_i);
      end else if (track_q == TrackStore && pop) begin
        if (ahead_q >= pop_count) begin
          ahead_q <= ahead_q - pop_count;
        end else begin
          track_q <= TrackBeat;
          offset_q <= WordBitW'(ahead_q);
          out_bit_q <= entry_i.lo + WordBitW'(ahead_q);
        end
      end else if (track_q == TrackBeat && leave) begin
        track_q <= TrackNone;
      end
    end
  end

  // bits of the last beat that its field covers
  logic [WordW-1:0] field_mask;

  always_comb begin
    for (int unsigned i = 0; i < WordW; i++) begin
      field_mask[i] = last_q.count != '0 && WordBitW'(i) >= last_q.lo && WordBitW'(i) <= last_q.hi;
    end
  end

  logic picked_leaves;
  logic picked_at;

  assign picked_leaves = leave && track_q == TrackBeat;
  assign picked_at = beat.data[out_bit_q] == chosen_value_i;

  // previous cycle
  logic                  started_q;
  logic                  live_q;
  logic                  entry_stall_q;
  logic                  resp_stall_q;
  queue_entry_t          entry_q;
  logic [ShiftWordW-1:0] resp_q;
  logic                  resp_compare_q;
  logic [ShiftBitW-1:0]  pick_bit_q;
  logic                  chosen_value_q;

  initial started_q = 1'b0;

  always @(posedge clk_i) begin
    started_q <= 1'b1;
    live_q <= rst_ni;
    entry_stall_q <= entry_valid_i & ~entry_ready;
    resp_stall_q <= resp_valid_i & ~resp_ready;
    entry_q <= entry_i;
    resp_q <= resp_i;
    resp_compare_q <= resp_compare_i;
    pick_bit_q <= pick_bit_i;
    chosen_value_q <= chosen_value_i;
  end

  logic checked;
  logic held;

  assign checked = rst_ni & started_q;
  assign held = checked & live_q;

  // induction helpers on the disassembler and the B2 register
  logic [RespPtrW-1:0] read_at;
  logic                helpers_hold;

  assign read_at = u_insert.rd_ptr_q + RespPtrW'(ahead_q);
  assign helpers_hold = u_insert.count_q == RespCountW'(stored_q)
      && u_insert.wr_ptr_q - u_insert.rd_ptr_q == RespPtrW'(stored_q)
      && (!u_insert.room_q || stored_q <= StoredW'(RespStoreW - ShiftWordW))
      && (!live_q || u_insert.room_q == (stored_q <= StoredW'(RespStoreW - ShiftWordW)))
      && (track_q != TrackStore || (ahead_q < stored_q && u_insert.store_q[read_at] == chosen_value_i))
      && (track_q != TrackBeat || (u_insert.b2_valid_q && BitCountW'(offset_q) < last_q.count
                                   && u_insert.b2_bits_q[offset_q] == chosen_value_i
                                   && out_bit_q == last_q.lo + offset_q))
      && (!u_insert.b2_valid_q || (u_insert.b2_beat_q == last_q.beat && u_insert.b2_lo_q == last_q.lo
                                   && u_insert.b2_hi_q == last_q.hi
                                   && u_insert.b2_field_q == (last_q.count != '0)))
      && (last_q.count == '0 || (last_q.lo <= last_q.hi
                                 && BitCountW'(last_q.hi) - BitCountW'(last_q.lo) + 1'b1 == last_q.count))
      && track_q != 2'd3;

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
    if (entry_valid_i) begin
      assume (entry_i.count <= BitCountW'(WordW));
      assume (entry_i.count == '0
              || BitCountW'(entry_i.hi) - BitCountW'(entry_i.lo) + 1'b1 == entry_i.count);
    end
    if (held && entry_stall_q) begin
      assume (entry_valid_i && entry_i == entry_q);
    end
    if (held && resp_stall_q) begin
      assume (resp_valid_i && resp_i == resp_q && resp_compare_i == resp_compare_q);
    end
    // stage B never looks at response bits, so only the picked one is free
    if (checked && pick) begin
      assume (StoredW'(pick_bit_i) < resp_width);
      assume (resp_i == ShiftWordW'(chosen_value_i) << pick_bit_i);
    end
    if (checked && accept && !pick) begin
      assume (resp_i == '0);
    end
  end

  // checks for the proof
  always_comb begin
    if (checked) begin
      assert (stored_q <= StoredW'(RespStoreW));
      assert (bits == RespCountW'(stored_q));
      if (picked_leaves) begin
        assert (picked_at);
      end
      if (valid) begin
        assert (beat.tag == last_q.beat.tag);
        assert ((beat.data & ~field_mask) == (last_q.beat.data & ~field_mask));
      end
      assert (helpers_hold);
    end
  end

  // reachability
  always_comb begin
    if (checked) begin
      cover (picked_leaves && out_bit_q == 5'd31 && offset_q == 5'd23);
      cover (picked_leaves && offset_q == '0 && stored_q >= StoredW'(64));
      cover (stored_q == StoredW'(RespStoreW));
    end
  end
`else
  // the same rules and checks for the simulator
  InsertEntryHoldEnv: assume property (@(posedge clk_i) disable iff (!rst_ni)
    entry_valid_i && !entry_ready |=> entry_valid_i && $stable(entry_i));
  InsertRespHoldEnv: assume property (@(posedge clk_i) disable iff (!rst_ni)
    resp_valid_i && !resp_ready |=> resp_valid_i && $stable(resp_i) && $stable(resp_compare_i));
  InsertPickEnv: assume property (@(posedge clk_i) disable iff (!rst_ni)
    pick |-> StoredW'(pick_bit_i) < resp_width && resp_i[pick_bit_i] == chosen_value_i);
  InsertStoredSva: assert property (@(posedge clk_i) disable iff (!rst_ni)
    stored_q <= StoredW'(RespStoreW) && bits == RespCountW'(stored_q));
  InsertPickedSva: assert property (@(posedge clk_i) disable iff (!rst_ni)
    picked_leaves |-> picked_at);
  InsertOutsideSva: assert property (@(posedge clk_i) disable iff (!rst_ni)
    valid |-> beat.tag == last_q.beat.tag
      && (beat.data & ~field_mask) == (last_q.beat.data & ~field_mask));
  InsertHelpersSva: assert property (@(posedge clk_i) disable iff (!rst_ni)
    helpers_hold);
`endif

endmodule

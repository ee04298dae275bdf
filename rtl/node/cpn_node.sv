`include "cpn_assert.svh"

module cpn_node
  import cpn_pkg::*;
  import cpn_node_pkg::*;
#(
    parameter int unsigned NodeId = 0
) (
    input logic clk_i,
    input logic rst_ni,

    // ring in and out
    input  beat_t up_beat_i,
    input  logic  up_valid_i,
    output logic  up_ready_o,
    output beat_t dn_beat_o,
    output logic  dn_valid_o,
    input  logic  dn_ready_i,

    // shift words to the sequencer
    output core_word_t word_o,
    output logic       word_valid_o,
    input  logic       word_ready_i,

    // response words from the sequencer
    input  logic [ShiftWordW-1:0] resp_i,
    input  logic                  resp_valid_i,
    output logic                  resp_ready_o,

    // test permit from the tile controller
    input logic grant_i,
    input logic refuse_i,

    // layout state and status
    output layout_t     active_o,
    output layout_t     pending_o,
    output logic        idle_o,
    output stream_evt_t evt_o
);

  localparam int unsigned QueueLevelW = $clog2(WordQueueDepth + 1);
  localparam int unsigned OwedW = $clog2(WordQueueDepth * WordW + 1);
  localparam int unsigned OutstandingLevelW = $clog2(MaxOutstanding + 1);

  logic enable_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      enable_q <= 1'b0;
    end else begin
      enable_q <= 1'b1;
    end
  end

  // input boundary
  beat_t in_beat;
  logic  in_valid;
  logic  in_take;
  logic  skid_ready;

  cpn_skid #(
      .T(beat_t)
  ) u_in_skid (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_data_i  (up_beat_i),
      .in_valid_i (up_valid_i && enable_q),
      .in_ready_o (skid_ready),
      .out_data_o (in_beat),
      .out_valid_o(in_valid),
      .out_ready_i(in_take)
  );

  assign up_ready_o = skid_ready && enable_q;

  // stage A: epochs
  logic            hold;
  verdict_e        verdict;
  segment_switch_t segment_switch;
  logic            field_active;
  field_span_t     span;
  logic            extract_ready;

  assign in_take = in_valid && !hold && extract_ready;

  cpn_node_epoch #(
      .NodeId(NodeId)
  ) u_epoch (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .beat_i   (in_beat),
      .valid_i  (in_valid),
      .take_i   (in_take),
      .grant_i  (grant_i),
      .refuse_i (refuse_i),
      .hold_o   (hold),
      .verdict_o(verdict),
      .switch_o (segment_switch),
      .process_o(field_active),
      .span_o   (span),
      .active_o (active_o),
      .pending_o(pending_o),
      .evt_o    (evt_o)
  );

  // node 0 writes its verdict into DATA headers
  beat_t     a0_beat;
  /* verilator lint_off UNUSEDSIGNAL */
  data_hdr_t in_header;
  /* verilator lint_on UNUSEDSIGNAL */
  logic      is_data_header;

  assign in_header = data_hdr_t'(in_beat.data);
  assign is_data_header = (in_beat.tag.kind == BeatHeader) && (in_header.ptype == PktData);

  always_comb begin
    a0_beat = in_beat;
    if ((NodeId == 0) && is_data_header) begin
      a0_beat.tag.verdict = verdict;
    end
  end

  // stage A: extract and assemble
  queue_entry_t                       push_entry;
  logic                               push_valid;
  logic                               push_ready;
  logic                               credit;
  logic                               extract_busy;
  logic         [AssemblerCountW-1:0] assembler_bits;

  cpn_node_extract u_extract (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .beat_i       (a0_beat),
      .valid_i      (in_valid && !hold),
      .ready_o      (extract_ready),
      .process_i    (field_active),
      .span_i       (span),
      .switch_i     (segment_switch),
      .entry_o      (push_entry),
      .entry_valid_o(push_valid),
      .entry_ready_i(push_ready),
      .word_o       (word_o),
      .word_valid_o (word_valid_o),
      .word_ready_i (word_ready_i),
      .word_credit_i(credit),
      .busy_o       (extract_busy),
      .bits_o       (assembler_bits)
  );

  // word queue
  queue_entry_t                   head_entry;
  logic                           head_valid;
  logic                           head_ready;
  logic         [QueueLevelW-1:0] queue_level;

  cpn_fifo #(
      .T    (queue_entry_t),
      .Depth(WordQueueDepth)
  ) u_queue (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_data_i  (push_entry),
      .in_valid_i (push_valid),
      .in_ready_o (push_ready),
      .out_data_o (head_entry),
      .out_valid_o(head_valid),
      .out_ready_i(head_ready),
      .level_o    (queue_level)
  );

  // width of each outstanding shift word
  // a response carries no mode, and words of two layouts can be outstanding
  // across a mode change, so the width is queued with every word sent.
  logic                         word_sent;
  logic                         resp_compare;
  logic                         width_valid;
  logic                         resp_take;
  logic [OutstandingLevelW-1:0] outstanding;

  assign word_sent = word_valid_o && word_ready_i && !word_o.last;
  assign resp_take = resp_valid_i && resp_ready_o;

  cpn_fifo #(
      .T    (logic),
      .Depth(MaxOutstanding)
  ) u_width_queue (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_data_i  (word_o.mode == ModeCompare),
      .in_valid_i (word_sent),
      .in_ready_o (credit),
      .out_data_o (resp_compare),
      .out_valid_o(width_valid),
      .out_ready_i(resp_take),
      .level_o    (outstanding)
  );

  // stage B
  beat_t                  out_beat;
  logic                   out_valid;
  logic                   out_ready;
  logic                   b_waiting;
  logic  [RespCountW-1:0] resp_bits;

  cpn_node_insert u_insert (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .entry_i       (head_entry),
      .entry_valid_i (head_valid),
      .entry_ready_o (head_ready),
      .resp_i        (resp_i),
      .resp_valid_i  (resp_valid_i),
      .resp_ready_o  (resp_ready_o),
      .resp_compare_i(resp_compare),
      .beat_o        (out_beat),
      .valid_o       (out_valid),
      .ready_i       (out_ready),
      .waiting_o     (b_waiting),
      .bits_o        (resp_bits)
  );

  // output boundary
  cpn_skid #(
      .T(beat_t)
  ) u_out_skid (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_data_i  (out_beat),
      .in_valid_i (out_valid),
      .in_ready_o (out_ready),
      .out_data_o (dn_beat_o),
      .out_valid_o(dn_valid_o),
      .out_ready_i(dn_ready_i)
  );

  // field bits in the word queue still waiting for response bits
  logic                 queue_push;
  logic                 queue_pop;
  logic [BitCountW-1:0] popped_q;
  logic [    OwedW-1:0] owed_q;

  assign queue_push = push_valid && push_ready;
  assign queue_pop  = head_valid && head_ready;

  // pops are counted one cycle late to keep the queue read mux off the counter
  // path. the count is then high for a cycle, so idle_o is never early.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      popped_q <= '0;
      owed_q   <= '0;
    end else begin
      popped_q <= queue_pop ? head_entry.count : '0;
      owed_q   <= owed_q + (queue_push ? OwedW'(push_entry.count) : '0) - OwedW'(popped_q);
    end
  end

  assign idle_o = (owed_q == '0) && !extract_busy;

`ifndef SYNTHESIS
  /* verilator coverage_off */  // assertion bookkeeping, never synthesized
  // bits of shift words given to the sequencer and not yet answered
  logic [OwedW-1:0] sent_bits_q;
  logic [OwedW-1:0] word_width;
  logic [OwedW-1:0] resp_width;

  assign word_width = (word_o.mode == ModeCompare) ? OwedW'(CompareWordBits) : OwedW'(StreamWordBits);
  assign resp_width = resp_compare ? OwedW'(CompareWordBits) : OwedW'(StreamWordBits);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sent_bits_q <= '0;
    end else begin
      sent_bits_q <= sent_bits_q + (word_sent ? word_width : '0) - (resp_take ? resp_width : '0);
    end
  end

  // the input beat with only the verdict of the output
  beat_t verdict_only;

  always_comb begin
    verdict_only = in_beat;
    verdict_only.tag.verdict = a0_beat.tag.verdict;
  end

  // stage B wait without an outside cause
  localparam int unsigned WaitLimit = 16;

  logic [4:0] resp_age_q;
  logic [4:0] wait_q;
  logic       sequencer_late;
  logic       outside_stall;

  assign sequencer_late = resp_age_q > 5'(SeqLatency);
  assign outside_stall = (word_valid_o && !word_ready_i) || sequencer_late
      || (!word_valid_o && !in_valid);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      resp_age_q <= '0;
      wait_q <= '0;
    end else begin
      if (resp_take || (outstanding == '0)) begin
        resp_age_q <= '0;
      end else if (resp_age_q != '1) begin
        resp_age_q <= resp_age_q + 1'b1;
      end
      if (!b_waiting || outside_stall) begin
        wait_q <= '0;
      end else if (wait_q != '1) begin
        wait_q <= wait_q + 1'b1;
      end
    end
  end

  `CPN_ASSERT(NodeUpHold, up_valid_i && !up_ready_o |=> up_valid_i && $stable(up_beat_i), clk_i,
              rst_ni)
  `CPN_ASSERT(NodeDnHold, dn_valid_o && !dn_ready_i |=> dn_valid_o && $stable(dn_beat_o), clk_i,
              rst_ni)
  `CPN_ASSERT(NodeWordHold, word_valid_o && !word_ready_i |=> word_valid_o && $stable(word_o),
              clk_i, rst_ni)
  `CPN_ASSERT(NodeRespHold, resp_valid_i && !resp_ready_o |=> resp_valid_i && $stable(resp_i),
              clk_i, rst_ni)
  `CPN_ASSERT(NodeQueueNoOverflow, queue_push |-> queue_level < QueueLevelW'(WordQueueDepth),
              clk_i, rst_ni)
  `CPN_ASSERT(NodeQueueLevel, queue_level <= QueueLevelW'(WordQueueDepth), clk_i, rst_ni)
  `CPN_ASSERT(NodeRespExpected, resp_valid_i |-> width_valid, clk_i, rst_ni)
  `CPN_ASSERT(NodeBitBalance,
              owed_q == OwedW'(assembler_bits) + sent_bits_q + OwedW'(resp_bits) + OwedW'(popped_q),
              clk_i, rst_ni)
  `CPN_ASSERT(NodeMarkerDrained, word_valid_o && word_o.last |-> assembler_bits == '0, clk_i,
              rst_ni)
  `CPN_ASSERT(NodeWaitBounded, wait_q < 5'(WaitLimit), clk_i, rst_ni)
  `CPN_ASSERT(NodeTagKept, in_take |-> a0_beat == verdict_only, clk_i, rst_ni)
  if (NodeId == 0) begin : g_verdict_write
    `CPN_ASSERT(NodeVerdictOnHeader,
                in_take && (a0_beat.tag.verdict != in_beat.tag.verdict) |-> is_data_header, clk_i,
                rst_ni)
  end else begin : g_verdict_pass
    `CPN_ASSERT(NodeBeatUntouched, in_take |-> a0_beat == in_beat, clk_i, rst_ni)
  end
  `CPN_ASSERT(NodeStaleNoField,
              in_take && is_data_header && verdict == VerdictStale |=> !field_active, clk_i, rst_ni)
  /* verilator coverage_on */
`endif

endmodule

`include "cpn_assert.svh"

module cpn_node_epoch
  import cpn_pkg::*;
  import cpn_node_pkg::*;
#(
    parameter int unsigned NodeId = 0
) (
    input logic clk_i,
    input logic rst_ni,

    input beat_t beat_i,
    input logic  valid_i,
    input logic  take_i,

    input logic grant_i,
    input logic refuse_i,

    output logic            hold_o,
    output verdict_e        verdict_o,
    output segment_switch_t switch_o,
    output logic            process_o,
    output field_span_t     span_o,

    output layout_t     active_o,
    output layout_t     pending_o,
    output stream_evt_t evt_o
);

  layout_t                  staged_q;
  layout_t                  pending_q;
  layout_t                  active_q;
  field_span_t              staged_span_q;
  field_span_t              pending_span_q;
  field_span_t              active_span_q;
  logic                     in_config_q;
  logic                     global_seen_q;
  logic        [EpochW-1:0] config_epoch_q;
  logic                     process_q;
  stream_evt_t              evt_q;

  // beat decode, reserved fields and check codes unused
  /* verilator lint_off UNUSEDSIGNAL */
  data_hdr_t                data_hdr;
  cfg_hdr_t                 cfg_hdr;
  cfg_global_t              cfg_global;
  cfg_record_t              cfg_record;
  /* verilator lint_on UNUSEDSIGNAL */

  assign data_hdr = data_hdr_t'(beat_i.data);
  assign cfg_hdr = cfg_hdr_t'(beat_i.data);
  assign cfg_global = cfg_global_t'(beat_i.data);
  assign cfg_record = cfg_record_t'(beat_i.data);

  logic is_header;
  logic is_data_hdr;
  logic is_cfg_hdr;
  logic is_sync;
  logic is_cfg_word;
  logic is_cfg_crc;

  assign is_header = beat_i.tag.kind == BeatHeader;
  assign is_data_hdr = is_header && (data_hdr.ptype == PktData);
  assign is_cfg_hdr = is_header && (cfg_hdr.ptype == PktConfig);
  assign is_sync = beat_i.tag.kind == BeatSync;
  assign is_cfg_word = in_config_q && (beat_i.tag.kind == BeatConfig);
  assign is_cfg_crc = in_config_q && (beat_i.tag.kind == BeatCrc);

  // verdict
  logic     pending_hit;
  logic     active_hit;
  verdict_e verdict;
  logic     mismatch;

  assign pending_hit = pending_q.valid && (data_hdr.epoch == pending_q.epoch);
  assign active_hit  = active_q.valid && !active_q.retired && (data_hdr.epoch == active_q.epoch);

  always_comb begin
    verdict  = VerdictStale;
    mismatch = 1'b0;
    if (pending_hit) begin
      if (data_hdr.frame_len_m1 == pending_q.frame_len_m1) begin
        verdict = VerdictApply;
      end else begin
        mismatch = 1'b1;
      end
    end else if (active_hit) begin
      if (data_hdr.frame_len_m1 == active_q.frame_len_m1) begin
        verdict = VerdictActive;
      end else begin
        mismatch = 1'b1;
      end
    end
  end

  // joining and leaving
  logic  apply;
  logic  newly_active;
  logic  refused;
  mode_e new_mode;
  mode_e next_mode;
  logic  changed;

  assign apply = is_data_hdr && (verdict == VerdictApply);
  assign newly_active = apply && (pending_q.mode != ModeOff) && (active_q.mode == ModeOff);
  assign refused = newly_active && !grant_i;
  assign new_mode = refused ? ModeOff : pending_q.mode;
  assign next_mode = apply ? new_mode : active_q.mode;
  assign changed = (new_mode != active_q.mode)
      || ((new_mode != ModeOff) && (pending_q.mask_reload != active_q.mask_reload));

  assign hold_o = valid_i && newly_active && !grant_i && !refuse_i;

  always_comb begin
    switch_o = '0;
    switch_o.valid = apply && changed;
    switch_o.marker = (active_q.mode != ModeOff) && (new_mode == ModeOff);
    switch_o.restart = new_mode != ModeOff;
    switch_o.mode = new_mode;
    switch_o.mask_reload = pending_q.mask_reload;
  end

  assign verdict_o = verdict;
  assign process_o = process_q;
  assign span_o = active_span_q;
  assign active_o = active_q;
  assign pending_o = pending_q;
  assign evt_o = evt_q;

  // field of a record
  logic        [FrameBitW-1:0] record_last_bit;
  field_span_t                 record_span;

  assign record_last_bit = FrameBitW'(cfg_record.offset) + FrameBitW'(cfg_record.width)
      - FrameBitW'(1);

  always_comb begin
    record_span.first_word = cfg_record.offset[FrameBitW-1:WordBitW];
    record_span.first_bit  = cfg_record.offset[WordBitW-1:0];
    record_span.last_word  = record_last_bit[FrameBitW-1:WordBitW];
    record_span.last_bit   = record_last_bit[WordBitW-1:0];
  end

  // packet state
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_config_q <= 1'b0;
      global_seen_q <= 1'b0;
      config_epoch_q <= '0;
      process_q <= 1'b0;
    end else if (take_i) begin
      if (is_header || is_sync || is_cfg_crc) begin
        in_config_q <= is_cfg_hdr;
        global_seen_q <= 1'b0;
        process_q <= is_data_hdr && (verdict != VerdictStale) && (next_mode != ModeOff);
      end else if (is_cfg_word) begin
        global_seen_q <= 1'b1;
      end
      if (is_cfg_hdr) begin
        config_epoch_q <= cfg_hdr.epoch;
      end
    end
  end

  // staged set
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      staged_q <= '0;
      staged_span_q <= '0;
    end else if (take_i) begin
      if (is_cfg_hdr) begin
        staged_q <= '0;
        staged_span_q <= '0;
      end else if (is_cfg_word && !global_seen_q) begin
        staged_q.frame_len_m1 <= cfg_global.frame_len_m1;
      end else if (is_cfg_word && (cfg_record.node == NodeIdW'(NodeId))) begin
        staged_q.mode <= cfg_record.mode;
        staged_q.mask_reload <= cfg_record.mask_reload;
        staged_q.offset <= cfg_record.offset;
        staged_q.width <= cfg_record.width;
        staged_span_q <= record_span;
      end
    end
  end

  // pending and active sets
  logic config_commit;
  logic config_same_epoch;

  assign config_same_epoch = active_q.valid && (config_epoch_q == active_q.epoch);
  assign config_commit = take_i && is_cfg_crc && beat_i.tag.cfg_ok && !config_same_epoch;

  // loss of the source's sets, the source of a set being its epoch's top bit
  layout_loss_t beat_loss;
  logic         loss;
  logic         loss_launched;
  logic         pending_drop;
  logic         active_retire;

  assign beat_loss = layout_loss(beat_i.tag, in_config_q, config_same_epoch);
  assign loss = take_i && beat_loss.lost;
  assign loss_launched = beat_loss.launched;
  assign pending_drop = loss && pending_q.valid && (pending_q.epoch[EpochW-1] == loss_launched);
  assign active_retire = loss && active_q.valid && !active_q.retired &&
      (active_q.epoch[EpochW-1] == loss_launched);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_q <= '0;
      pending_span_q <= '0;
      active_q <= '0;
      active_span_q <= '0;
    end else if (config_commit) begin
      pending_q <= staged_q;
      pending_q.valid <= 1'b1;
      pending_q.epoch <= config_epoch_q;
      pending_span_q <= staged_span_q;
    end else if (take_i && apply) begin
      active_q <= pending_q;
      active_q.mode <= new_mode;
      active_span_q <= pending_span_q;
      pending_q <= '0;
      pending_span_q <= '0;
    end else begin
      if (pending_drop) begin
        pending_q <= '0;
        pending_span_q <= '0;
      end
      if (active_retire) begin
        active_q.retired <= 1'b1;
      end
    end
  end

  // events
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      evt_q <= '0;
    end else begin
      evt_q <= '0;
      if (take_i && is_data_hdr) begin
        evt_q.stale <= verdict == VerdictStale;
        evt_q.layout_mismatch <= mismatch;
        evt_q.disagree <= (NodeId != 0) && (verdict != beat_i.tag.verdict);
      end
      if (take_i && is_cfg_crc && beat_i.tag.cfg_ok && config_same_epoch) begin
        evt_q.cfg_epoch <= 1'b1;
      end
      evt_q.layout_lost <= pending_drop || active_retire;
    end
  end

  `CPN_ASSERT(EpochTakeValid, take_i |-> valid_i, clk_i, rst_ni)
  `CPN_ASSERT(EpochHoldNoTake, hold_o |-> !take_i, clk_i, rst_ni)
  `CPN_ASSERT(EpochPendingDiffers,
              pending_q.valid && active_q.valid |-> pending_q.epoch != active_q.epoch, clk_i,
              rst_ni)
  `CPN_ASSERT(EpochInvalidOff, !active_q.valid |-> active_q.mode == ModeOff, clk_i, rst_ni)
  `CPN_ASSERT(EpochRetiredValid, active_q.retired |-> active_q.valid, clk_i, rst_ni)
  `CPN_ASSERT(EpochPendingNotRetired, !pending_q.retired && !staged_q.retired, clk_i, rst_ni)
  `CPN_ASSERT(EpochRetiredNoMatch, active_q.retired && is_data_hdr && !pending_hit |->
              verdict == VerdictStale, clk_i, rst_ni)
  `CPN_ASSERT(EpochLossExclusive, loss |-> !config_commit && !apply, clk_i, rst_ni)
  `CPN_ASSERT(EpochLossOwnSource,
              loss |=> !(pending_q.valid && pending_q.epoch[EpochW-1] == $past(loss_launched)) &&
              !(active_q.valid && !active_q.retired &&
                active_q.epoch[EpochW-1] == $past(loss_launched)), clk_i, rst_ni)
  `CPN_ASSERT(EpochLossOtherSource,
              loss && (pending_q.epoch[EpochW-1] != loss_launched) |=> $stable(pending_q), clk_i,
              rst_ni)
  `CPN_ASSERT(EpochRetireKeepsFields,
              active_retire |=> active_q.retired && (active_q.mode == $past(active_q.mode)) &&
              (active_q.epoch == $past(active_q.epoch)) && $stable(active_span_q), clk_i, rst_ni)
  `CPN_ASSERT(EpochNoIdleSwitch, switch_o.valid |-> switch_o.marker || switch_o.restart, clk_i,
              rst_ni)

endmodule

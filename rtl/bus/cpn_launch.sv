`include "cpn_assert.svh"

module cpn_launch
  import cpn_pkg::*;
#(
    parameter int unsigned NumCores = 16
) (
    input logic clk_i,
    input logic rst_ni,

    // staging registers, frozen while a launch is outstanding
    input  logic                        launch_i,
    input  logic                        append_i,
    input  logic        [   EpochW-1:0] epoch_i,
    input  logic        [FrameLenW-1:0] frame_len_i,
    input  cfg_record_t [ NumCores-1:0] records_i,
    output logic                        done_o,
    output logic                        accepted_o,
    output logic                        refused_o,
    output logic                        rejected_o,

    // insertion point in the ingress
    input  logic  between_i,
    input  logic  drained_i,
    output logic  hold_o,
    output beat_t insert_o,
    output logic  insert_valid_o,
    input  logic  insert_ready_i,

    // ingress output, where the tracker sees the stream
    input beat_t beat_i,
    input logic  beat_valid_i,
    input logic  beat_ready_i
);

  localparam int unsigned CountW = $clog2(NumCores + 1);

  typedef enum logic [3:0] {
    StIdle       = 4'd0,
    StCount      = 4'd1,
    StBuild      = 4'd2,
    StWait       = 4'd3,
    StHeader     = 4'd4,
    StGlobal     = 4'd5,
    StRecord     = 4'd6,
    StCrc        = 4'd7,
    StDataHeader = 4'd8,
    StVerdict    = 4'd9
  } state_e;


  localparam check_matrix_t CheckMatrix = header_check_matrix();

  function automatic logic [WordW-1:0] with_check(input logic [WordW-1:0] word);
    logic [WordW-1:0] result;
    result = word;
    for (int unsigned i = 0; i < CheckW; i++) begin
      result[i] = ^(word[WordW-1:CheckW] & CheckMatrix[i]);
    end
    return result;
  endfunction

  // tracker of the nodes' epoch rules
  logic                        active_valid_q;
  logic        [   EpochW-1:0] active_epoch_q;
  logic                        pending_valid_q;
  logic        [   EpochW-1:0] pending_epoch_q;
  logic        [FrameLenW-1:0] pending_frame_q;
  logic        [   EpochW-1:0] config_epoch_q;
  logic        [FrameLenW-1:0] config_frame_q;
  logic                        expect_global_q;
  logic                        in_config_q;

  // only the epoch, type and frame length fields matter here
  /* verilator lint_off UNUSEDSIGNAL */
  data_hdr_t                   seen_data;
  cfg_hdr_t                    seen_config;
  cfg_global_t                 seen_global;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                        seen;
  logic                        seen_header;
  logic                        config_crc;
  logic                        config_same_epoch;
  logic                        commit;
  logic                        loss;
  logic                        loss_launched;
  logic                        pending_drop;
  logic                        apply;

  assign seen = beat_valid_i && beat_ready_i;
  assign seen_data = data_hdr_t'(beat_i.data);
  assign seen_config = cfg_hdr_t'(beat_i.data);
  assign seen_global = cfg_global_t'(beat_i.data);
  assign seen_header = seen && (beat_i.tag.kind == BeatHeader);

  assign config_crc = seen && in_config_q && (beat_i.tag.kind == BeatCrc);
  assign config_same_epoch = active_valid_q && (config_epoch_q == active_epoch_q);
  assign commit = config_crc && beat_i.tag.cfg_ok && !config_same_epoch;

  // losses as at the nodes, the active epoch is kept because it still refuses a launch
  layout_loss_t beat_loss;

  assign beat_loss = layout_loss(beat_i.tag, in_config_q, config_same_epoch);
  assign loss = seen && beat_loss.lost;
  assign loss_launched = beat_loss.launched;
  assign pending_drop = loss && pending_valid_q &&
                        (pending_epoch_q[EpochW-1] == loss_launched);
  assign apply = seen_header && (seen_data.ptype == PktData) && pending_valid_q &&
                 (seen_data.epoch == pending_epoch_q) &&
                 (seen_data.frame_len_m1 == pending_frame_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_valid_q  <= 1'b0;
      active_epoch_q  <= '0;
      pending_valid_q <= 1'b0;
      pending_epoch_q <= '0;
      pending_frame_q <= '0;
      config_epoch_q  <= '0;
      config_frame_q  <= '0;
      expect_global_q <= 1'b0;
      in_config_q     <= 1'b0;
    end else begin
      if (seen && (beat_i.tag.kind inside {BeatHeader, BeatSync, BeatCrc})) begin
        in_config_q <= seen_header && (seen_config.ptype == PktConfig);
      end
      if (seen_header) begin
        expect_global_q <= seen_config.ptype == PktConfig;
        config_epoch_q  <= seen_config.epoch;
      end else if (seen && (beat_i.tag.kind == BeatConfig)) begin
        expect_global_q <= 1'b0;
        if (expect_global_q) begin
          config_frame_q <= seen_global.frame_len_m1;
        end
      end
      if (commit) begin
        pending_valid_q <= 1'b1;
        pending_epoch_q <= config_epoch_q;
        pending_frame_q <= config_frame_q;
      end else if (apply) begin
        active_valid_q  <= 1'b1;
        active_epoch_q  <= pending_epoch_q;
        pending_valid_q <= 1'b0;
      end else if (pending_drop) begin
        pending_valid_q <= 1'b0;
      end
    end
  end

  // launch sequence
  state_e                     state_q;
  logic        [  CountW-1:0] count_q;
  logic        [   WordW-1:0] config_header_q;
  logic        [   WordW-1:0] data_header_q;
  logic        [NumCores-1:0] left_q;
  logic        [   WordW-1:0] word_q;
  logic        [   WordW-1:0] crc_q;
  logic                       emitting;
  logic                       step;
  logic                       decide;
  logic                       refuse;
  logic                       verdict_seen;

  logic        [NumCores-1:0] present;
  logic        [  CountW-1:0] present_count;
  logic        [NumCores-1:0] first;
  logic        [   WordW-1:0] first_record;
  logic        [   WordW-1:0] crc_in;
  logic        [   WordW-1:0] crc_next;
  logic        [   WordW-1:0] after_global;
  cfg_hdr_t                   config_header;
  data_hdr_t                  data_header;
  cfg_global_t                global_word;

  for (genvar n = 0; n < NumCores; n++) begin : g_present
    assign present[n] = records_i[n].mode != ModeOff;
  end

  // one small adder tree, with a cycle of its own
  always_comb begin
    present_count = '0;
    for (int unsigned n = 0; n < NumCores; n++) begin
      present_count += CountW'(present[n]);
    end
  end

  // lowest node still to be sent
  always_comb begin
    logic found;
    found = 1'b0;
    first = '0;
    first_record = '0;
    for (int unsigned n = 0; n < NumCores; n++) begin
      first[n] = left_q[n] && !found;
      found |= left_q[n];
      first_record |= first[n] ? WordW'(records_i[n]) : '0;
    end
  end

  always_comb begin
    config_header = '0;
    config_header.ptype = PktConfig;
    config_header.epoch = epoch_i;
    config_header.record_count = RecordCountW'(count_q);
    data_header = '0;
    data_header.ptype = PktData;
    data_header.epoch = epoch_i;
    data_header.frame_len_m1 = frame_len_i;
    global_word = '0;
    global_word.frame_len_m1 = frame_len_i;
  end

  assign emitting = state_q inside {StHeader, StGlobal, StRecord, StCrc, StDataHeader};
  assign step = insert_valid_o && insert_ready_i;
  assign hold_o = (state_q == StWait || emitting) && between_i;
  assign decide = (state_q == StWait) && hold_o && drained_i;
  assign refuse = pending_valid_q || (active_valid_q && (active_epoch_q == epoch_i));
  assign verdict_seen = seen && beat_i.tag.launched && (beat_i.tag.kind == BeatCrc);

  // The packet's crc is built word by word as the words leave, with the same
  // step as the ingress check, so the crc word follows the last record at once.
  assign crc_in = (state_q == StHeader) ? CrcInit : crc_q;

  cpn_crc32 u_crc (
      .crc_i (crc_in),
      .word_i(word_q),
      .crc_o (crc_next)
  );

  assign after_global = (left_q != '0) ? first_record : (crc_next ^ CrcXorOut);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= StIdle;
      count_q <= '0;
      config_header_q <= '0;
      data_header_q <= '0;
      left_q <= '0;
      word_q <= '0;
      crc_q <= CrcInit;
    end else begin
      unique case (state_q)
        StIdle: begin
          if (launch_i) begin
            state_q <= StCount;
          end
        end

        StCount: begin
          count_q <= present_count;
          left_q  <= present;
          state_q <= StBuild;
        end

        StBuild: begin
          config_header_q <= with_check(WordW'(config_header));
          data_header_q <= with_check(WordW'(data_header));
          state_q <= StWait;
        end

        StWait: begin
          if (decide) begin
            word_q  <= config_header_q;
            state_q <= refuse ? StIdle : StHeader;
          end
        end

        StHeader: begin
          if (step) begin
            crc_q   <= crc_next;
            word_q  <= WordW'(global_word);
            state_q <= StGlobal;
          end
        end

        StGlobal, StRecord: begin
          if (step) begin
            crc_q   <= crc_next;
            word_q  <= after_global;
            left_q  <= left_q & ~first;
            state_q <= (left_q != '0) ? StRecord : StCrc;
          end
        end

        StCrc: begin
          if (step) begin
            word_q  <= data_header_q;
            state_q <= append_i ? StDataHeader : StVerdict;
          end
        end

        StDataHeader: begin
          if (step) begin
            state_q <= StVerdict;
          end
        end

        StVerdict: begin
          if (verdict_seen) begin
            state_q <= StIdle;
          end
        end

        default: state_q <= StIdle;
      endcase
    end
  end

  // launched beats
  always_comb begin
    insert_o = '0;
    insert_o.data = word_q;
    insert_o.tag.width = Width32;
    insert_o.tag.launched = 1'b1;
    insert_o.tag.verdict = VerdictNone;
    unique case (state_q)
      StGlobal, StRecord: insert_o.tag.kind = BeatConfig;
      StCrc: begin
        insert_o.tag.kind = BeatCrc;
        insert_o.tag.eop  = 1'b1;
      end
      StDataHeader: begin
        insert_o.tag.kind = BeatHeader;
        insert_o.tag.eop  = 1'b1;
      end
      default: insert_o.tag.kind = BeatHeader;
    endcase
  end

  assign insert_valid_o = emitting;

  // outcome, one pulse per launch
  assign done_o = (decide && refuse) || ((state_q == StVerdict) && verdict_seen);
  assign refused_o = decide && refuse;
  assign accepted_o = (state_q == StVerdict) && verdict_seen && beat_i.tag.cfg_ok;
  assign rejected_o = (state_q == StVerdict) && verdict_seen && !beat_i.tag.cfg_ok;

  `CPN_ASSERT(LaunchInsertHold, insert_valid_o && !insert_ready_i |=> insert_valid_o && $stable
                                (insert_o), clk_i, rst_ni)
  `CPN_ASSERT(LaunchInsertBetween, insert_valid_o |-> hold_o, clk_i, rst_ni)
  `CPN_ASSERT(LaunchRequestIdle, launch_i |-> state_q == StIdle, clk_i, rst_ni)
  `CPN_ASSERT(LaunchVerdictState, verdict_seen |-> state_q == StVerdict, clk_i, rst_ni)
  `CPN_ASSERT(LaunchPendingDiffers,
              pending_valid_q && active_valid_q |-> pending_epoch_q != active_epoch_q, clk_i,
              rst_ni)
  `CPN_ASSERT(LaunchCommitOnConfig,
              seen && beat_i.tag.cfg_ok |-> config_crc, clk_i, rst_ni)
  `CPN_ASSERT(LaunchLossDropsSource,
              loss |=> !(pending_valid_q && (pending_epoch_q[EpochW-1] == $past(loss_launched))),
              clk_i, rst_ni)
  `CPN_ASSERT(LaunchLossKeepsOther,
              loss && (pending_epoch_q[EpochW-1] != loss_launched) |=> $stable(pending_valid_q),
              clk_i, rst_ni)
  `CPN_ASSERT(LaunchCrcStep,
              step && (state_q inside {StHeader, StGlobal, StRecord}) |-> crc_next == crc32_word(
              crc_in, word_q), clk_i, rst_ni)

endmodule

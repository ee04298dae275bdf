// A word picked as it enters must carry a chosen value and width, and it must
// leave as the lane transfers of that width, low byte first, with the upper
// lanes low, right after the transfers owed for the words ahead of it.
module cpn_egress_formal
  import cpn_pkg::*;
#(
  localparam int unsigned OwedW = 5,
  localparam int unsigned MaxOwed = 20
) (
  input logic              clk_i,
  input logic              rst_ni,

  input beat_t             beat_i,
  input logic              beat_valid_i,
  input logic              out_ready_i,

  input logic              pick_i,
  input logic [WordW-1:0]  chosen_data_i,
  input width_e            chosen_width_i
);

  logic             beat_ready;
  logic [WordW-1:0] out_data;
  logic             out_valid;

  cpn_egress u_egress (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .beat_i      (beat_i),
    .beat_valid_i(beat_valid_i),
    .beat_ready_o(beat_ready),
    .out_data_o  (out_data),
    .out_valid_o (out_valid),
    .out_ready_i (out_ready_i)
  );

  logic push;
  logic pop;

  assign push = beat_valid_i && beat_ready;
  assign pop = out_valid && out_ready_i;

  // lane transfers owed for the words inside, and for those ahead of the
  // chosen word
  logic [OwedW-1:0] owed_q;
  logic [OwedW-1:0] ahead_q;
  logic             tracking_q;
  logic [1:0]       part_q;
  logic [OwedW-1:0] push_transfers;
  logic             pick;
  logic             chosen_pop;
  logic             last_part;

  always_comb begin
    unique case (beat_i.tag.width)
      Width8:  push_transfers = OwedW'(4);
      Width16: push_transfers = OwedW'(2);
      default: push_transfers = OwedW'(1);
    endcase
  end

  assign pick = push && pick_i && !tracking_q;
  assign chosen_pop = pop && tracking_q && ahead_q == '0;
  assign last_part = (chosen_width_i == Width8) ? part_q == 2'd3 :
                     (chosen_width_i == Width16) ? part_q == 2'd1 : 1'b1;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      owed_q <= '0;
      ahead_q <= '0;
      tracking_q <= 1'b0;
      part_q <= '0;
    end else begin
      owed_q <= owed_q + (push ? push_transfers : '0) - OwedW'(pop);
      if (pick) begin
        tracking_q <= 1'b1;
        ahead_q <= owed_q - OwedW'(pop);
        part_q <= '0;
      end else if (pop && tracking_q) begin
        if (ahead_q != '0) begin
          ahead_q <= ahead_q - 1'b1;
        end else begin
          part_q <= part_q + 1'b1;
          tracking_q <= !last_part;
        end
      end
    end
  end

  // the lanes expected for the chosen word
  logic [WordW-1:0] expected;

  always_comb begin
    unique case (chosen_width_i)
      Width8:  expected = WordW'(chosen_data_i[part_q*8+:8]);
      Width16: expected = WordW'(chosen_data_i[part_q[0]*16+:16]);
      default: expected = chosen_data_i;
    endcase
  end

  // previous cycle
  logic              started_q;
  logic              live_q;
  logic              in_stall_q;
  logic              out_stall_q;
  logic              eop_q;
  width_e            width_q;
  beat_t             beat_q;
  logic [WordW-1:0]  out_data_q;
  logic [WordW-1:0]  chosen_data_q;
  width_e            chosen_width_q;

  initial started_q = 1'b0;

  always @(posedge clk_i) begin
    started_q <= 1'b1;
    live_q <= rst_ni;
    in_stall_q <= beat_valid_i & ~beat_ready;
    out_stall_q <= out_valid & ~out_ready_i;
    if (!rst_ni) begin
      eop_q <= 1'b1;
    end else if (push) begin
      eop_q <= beat_i.tag.eop;
      width_q <= beat_i.tag.width;
    end
    beat_q <= beat_i;
    out_data_q <= out_data;
    chosen_data_q <= chosen_data_i;
    chosen_width_q <= chosen_width_i;
  end

  logic checked;
  logic held;

  assign checked = rst_ni & started_q;
  assign held = checked & live_q;

  // where the words inside are, for the induction
  function automatic logic [OwedW-1:0] transfers(width_e width);
    unique case (width)
      Width8:  return OwedW'(4);
      Width16: return OwedW'(2);
      default: return OwedW'(1);
    endcase
  endfunction

  function automatic logic forwarded(beat_t beat);
    return beat.tag.kind != BeatCrc && !beat.tag.launched && beat.tag.verdict != VerdictStale
        && beat.tag.width != WidthRsvd;
  endfunction

  logic [OwedW-1:0] lanes_owed;
  logic [OwedW-1:0] word_main_owed;
  logic [OwedW-1:0] word_spare_owed;
  logic [OwedW-1:0] beat_main_owed;
  logic [OwedW-1:0] beat_spare_owed;
  logic [OwedW-1:0] before_word_spare;
  logic [OwedW-1:0] before_beat_main;
  logic [OwedW-1:0] before_beat_spare;
  logic [23:0]      rest_expected;
  logic             at_lanes;
  logic             at_word_main;
  logic             at_word_spare;
  logic             at_beat_main;
  logic             at_beat_spare;

  assign lanes_owed = OwedW'(u_egress.lanes_valid_q) + OwedW'(u_egress.left_q);
  assign word_main_owed = u_egress.u_word_skid.main_valid_q
      ? transfers(u_egress.u_word_skid.main_q.width) : '0;
  assign word_spare_owed = u_egress.u_word_skid.spare_valid_q
      ? transfers(u_egress.u_word_skid.spare_q.width) : '0;
  assign beat_main_owed = u_egress.u_in_skid.main_valid_q
      ? transfers(u_egress.u_in_skid.main_q.tag.width) : '0;
  assign beat_spare_owed = u_egress.u_in_skid.spare_valid_q
      ? transfers(u_egress.u_in_skid.spare_q.tag.width) : '0;
  assign before_word_spare = lanes_owed + word_main_owed;
  assign before_beat_main = before_word_spare + word_spare_owed;
  assign before_beat_spare = before_beat_main + beat_main_owed;

  always_comb begin
    unique case (chosen_width_i)
      Width8:  rest_expected = 24'(chosen_data_i >> (8 * (part_q + 1)));
      Width16: rest_expected = 24'(chosen_data_i >> (16 * (part_q + 1)));
      default: rest_expected = '0;
    endcase
  end

  assign at_lanes = ahead_q == '0 && lanes_owed != '0 && u_egress.width_q == chosen_width_i
      && lanes_owed == transfers(chosen_width_i) - OwedW'(part_q)
      && u_egress.lanes_q == expected && u_egress.rest_q == rest_expected;
  assign at_word_main = part_q == '0 && ahead_q == lanes_owed && u_egress.u_word_skid.main_valid_q
      && u_egress.u_word_skid.main_q.data == chosen_data_i
      && u_egress.u_word_skid.main_q.width == chosen_width_i;
  assign at_word_spare = part_q == '0 && ahead_q == before_word_spare
      && u_egress.u_word_skid.spare_valid_q && u_egress.u_word_skid.spare_q.data == chosen_data_i
      && u_egress.u_word_skid.spare_q.width == chosen_width_i;
  assign at_beat_main = part_q == '0 && ahead_q == before_beat_main
      && u_egress.u_in_skid.main_valid_q && u_egress.u_in_skid.main_q.data == chosen_data_i
      && u_egress.u_in_skid.main_q.tag.width == chosen_width_i;
  assign at_beat_spare = part_q == '0 && ahead_q == before_beat_spare
      && u_egress.u_in_skid.spare_valid_q && u_egress.u_in_skid.spare_q.data == chosen_data_i
      && u_egress.u_in_skid.spare_q.tag.width == chosen_width_i;

`ifdef FORMAL
  // environment
  always_comb begin
    if (!started_q) begin
      assume (!rst_ni);
    end
    if (started_q) begin
      assume (chosen_data_i == chosen_data_q);
      assume (chosen_width_i == chosen_width_q);
    end
    assume (chosen_width_i != WidthRsvd);
    if (beat_valid_i) begin
      assume (beat_i.tag.width != WidthRsvd);
      assume (!beat_i.tag.launched);
      assume (beat_i.tag.verdict != VerdictStale);
      assume (beat_i.tag.kind != BeatCrc);
    end
    if (started_q && beat_valid_i && !eop_q) begin
      assume (beat_i.tag.width == width_q);
    end
    if (held && in_stall_q) begin
      assume (beat_valid_i && beat_i == beat_q);
    end
    if (checked && pick) begin
      assume (beat_i.data == chosen_data_i && beat_i.tag.width == chosen_width_i);
    end
    // the egress does not look at the data of the beats allowed here, so the
    // words not picked carry zeros
    if (checked && push && !pick) begin
      assume (beat_i.data == '0);
    end
  end

  // checks for the proof
  always_comb begin
    if (checked) begin
      assert (owed_q <= OwedW'(MaxOwed));
      assert (!tracking_q || ahead_q < owed_q);
      if (pop) begin
        assert (owed_q != '0);
      end
      if (chosen_pop) begin
        assert (out_data == expected);
      end
    end
    if (held && out_stall_q) begin
      assert (out_valid && out_data == out_data_q);
    end
  end

  // induction helpers
  always_comb begin
    if (checked) begin
      assert (!u_egress.drop_q);
      assert (!u_egress.u_in_skid.main_valid_q || forwarded(u_egress.u_in_skid.main_q));
      assert (!u_egress.u_in_skid.spare_valid_q || forwarded(u_egress.u_in_skid.spare_q));
      assert (!u_egress.u_in_skid.spare_valid_q || u_egress.u_in_skid.main_valid_q);
      assert (!u_egress.u_word_skid.main_valid_q || u_egress.u_word_skid.main_q.width != WidthRsvd);
      assert (!u_egress.u_word_skid.spare_valid_q || u_egress.u_word_skid.spare_q.width != WidthRsvd);
      assert (!u_egress.u_word_skid.spare_valid_q || u_egress.u_word_skid.main_valid_q);
      assert (u_egress.width_q != WidthRsvd);
      assert (u_egress.left_q == '0 || u_egress.lanes_valid_q);
      assert (u_egress.width_q != Width32 || u_egress.left_q == '0);
      assert (u_egress.width_q != Width16 || u_egress.left_q <= 2'd1);
      assert (owed_q == before_beat_spare + beat_spare_owed);
      assert (!tracking_q || at_lanes || at_word_main || at_word_spare || at_beat_main
              || at_beat_spare);
    end
  end

  // reachability
  always_comb begin
    if (checked) begin
      cover (chosen_pop && chosen_width_i == Width8 && part_q == 2'd3);
      cover (chosen_pop && chosen_width_i == Width16 && part_q == 2'd1);
      cover (chosen_pop && chosen_width_i == Width32);
      cover (owed_q == OwedW'(MaxOwed));
    end
  end
`else
  // the same rules and checks for the simulator
  EgressInHoldEnv: assume property (@(posedge clk_i) disable iff (!rst_ni)
    beat_valid_i && !beat_ready |=> beat_valid_i && $stable(beat_i));
  EgressChosenEnv: assume property (@(posedge clk_i) disable iff (!rst_ni)
    pick |-> beat_i.data == chosen_data_i
      && beat_i.tag.width == chosen_width_i);
  EgressPacketWidthEnv: assume property (@(posedge clk_i) disable iff (!rst_ni)
    beat_valid_i && !eop_q |-> beat_i.tag.width == width_q);
  EgressOwedSva: assert property (@(posedge clk_i) disable iff (!rst_ni)
    owed_q <= OwedW'(MaxOwed) && (!tracking_q || ahead_q < owed_q) && (pop -> owed_q != '0));
  EgressOrderSva: assert property (@(posedge clk_i) disable iff (!rst_ni)
    chosen_pop |-> out_data == expected);
  EgressInsideSva: assert property (@(posedge clk_i) disable iff (!rst_ni)
    !u_egress.drop_q && owed_q == before_beat_spare + beat_spare_owed
      && (!tracking_q || at_lanes || at_word_main || at_word_spare || at_beat_main || at_beat_spare));
  EgressOutHoldSva: assert property (@(posedge clk_i) disable iff (!rst_ni)
    out_valid && !out_ready_i |=> out_valid && $stable(out_data));
`endif

endmodule

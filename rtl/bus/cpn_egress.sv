`include "cpn_assert.svh"

module cpn_egress
  import cpn_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input  beat_t beat_i,
    input  logic  beat_valid_i,
    output logic  beat_ready_o,

    output logic [WordW-1:0] out_data_o,
    output logic             out_valid_o,
    input  logic             out_ready_i
);

  typedef struct packed {
    width_e           width;
    logic [WordW-1:0] data;
  } lane_word_t;

  logic enable_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      enable_q <= 1'b0;
    end else begin
      enable_q <= 1'b1;
    end
  end

  // input boundary
  beat_t beat;
  logic  beat_valid;
  logic  beat_pop_ready;
  logic  in_ready;

  cpn_skid #(
      .T(beat_t)
  ) u_in_skid (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_data_i  (beat_i),
      .in_valid_i (beat_valid_i && enable_q),
      .in_ready_o (in_ready),
      .out_data_o (beat),
      .out_valid_o(beat_valid),
      .out_ready_i(beat_pop_ready)
  );

  assign beat_ready_o = in_ready && enable_q;

  // packet filter
  logic word_in_ready;
  logic in_packet_q;
  logic drop_q;
  logic data_packet_q;
  logic drop_start;
  logic drop;
  logic data_packet;
  logic take;
  logic forward;

  assign drop_start = beat.tag.launched ||
                      (beat.tag.kind == BeatHeader && beat.tag.verdict == VerdictStale);
  assign drop = in_packet_q ? drop_q : drop_start;
  assign data_packet = (beat.tag.kind == BeatHeader) ? (beat.data[WordW-1-:3] == PktData) :
                                                       data_packet_q;
  assign beat_pop_ready = word_in_ready || drop;
  assign take = beat_valid && beat_pop_ready;
  assign forward = take && !drop;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_packet_q <= 1'b0;
      drop_q <= 1'b0;
      data_packet_q <= 1'b0;
    end else if (take) begin
      in_packet_q <= !beat.tag.eop;
      drop_q <= drop;
      data_packet_q <= data_packet;
    end
  end

  // frame crc over the words sent
  logic [WordW-1:0] crc_q;
  logic [WordW-1:0] crc_in;
  logic [WordW-1:0] crc_next;
  logic [WordW-1:0] crc_word;
  logic             crc_replace;

  assign crc_in = beat.tag.sof ? CrcInit : crc_q;

  cpn_crc32 u_crc (
      .crc_i (crc_in),
      .word_i(beat.data),
      .crc_o (crc_next)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      crc_q <= CrcInit;
    end else if (forward && beat.tag.kind == BeatPayload) begin
      crc_q <= crc_next;
    end
  end

  // A frame that failed the ingress check leaves with its recomputed CRC
  // inverted, so a receiver still sees it as bad.
  assign crc_replace = beat.tag.kind == BeatCrc && data_packet;
  assign crc_word = crc_q ^ CrcXorOut ^ {WordW{!beat.tag.crc_ok}};

  // word boundary
  lane_word_t word_in;
  lane_word_t word;
  logic       word_valid;
  logic       word_ready;

  always_comb begin
    word_in.width = beat.tag.width;
    word_in.data  = crc_replace ? crc_word : beat.data;
  end

  cpn_skid #(
      .T(lane_word_t)
  ) u_word_skid (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_data_i  (word_in),
      .in_valid_i (beat_valid && !drop),
      .in_ready_o (word_in_ready),
      .out_data_o (word),
      .out_valid_o(word_valid),
      .out_ready_i(word_ready)
  );

  // lane serializer
  localparam int unsigned ByteW = 8;
  localparam int unsigned RestW = WordW - ByteW;
  localparam int unsigned LeftW = 2;

  logic   [WordW-1:0] lanes_q;
  logic               lanes_valid_q;
  logic   [RestW-1:0] rest_q;
  logic   [LeftW-1:0] left_q;
  width_e             width_q;
  logic               lanes_free;

  assign lanes_free = !lanes_valid_q || out_ready_i;
  assign word_ready = lanes_free && (left_q == '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lanes_q <= '0;
      lanes_valid_q <= 1'b0;
      rest_q <= '0;
      left_q <= '0;
      width_q <= Width32;
    end else if (lanes_free) begin
      if (left_q != '0) begin
        left_q <= left_q - 1'b1;
        if (width_q == Width8) begin
          lanes_q <= WordW'(rest_q[ByteW-1:0]);
          rest_q  <= rest_q >> ByteW;
        end else begin
          lanes_q <= WordW'(rest_q[2*ByteW-1:0]);
          rest_q  <= rest_q >> (2 * ByteW);
        end
      end else if (word_valid) begin
        lanes_valid_q <= 1'b1;
        width_q <= word.width;
        unique case (word.width)
          Width8: begin
            lanes_q <= WordW'(word.data[ByteW-1:0]);
            rest_q  <= word.data[WordW-1:ByteW];
            left_q  <= LeftW'(3);
          end
          Width16: begin
            lanes_q <= WordW'(word.data[2*ByteW-1:0]);
            rest_q  <= RestW'(word.data[WordW-1:2*ByteW]);
            left_q  <= LeftW'(1);
          end
          default: begin
            lanes_q <= word.data;
            rest_q  <= '0;
            left_q  <= '0;
          end
        endcase
      end else begin
        lanes_valid_q <= 1'b0;
      end
    end
  end

  assign out_data_o  = lanes_q;
  assign out_valid_o = lanes_valid_q;

  // handshakes
  logic beat_stalled;

  assign beat_stalled = beat_valid_i && !beat_ready_o && enable_q;

  `CPN_ASSERT(EgressNoTransferInReset, !rst_ni |-> !out_valid_o && !beat_ready_o, clk_i, 1'b1)
  `CPN_ASSERT(EgressOutHold, out_valid_o && !out_ready_i |=> out_valid_o && $stable(out_data_o),
              clk_i, rst_ni)
  `CPN_ASSERT(EgressInHold, beat_stalled |=> beat_valid_i && $stable(beat_i), clk_i, rst_ni)

  // internal invariants
  logic upper_lanes_zero;
  logic [WordW-1:0] crc_serial;

  always_comb begin
    unique case (width_q)
      Width8:  upper_lanes_zero = (lanes_q[WordW-1:ByteW] == '0);
      Width16: upper_lanes_zero = (lanes_q[WordW-1:2*ByteW] == '0);
      default: upper_lanes_zero = 1'b1;
    endcase
  end

  assign crc_serial = crc32_word(crc_in, beat.data);

  `CPN_ASSERT(EgressForwardRoom, forward |-> word_in_ready, clk_i, rst_ni)
  `CPN_ASSERT(EgressWidthLegal, beat_valid |-> beat.tag.width != WidthRsvd, clk_i, rst_ni)
  `CPN_ASSERT(EgressUpperLanes, out_valid_o |-> upper_lanes_zero, clk_i, rst_ni)
  `CPN_ASSERT(EgressLeftRange,
              (width_q == Width32 -> left_q == '0) && (width_q == Width16 -> left_q <= LeftW'(1)),
              clk_i, rst_ni)
  `CPN_ASSERT(EgressLeftNeedsValid, left_q != '0 |-> lanes_valid_q, clk_i, rst_ni)
  `CPN_ASSERT(EgressCrcStep, forward && beat.tag.kind == BeatPayload |-> crc_next == crc_serial,
              clk_i, rst_ni)
  `CPN_ASSERT(EgressSyncUnchanged,
              forward && beat.tag.kind == BeatSync |-> word_in.data == SyncWord, clk_i, rst_ni)

endmodule

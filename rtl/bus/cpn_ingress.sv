`include "cpn_assert.svh"

module cpn_ingress
  import cpn_pkg::*;
#(
    parameter int unsigned NumCores = 16
) (
    input logic clk_i,
    input logic rst_ni,

    input width_e width_i,

    input  logic [WordW-1:0] in_data_i,
    input  logic             in_valid_i,
    output logic             in_ready_o,

    output beat_t beat_o,
    output logic  beat_valid_o,
    input  logic  beat_ready_i,

    // launched packets
    input  logic  hold_i,
    input  beat_t insert_i,
    input  logic  insert_valid_i,
    output logic  insert_ready_o,
    output logic  between_o,
    output logic  drained_o,

    output logic        synced_o,
    output stream_evt_t evt_o
);

  // The whole pipeline moves in step and stops only when the output skid
  // buffer is full. The skid ready is a register, so the stall is too. While a
  // launch holds the stream, the port and the framer input stop and the stages
  // behind the framer keep moving.
  logic advance;
  logic stream_advance;
  logic out_ready;

  assign advance = out_ready;
  assign stream_advance = advance && !hold_i;

  // port register
  logic             enable_q;
  logic [WordW-1:0] lanes_q;
  logic             lanes_valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      enable_q <= 1'b0;
      lanes_q <= '0;
      lanes_valid_q <= 1'b0;
    end else begin
      enable_q <= 1'b1;
      if (stream_advance) begin
        lanes_valid_q <= in_valid_i && enable_q;
        if (in_valid_i && enable_q) begin
          lanes_q <= in_data_i;
        end
      end
    end
  end

  assign in_ready_o = enable_q && stream_advance;

  // lanes to words and framing
  logic               take;
  logic               synced;
  logic               boundary;
  logic               width_boundary;
  logic   [WordW-1:0] word;
  logic               word_done;
  width_e             word_width;
  logic               header_error;
  beat_t              framed_beat;
  logic               framed_valid;

  assign take = lanes_valid_q && stream_advance;

  // A transfer held in the port register during a stall was accepted at the
  // old width and may start a packet, so the width changes only once it is
  // taken.
  assign width_boundary = boundary && (take || !lanes_valid_q);

  cpn_gearbox u_gearbox (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .width_i    (width_i),
      .lanes_i    (lanes_q),
      .take_i     (take),
      .synced_i   (synced),
      .boundary_i (width_boundary),
      .word_o     (word),
      .word_done_o(word_done),
      .width_o    (word_width)
  );

  cpn_framer u_framer (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .advance_i     (advance),
      .word_i        (word),
      .word_done_i   (word_done),
      .width_i       (word_width),
      .insert_i      (insert_i),
      .insert_valid_i(insert_valid_i),
      .synced_o      (synced),
      .boundary_o    (boundary),
      .between_o     (between_o),
      .header_error_o(header_error),
      .beat_o        (framed_beat),
      .beat_valid_o  (framed_valid)
  );

  assign synced_o = synced;
  assign insert_ready_o = advance;

  // frame and packet crc
  logic             crc_restart;
  logic             crc_covered;
  logic [WordW-1:0] crc_in;
  logic [WordW-1:0] crc_next;
  logic [WordW-1:0] crc_q;
  logic             crc_match;
  logic             header_config;
  logic             packet_config_q;
  logic             packet_config;

  assign header_config = framed_beat.tag.kind == BeatHeader &&
                         framed_beat.data[WordW-1-:3] == PktConfig;
  assign crc_restart = framed_beat.tag.kind == BeatHeader ||
                       (framed_beat.tag.kind == BeatPayload && framed_beat.tag.sof);
  assign crc_covered = header_config || framed_beat.tag.kind == BeatConfig ||
                       framed_beat.tag.kind == BeatPayload;
  assign crc_in = crc_restart ? CrcInit : crc_q;
  assign crc_match = ((crc_q ^ CrcXorOut) == framed_beat.data);
  assign packet_config = (framed_beat.tag.kind == BeatHeader) ? header_config : packet_config_q;

  cpn_crc32 u_crc (
      .crc_i (crc_in),
      .word_i(framed_beat.data),
      .crc_o (crc_next)
  );

  beat_t checked_beat_q;
  logic  checked_valid_q;
  logic  checked_config_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      crc_q <= CrcInit;
      packet_config_q <= 1'b0;
      checked_beat_q <= '0;
      checked_valid_q <= 1'b0;
      checked_config_q <= 1'b0;
    end else if (advance) begin
      if (framed_valid && crc_covered) begin
        crc_q <= crc_next;
      end
      if (framed_valid && framed_beat.tag.kind == BeatHeader) begin
        packet_config_q <= header_config;
      end
      checked_valid_q <= framed_valid;
      if (framed_valid) begin
        checked_beat_q <= framed_beat;
        checked_beat_q.tag.crc_ok <= (framed_beat.tag.kind == BeatCrc) && crc_match;
        checked_config_q <= packet_config;
      end
    end
  end

  // config content
  logic content_ok;

  cpn_cfg_check #(
      .NumCores(NumCores)
  ) u_cfg_check (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .advance_i   (advance),
      .beat_i      (framed_beat),
      .valid_i     (framed_valid),
      .content_ok_o(content_ok)
  );

  // verdicts
  logic  crc_beat;
  logic  config_accept;
  beat_t out_beat_q;
  logic  out_valid_q;

  assign crc_beat = checked_valid_q && checked_beat_q.tag.kind == BeatCrc;
  assign config_accept = checked_beat_q.tag.crc_ok && content_ok;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_beat_q  <= '0;
      out_valid_q <= 1'b0;
    end else if (advance) begin
      out_valid_q <= checked_valid_q;
      if (checked_valid_q) begin
        out_beat_q <= checked_beat_q;
        out_beat_q.tag.cfg_ok <= crc_beat && checked_config_q && config_accept;
      end
    end
  end

  // events
  stream_evt_t evt_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      evt_q <= '0;
    end else begin
      evt_q <= '0;
      evt_q.header <= header_error;
      evt_q.crc <= advance && crc_beat && !checked_config_q && !checked_beat_q.tag.crc_ok;
      evt_q.cfg_reject <= advance && crc_beat && checked_config_q && !config_accept;
    end
  end

  assign evt_o = evt_q;

  // output boundary
  cpn_skid #(
      .T(beat_t)
  ) u_out_skid (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_data_i  (out_beat_q),
      .in_valid_i (out_valid_q),
      .in_ready_o (out_ready),
      .out_data_o (beat_o),
      .out_valid_o(beat_valid_o),
      .out_ready_i(beat_ready_i)
  );

  assign drained_o = !framed_valid && !checked_valid_q && !out_valid_q && !beat_valid_o;

  // handshakes
  `CPN_ASSERT(IngressNoReadyInReset, !rst_ni |-> !in_ready_o, clk_i, 1'b1)
  `CPN_ASSERT(IngressNoValidInReset, !rst_ni |-> !beat_valid_o, clk_i, 1'b1)
  `CPN_ASSERT(IngressOutHold, beat_valid_o && !beat_ready_i |=> beat_valid_o && $stable(beat_o),
              clk_i, rst_ni)

  // beats leaving
  beat_tag_t out_tag;

  assign out_tag = beat_o.tag;

  `CPN_ASSERT(IngressInsertHeld, insert_valid_i |-> hold_i, clk_i, rst_ni)
  `CPN_ASSERT(
      IngressLaunchedKinds,
      beat_valid_o && out_tag.launched |-> out_tag.kind inside {BeatHeader, BeatConfig, BeatCrc},
      clk_i, rst_ni)
  `CPN_ASSERT(IngressNoVerdict, beat_valid_o |-> out_tag.verdict == VerdictNone, clk_i, rst_ni)
  `CPN_ASSERT(IngressWidthLegal, beat_valid_o |-> out_tag.width != WidthRsvd, clk_i, rst_ni)
  `CPN_ASSERT(IngressEopKinds,
              beat_valid_o && out_tag.eop |-> out_tag.kind inside {BeatSync, BeatHeader, BeatCrc},
              clk_i, rst_ni)
  `CPN_ASSERT(IngressVerdictOnCrc,
              beat_valid_o && (out_tag.crc_ok || out_tag.cfg_ok) |-> out_tag.kind == BeatCrc,
              clk_i, rst_ni)
  `CPN_ASSERT(IngressResyncOnSync,
              beat_valid_o && out_tag.resync |-> out_tag.kind == BeatSync && !out_tag.launched,
              clk_i, rst_ni)
  `CPN_ASSERT(IngressFrameFlags,
              beat_valid_o && (out_tag.sof || out_tag.eof) |-> out_tag.kind == BeatPayload, clk_i,
              rst_ni)

  // crc step against the bit-serial definition
  logic [WordW-1:0] crc_serial;

  assign crc_serial = crc32_word(crc_in, framed_beat.data);

  `CPN_ASSERT(IngressCrcStep, framed_valid && crc_covered |-> crc_next == crc_serial, clk_i, rst_ni)

endmodule

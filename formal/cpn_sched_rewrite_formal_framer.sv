// Framer of one side of the rewriter, from the headers of that side alone.
// It names the kind of the word offered and the good CRC for a CRC word. The
// CRC step is the network's own, because the checks are about which CRC is
// sent and not about the polynomial.
module cpn_sched_rewrite_formal_framer
  import cpn_pkg::*;
(
  input  logic             clk_i,
  input  logic             rst_ni,
  input  logic             clear_i,
  input  logic             fire_i,
  input  logic [WordW-1:0] data_i,

  output beat_kind_e       kind_o,
  output logic             record_o,
  output logic             data_crc_o,
  output logic [WordW-1:0] good_crc_o,
  output logic             at_header_o,
  output logic             at_global_o,
  output logic             at_crc_o
);

  localparam int unsigned TypeLsb = 29;
  localparam int unsigned RecordsLsb = 20;
  localparam int unsigned FrameLenLsb = 16;

  typedef enum logic [2:0] {
    PartIdle,
    PartGlobal,
    PartRecord,
    PartCfgCrc,
    PartPayload,
    PartDataCrc
  } part_e;

  part_e                   part_q;
  logic [RecordCountW-1:0] records_q;
  logic [FrameLenW-1:0]    words_q;
  logic [FrameLenW-1:0]    len_q;
  logic [FrameCountW-1:0]  frames_q;
  logic                    sof_q;
  logic [WordW-1:0]        crc_q;
  pkt_type_e               data_type;
  logic                    crc_restart;
  logic [WordW-1:0]        crc_next;

  assign data_type = pkt_type_e'(data_i[WordW-1:TypeLsb]);
  assign crc_restart = (part_q == PartIdle) || (part_q == PartPayload && sof_q);

  cpn_crc32 u_crc (
    .crc_i (crc_restart ? CrcInit : crc_q),
    .word_i(data_i),
    .crc_o (crc_next)
  );

  always_comb begin
    record_o = 1'b0;
    data_crc_o = 1'b0;
    unique case (part_q)
      PartIdle:    kind_o = (data_i == SyncWord) ? BeatSync : BeatHeader;
      PartGlobal:  kind_o = BeatConfig;
      PartRecord: begin
        kind_o = BeatConfig;
        record_o = 1'b1;
      end
      PartPayload: kind_o = BeatPayload;
      PartDataCrc: begin
        kind_o = BeatCrc;
        data_crc_o = 1'b1;
      end
      default:     kind_o = BeatCrc;
    endcase
  end

  assign good_crc_o = ~crc_q;
  assign at_header_o = (part_q == PartIdle);
  assign at_global_o = (part_q == PartGlobal);
  assign at_crc_o = (part_q == PartCfgCrc) || (part_q == PartDataCrc);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      part_q <= PartIdle;
      records_q <= '0;
      words_q <= '0;
      len_q <= '0;
      frames_q <= '0;
      sof_q <= 1'b0;
      crc_q <= CrcInit;
    end else if (clear_i) begin
      part_q <= PartIdle;
    end else if (fire_i) begin
      unique case (part_q)
        PartIdle: begin
          if (data_i != SyncWord) begin
            crc_q <= crc_next;
            if (data_type == PktConfig) begin
              part_q <= PartGlobal;
              records_q <= data_i[RecordsLsb+:RecordCountW];
            end else if (data_type == PktData && data_i[CheckW+:FrameCountW] != '0) begin
              part_q <= PartPayload;
              words_q <= data_i[FrameLenLsb+:FrameLenW];
              len_q <= data_i[FrameLenLsb+:FrameLenW];
              frames_q <= data_i[CheckW+:FrameCountW] - 1'b1;
              sof_q <= 1'b1;
            end
          end
        end
        PartGlobal: begin
          crc_q <= crc_next;
          part_q <= (records_q == '0) ? PartCfgCrc : PartRecord;
        end
        PartRecord: begin
          crc_q <= crc_next;
          records_q <= records_q - 1'b1;
          if (records_q == RecordCountW'(1)) begin
            part_q <= PartCfgCrc;
          end
        end
        PartCfgCrc: part_q <= PartIdle;
        PartPayload: begin
          crc_q <= crc_next;
          sof_q <= 1'b0;
          words_q <= words_q - 1'b1;
          if (words_q == '0) begin
            part_q <= PartDataCrc;
          end
        end
        default: begin
          if (frames_q == '0) begin
            part_q <= PartIdle;
          end else begin
            part_q <= PartPayload;
            words_q <= len_q;
            frames_q <= frames_q - 1'b1;
            sof_q <= 1'b1;
          end
        end
      endcase
    end
  end

endmodule

// Interface checks of the rewriter, bound into every instance. Both streams
// are framed from their own headers. Output word j of an operation stands for
// image word j until the first failing image word, and the checks below say
// which fields may differ and what the filler must be after that word.
module cpn_sched_rewrite_sva
  import cpn_pkg::*;
  import cpn_sched_pkg::*;
(
  input logic               clk_i,
  input logic               rst_ni,
  input logic               start_i,
  input logic [TileIdW-1:0] tile_i,
  input logic               cmd_valid_i,
  input rw_cmd_t            cmd_i,
  input logic               cmd_ready_o,
  input logic               word_valid_i,
  input dma_word_t          word_i,
  input logic               word_ready_o,
  input logic [WordW-1:0]   out_data_o,
  input logic               out_valid_o,
  input logic               out_ready_i
);

  localparam int unsigned TypeLsb = 29;
  localparam int unsigned EpochLsb = 25;
  localparam int unsigned SourceBit = 28;
  localparam int unsigned NodeLsb = 27;
  localparam int unsigned RecordsLsb = 20;

  typedef enum logic [1:0] {
    FailNone,
    FailDrop,
    FailKeep,
    FailFill
  } fail_e;

  typedef struct packed {
    logic [WordW-1:0] data;
    beat_kind_e       kind;
    logic             record;
  } image_word_t;

  logic op_start;
  logic stream_op;
  logic take;
  logic out_fire;

  assign op_start = cmd_valid_i && cmd_ready_o;
  assign take = word_valid_i && word_ready_o;
  assign out_fire = out_valid_o && out_ready_i;

  beat_kind_e       in_kind;
  logic             in_record;
  logic             in_data_crc;
  logic [WordW-1:0] in_good_crc;
  beat_kind_e       out_kind;
  logic             out_record;
  logic             out_data_crc;
  logic [WordW-1:0] out_good_crc;

  cpn_sched_rewrite_formal_framer u_in_framer (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .clear_i   (op_start),
    .fire_i    (take),
    .data_i    (word_i.data),
    .kind_o    (in_kind),
    .record_o  (in_record),
    .data_crc_o (in_data_crc),
    .good_crc_o (in_good_crc),
    .at_header_o(),
    .at_global_o(),
    .at_crc_o   ()
  );

  cpn_sched_rewrite_formal_framer u_out_framer (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .clear_i   (1'b0),
    .fire_i    (out_fire),
    .data_i    (out_data_o),
    .kind_o    (out_kind),
    .record_o  (out_record),
    .data_crc_o (out_data_crc),
    .good_crc_o (out_good_crc),
    .at_header_o(),
    .at_global_o(),
    .at_crc_o   ()
  );

  // run and operation state
  logic [TileIdW-1:0] tile_q;
  logic               retarget_q;
  logic               stream_q;
  logic [EpochW-1:0]  map_key_q[2];
  logic [1:0]         map_valid_q;
  logic               map_newest_q;
  image_word_t        image[$];
  int unsigned        out_count;
  fail_e              fail_q;
  int unsigned        fail_at_q;
  fail_e              in_fail;

  // how the image word offered now would fail
  always_comb begin
    pkt_type_e word_type;
    logic      map_hit;
    word_type = pkt_type_e'(word_i.data[WordW-1:TypeLsb]);
    map_hit = (map_valid_q[0] && map_key_q[0] == word_i.data[EpochLsb+:EpochW]) ||
              (map_valid_q[1] && map_key_q[1] == word_i.data[EpochLsb+:EpochW]);
    in_fail = FailNone;
    if (word_i.resp == AxiRespSlvErr || word_i.resp == AxiRespDecErr) begin
      in_fail = (in_kind == BeatSync || in_kind == BeatHeader) ? FailDrop : FailFill;
    end else if (in_kind == BeatHeader) begin
      if (header_check(word_i.data[WordW-1:CheckW]) != word_i.data[CheckW-1:0] ||
          (word_type != PktConfig && word_type != PktData) ||
          (word_type == PktConfig && (word_i.data[SourceBit] ||
                                      word_i.data[RecordsLsb+:RecordCountW] > 1)) ||
          (word_type == PktData && !map_hit)) begin
        in_fail = FailDrop;
      end
    end else if (in_kind == BeatConfig && !in_record && word_i.data[WordW-1:16] != '0) begin
      in_fail = FailFill;
    end else if (in_record && !retarget_q && word_i.data[WordW-1:NodeLsb] != tile_q) begin
      in_fail = FailFill;
    end else if (in_kind == BeatCrc && word_i.data != in_good_crc) begin
      in_fail = in_data_crc ? FailKeep : FailFill;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tile_q <= '0;
      retarget_q <= 1'b0;
      stream_q <= 1'b0;
      map_valid_q <= '0;
      map_newest_q <= 1'b0;
      image.delete();
      out_count <= 0;
      fail_q <= FailNone;
      fail_at_q <= 0;
    end else begin
      if (start_i) begin
        tile_q <= tile_i;
        map_valid_q <= '0;
      end
      if (op_start) begin
        retarget_q <= cmd_i.retarget;
        stream_q <= (cmd_i.op == RwOpStream);
        image.delete();
        out_count <= 0;
        fail_q <= FailNone;
      end else begin
        if (take) begin
          if (fail_q == FailNone && in_fail != FailNone) begin
            fail_q <= in_fail;
            fail_at_q <= image.size();
          end
          image.push_back('{data: word_i.data, kind: in_kind, record: in_record});
          if (fail_q == FailNone && in_fail == FailNone && in_kind == BeatHeader &&
              word_i.data[WordW-1:TypeLsb] == PktConfig) begin
            map_key_q[!map_newest_q] <= word_i.data[EpochLsb+:EpochW];
            map_valid_q[!map_newest_q] <= 1'b1;
            map_newest_q <= !map_newest_q;
          end
        end
        if (out_fire) begin
          out_count <= out_count + 1;
        end
      end
    end
  end

  // the image word for this output word, or filler
  logic        from_image;
  logic        failed_here;
  logic        past_drop;
  image_word_t source;

  always_comb begin
    failed_here = (fail_q != FailNone) && (out_count == fail_at_q);
    past_drop = (fail_q == FailDrop) && (out_count >= fail_at_q);
    from_image = stream_q && (out_count < image.size()) &&
                 ((fail_q == FailNone) || (out_count < fail_at_q) ||
                  (failed_here && fail_q == FailKeep));
    source = from_image ? image[out_count] : '0;
  end

  logic header_kept;
  logic record_kept;

  assign header_kept = out_data_o[WordW-1:TypeLsb] == source.data[WordW-1:TypeLsb] &&
                       !out_data_o[SourceBit] &&
                       out_data_o[EpochLsb-1:CheckW] == source.data[EpochLsb-1:CheckW] &&
                       out_data_o[CheckW-1:0] == header_check(out_data_o[WordW-1:CheckW]);
  assign record_kept = out_data_o[NodeLsb-1:0] == source.data[NodeLsb-1:0] &&
                       out_data_o[WordW-1:NodeLsb] ==
                       (retarget_q ? tile_q : source.data[WordW-1:NodeLsb]);

  // structure and unchanged fields
  RwNoWordAfterDrop: assert property (@(posedge clk_i) disable iff (!rst_ni)
    stream_q && out_fire |-> !past_drop);
  RwKindKept: assert property (@(posedge clk_i) disable iff (!rst_ni)
    out_fire && from_image |-> out_kind == source.kind && out_record == source.record);
  RwWordKept: assert property (@(posedge clk_i) disable iff (!rst_ni)
    out_fire && from_image &&
    (source.kind inside {BeatSync, BeatPayload} || (source.kind == BeatConfig && !source.record) ||
     (source.kind == BeatCrc && out_data_crc)) |-> out_data_o == source.data);
  RwHeaderKept: assert property (@(posedge clk_i) disable iff (!rst_ni)
    out_fire && from_image && source.kind == BeatHeader |-> header_kept);
  RwRecordKept: assert property (@(posedge clk_i) disable iff (!rst_ni)
    out_fire && from_image && source.record |-> record_kept)
    else $error("word %0d: out %h, image %h, retarget %0d, tile %0d, failure %0d at %0d",
                out_count, out_data_o, source.data, retarget_q, tile_q, fail_q, fail_at_q);

  // filler and stored checks
  RwFillerZero: assert property (@(posedge clk_i) disable iff (!rst_ni)
    stream_q && out_fire && !from_image && out_kind != BeatCrc |->
      out_data_o == '0 && out_kind != BeatSync && out_kind != BeatHeader);
  RwFillerCrcInverted: assert property (@(posedge clk_i) disable iff (!rst_ni)
    stream_q && out_fire && !from_image && out_kind == BeatCrc |-> out_data_o == ~out_good_crc);
  RwCrcGoodOnlyIfStoredGood: assert property (@(posedge clk_i) disable iff (!rst_ni)
    stream_q && out_fire && out_kind == BeatCrc |->
      (out_data_o == out_good_crc) == (from_image && !failed_here))
    else $error("word %0d of %0d, failure %0d at %0d, from image %0d, out %h, good crc %h",
                out_count, image.size(), fail_q, fail_at_q, from_image, out_data_o, out_good_crc);

endmodule

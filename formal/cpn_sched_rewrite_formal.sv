// Images are short and their headers valid by assumption, so no word is
// dropped and output word j stands for image word j. The errors left free are
// a global word with bits 31:16 set, a record for another tile, a stored
// CONFIG CRC and a stored frame CRC that fail, an abort and an image that ends
// inside a packet. The image words are built from a few free fields: a header
// from its type, epoch and sizes, a global, record or payload word from the
// bits of FreeMask over Pattern, and a CRC word from a whole free word. A
// global word keeps the upper half of Pattern only when its bit 27 is set. This keeps the check codes and CRCs
// small enough for the solver.
module cpn_sched_rewrite_formal
  import cpn_pkg::*;
  import cpn_sched_pkg::*;
#(
  parameter int unsigned MaxWords = 10,
  parameter int unsigned MaxFrames = 2,
  parameter bit FullFlow = 1'b0,
  parameter bit SecondRun = 1'b0,
  parameter logic [31:0] FreeMask = 32'h0800_0001,
  parameter logic [31:0] Pattern = 32'h05A5_A5A0,
  localparam int unsigned CountW = 5
) (
  input logic                  clk_i,
  input logic                  rst_ni,

  input logic                  start_i,
  input logic [TileIdW-1:0]    tile_i,
  input logic [RunNumberW-1:0] run_i,
  input logic [WordW-1:0]      epoch_i,
  input logic                  cmd_valid_i,
  input logic                  cmd_retarget_i,
  input logic [DmaLenW-1:0]    cmd_length_i,
  input logic [FlashAddrW-1:0] cmd_base_i,
  input logic                  abort_i,
  input logic                  word_valid_i,
  input logic [WordW-1:0]      word_free_i,
  input logic                  header_sync_i,
  input logic                  header_config_i,
  input logic [2:0]            header_epoch_i,
  input logic                  header_records_i,
  input logic                  header_len_i,
  input logic [1:0]            header_frames_i,
  input logic                  word_last_i,
  input logic                  out_ready_i,

  input logic [CountW-1:0]     track_i
);

  localparam int unsigned TypeLsb = 29;
  localparam int unsigned EpochLsb = 25;
  localparam int unsigned SourceBit = 28;
  localparam int unsigned NodeLsb = 27;
  localparam int unsigned RecordsLsb = 20;
  localparam int unsigned FrameLenLsb = 16;

  rw_cmd_t          cmd;
  logic             cmd_ready;
  logic             done;
  rw_status_t       status;
  dma_word_t        word;
  logic             word_ready;
  logic [WordW-1:0] out_data;
  logic             out_valid;
  pkt_count_t       sent;

  // image word offered
  logic              cfg_seen_q;
  logic [EpochW-1:0] cfg_epoch_q;
  logic [WordW-1:0] word_data_i;
  logic [WordW-1:0] header_word;
  logic [WordW-1:0] header_fields;
  logic             in_at_header;
  logic             in_at_global;
  logic             in_at_crc;

  always_comb begin
    header_fields = '0;
    if (header_config_i) begin
      header_fields[WordW-1:TypeLsb] = PktConfig;
      header_fields[EpochLsb+:3] = header_epoch_i;
      header_fields[RecordsLsb] = header_records_i;
    end else begin
      header_fields[WordW-1:TypeLsb] = PktData;
      header_fields[EpochLsb+:EpochW] = cfg_epoch_q;
      header_fields[FrameLenLsb] = header_len_i;
      header_fields[CheckW+:2] = header_frames_i;
    end
    header_word = {header_fields[WordW-1:CheckW], header_check(header_fields[WordW-1:CheckW])};
  end

  always_comb begin
    if (in_at_header) begin
      word_data_i = header_sync_i ? SyncWord : header_word;
    end else if (in_at_crc) begin
      word_data_i = word_free_i;
    end else if (in_at_global && !word_free_i[NodeLsb]) begin
      word_data_i = ((Pattern & ~FreeMask) | (word_free_i & FreeMask)) & 32'h0000_FFFF;
    end else begin
      word_data_i = (Pattern & ~FreeMask) | (word_free_i & FreeMask);
    end
  end

  assign cmd = '{op: RwOpStream, retarget: cmd_retarget_i, length: cmd_length_i, base: cmd_base_i};
  assign word = '{resp: AxiRespOkay, last: word_last_i, data: word_data_i};

  cpn_sched_rewrite u_rewrite (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .start_i     (start_i),
    .tile_i      (tile_i),
    .run_i       (run_i),
    .epoch_i     (epoch_i),
    .cmd_valid_i (cmd_valid_i),
    .cmd_i       (cmd),
    .cmd_ready_o (cmd_ready),
    .abort_i     (abort_i),
    .done_o      (done),
    .status_o    (status),
    .word_valid_i(word_valid_i),
    .word_i      (word),
    .word_ready_o(word_ready),
    .out_data_o  (out_data),
    .out_valid_o (out_valid),
    .out_ready_i (out_ready_i),
    .sent_o      (sent)
  );

  logic op_start;
  logic take;
  logic out_fire;

  assign op_start = cmd_valid_i && cmd_ready;
  assign take = word_valid_i && word_ready;
  assign out_fire = out_valid && out_ready_i;

  // both sides framed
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
    .data_i    (word_data_i),
    .kind_o    (in_kind),
    .record_o  (in_record),
    .data_crc_o(in_data_crc),
    .good_crc_o(in_good_crc),
    .at_header_o(in_at_header),
    .at_global_o(in_at_global),
    .at_crc_o  (in_at_crc)
  );

  cpn_sched_rewrite_formal_framer u_out_framer (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .clear_i   (1'b0),
    .fire_i    (out_fire),
    .data_i    (out_data),
    .kind_o    (out_kind),
    .record_o  (out_record),
    .data_crc_o(out_data_crc),
    .good_crc_o(out_good_crc),
    .at_header_o(),
    .at_global_o(),
    .at_crc_o  ()
  );

  // run and operation
  logic [TileIdW-1:0]  tile_q;
  logic                retarget_q;
  logic [CountW-1:0]   in_count_q;
  logic [CountW-1:0]   out_count_q;
  logic                error_q;
  logic [CountW-1:0]   error_at_q;
  logic                error_kept_q;
  logic                in_error;
  logic                fill;
  logic                failed_here;

  // the first failing word: a global word with its upper half set, a record
  // for another tile or a stored crc
  assign in_error = (in_kind == BeatConfig && !in_record && word_data_i[WordW-1:16] != '0) ||
                    (in_record && !retarget_q && word_data_i[WordW-1:NodeLsb] != tile_q) ||
                    (in_kind == BeatCrc && word_data_i != in_good_crc);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tile_q <= '0;
      retarget_q <= 1'b0;
      in_count_q <= '0;
      out_count_q <= '0;
      cfg_seen_q <= 1'b0;
      cfg_epoch_q <= '0;
      error_q <= 1'b0;
      error_at_q <= '0;
      error_kept_q <= 1'b0;
    end else begin
      if (start_i) begin
        tile_q <= tile_i;
        cfg_seen_q <= 1'b0;
      end
      if (op_start) begin
        retarget_q <= cmd_retarget_i;
        in_count_q <= '0;
        out_count_q <= '0;
        error_q <= 1'b0;
      end else begin
        if (take) begin
          in_count_q <= in_count_q + 1'b1;
          if (!error_q && in_error) begin
            error_q <= 1'b1;
            error_at_q <= in_count_q;
            error_kept_q <= in_data_crc;
          end
          if (!error_q && !start_i && in_kind == BeatHeader &&
              word_data_i[WordW-1:TypeLsb] == PktConfig) begin
            cfg_seen_q <= 1'b1;
            cfg_epoch_q <= word_data_i[EpochLsb+:EpochW];
          end
        end
        if (out_fire) begin
          out_count_q <= out_count_q + 1'b1;
        end
      end
    end
  end

  // Output word j is filler once the image has no word j, or from the first
  // failing word on. A failing frame crc is itself sent unchanged.
  assign fill = (out_count_q >= in_count_q) ||
                (error_q && (out_count_q > error_at_q ||
                             (out_count_q == error_at_q && !error_kept_q)));

  assign failed_here = error_q && (out_count_q == error_at_q);

  // tracked image word
  logic             tracked_q;
  logic [WordW-1:0] track_data_q;
  beat_kind_e       track_kind_q;
  logic             track_record_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tracked_q <= 1'b0;
      track_data_q <= '0;
      track_kind_q <= BeatSync;
      track_record_q <= 1'b0;
    end else if (op_start) begin
      tracked_q <= 1'b0;
    end else if (take && in_count_q == track_i) begin
      tracked_q <= 1'b1;
      track_data_q <= word_data_i;
      track_kind_q <= in_kind;
      track_record_q <= in_record;
    end
  end

  logic check_track;
  logic header_kept;
  logic record_kept;

  assign check_track = out_fire && tracked_q && (out_count_q == track_i) && !fill;
  assign header_kept = out_data[WordW-1:TypeLsb] == track_data_q[WordW-1:TypeLsb] &&
                       !out_data[SourceBit] &&
                       out_data[EpochLsb-1:CheckW] == track_data_q[EpochLsb-1:CheckW] &&
                       out_data[CheckW-1:0] == header_check(out_data[WordW-1:CheckW]);
  assign record_kept = out_data[NodeLsb-1:0] == track_data_q[NodeLsb-1:0] &&
                       out_data[WordW-1:NodeLsb] ==
                       (retarget_q ? tile_q : track_data_q[WordW-1:NodeLsb]);

  // Epochs of sent CONFIG headers. A run goes on after the last epoch
  // allocated since reset, the first run after the active epoch of EPOCH,
  // and either start skips the active and pending epochs of EPOCH.
  logic       allocated_q;
  logic       second_run_q;
  logic [2:0] last_epoch_q;
  logic [2:0] next_epoch_q;
  logic [1:0] skip_valid_q;
  logic [2:0] skip_q[2];
  logic [2:0] expect_epoch;
  logic       out_config;

  always_comb begin
    expect_epoch = next_epoch_q;
    for (int n = 0; n < 2; n++) begin
      if ((skip_valid_q[0] && expect_epoch == skip_q[0]) ||
          (skip_valid_q[1] && expect_epoch == skip_q[1])) begin
        expect_epoch = expect_epoch + 3'd1;
      end
    end
  end

  assign out_config = out_fire && out_kind == BeatHeader &&
                      out_data[WordW-1:TypeLsb] == PktConfig;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      allocated_q <= 1'b0;
      second_run_q <= 1'b0;
      last_epoch_q <= '0;
      next_epoch_q <= '0;
      skip_valid_q <= '0;
      skip_q <= '{default: '0};
    end else if (start_i) begin
      second_run_q <= allocated_q;
      next_epoch_q <= (allocated_q ? last_epoch_q : epoch_i[2:0]) + 3'd1;
      skip_valid_q <= {epoch_i[12] && !epoch_i[11], epoch_i[4] && !epoch_i[3]};
      skip_q <= '{epoch_i[2:0], epoch_i[10:8]};
    end else if (out_config) begin
      allocated_q <= 1'b1;
      last_epoch_q <= expect_epoch;
      next_epoch_q <= expect_epoch + 3'd1;
    end
  end

  // previous cycle
  logic              started_q;
  logic [CountW-1:0] track_q;

  initial started_q = 1'b0;

  always @(posedge clk_i) begin
    started_q <= 1'b1;
    track_q <= track_i;
  end

  logic checked;

  assign checked = rst_ni && started_q;

`ifdef FORMAL
  // environment
  always_comb begin
    if (!started_q) begin
      assume (!rst_ni);
    end
    if (started_q) begin
      assume (track_i == track_q);
    end
    assume (!start_i || cmd_ready);
    assume (!start_i || !cmd_valid_i);
    assume (cmd_length_i <= DmaLenW'(MaxWords));
    if (FullFlow) begin
      assume (word_valid_i && out_ready_i && !abort_i);
    end
    if (word_valid_i && in_at_header && !header_sync_i) begin
      assume (header_config_i || cfg_seen_q);
      assume (header_frames_i <= 2'(MaxFrames));
    end
  end

  // checks for the proof
  always_comb begin
    if (checked && out_fire) begin
      if (fill) begin
        assert (out_kind != BeatSync && out_kind != BeatHeader);
        assert (out_kind == BeatCrc || out_data == '0);
      end
      if (out_kind == BeatCrc) begin
        assert ((out_data == out_good_crc) == !(fill || failed_here));
        if (fill) begin
          assert (out_data == ~out_good_crc);
        end
      end
    end
    if (checked && out_config) begin
      assert (out_data[EpochLsb+:EpochW] == {1'b0, expect_epoch});
    end
    if (checked && check_track) begin
      assert (out_kind == track_kind_q && out_record == track_record_q);
      if (track_kind_q == BeatHeader) begin
        assert (header_kept);
      end else if (track_record_q) begin
        assert (record_kept);
      end else if (!(track_kind_q == BeatCrc && !out_data_crc)) begin
        assert (out_data == track_data_q);
      end
    end
  end

  // reach
  always_comb begin
    if (checked) begin
      cover (check_track && track_kind_q == BeatPayload);
      cover (check_track && track_kind_q == BeatHeader);
      cover (out_fire && out_kind == BeatCrc && !fill && !failed_here);
      cover (out_fire && out_kind == BeatCrc && failed_here);
      cover (out_fire && fill && out_kind != BeatCrc);
      if (SecondRun) begin
        cover (out_config && second_run_q && skip_valid_q == 2'b11);
      end
    end
  end
`endif

endmodule

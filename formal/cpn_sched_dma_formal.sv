// Order is proved in two halves. The address channel must ask for exactly
// the beats of the request, in address order and without a gap, and the
// slave answers in order, so beat n of a request holds the words at n beats
// past its aligned start. The slave then returns a key as the word at a free
// position of the beat stream and zero elsewhere, with the key inverted on
// every other request, and a free response for the beat that holds it. The
// word handed out at place j must carry the key exactly when j, counted from
// the beat start, is that position.
module cpn_sched_dma_formal
  import cpn_pkg::WordW;
  import cpn_sched_pkg::*;
#(
  parameter int unsigned AxiDataW = 32,
  parameter int unsigned MaxWords = 24,
  parameter bit Aborts = 1'b1,
  parameter bit CheckWords = 1'b1,
  parameter logic [WordW-1:0] Key = 32'hC33C_A55A,
  localparam int unsigned PlaceW = 8
) (
  input logic                  clk_i,
  input logic                  rst_ni,

  input logic                  req_valid_i,
  input logic [FlashAddrW-1:0] req_addr_i,
  input logic [DmaLenW-1:0]    req_words_i,
  input logic                  abort_i,
  input logic                  word_ready_i,
  input logic                  arready_i,
  input logic                  rvalid_i,

  input logic [PlaceW-1:0]     track_i,
  input logic [1:0]            resp_key_i
);

  localparam int unsigned WordsPerBeat = AxiDataW / WordW;
  localparam int unsigned BeatBytes = AxiDataW / 8;
  localparam int unsigned BeatShift = $clog2(BeatBytes);
  localparam int unsigned HalfW = $clog2(WordsPerBeat) + 1;
  localparam int unsigned SlotW = $clog2(MaxOutstanding);
  localparam int unsigned QueueW = $clog2(MaxOutstanding) + 2;
  localparam int unsigned BeatsW = DmaLenW + 1;

  dma_req_t              req;
  logic                  req_ready;
  logic                  idle;
  logic                  word_valid;
  dma_word_t             word;
  logic [FlashAddrW-1:0] araddr;
  logic [7:0]            arlen;
  logic [2:0]            arsize;
  logic [1:0]            arburst;
  logic                  arvalid;
  logic [AxiDataW-1:0]   rdata;
  logic [1:0]            rresp;
  logic                  rlast;
  logic                  rready;

  assign req = '{addr: req_addr_i, words: req_words_i};

  cpn_sched_dma #(
    .AxiDataW(AxiDataW)
  ) u_dma (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .req_valid_i (req_valid_i),
    .req_i       (req),
    .req_ready_o (req_ready),
    .abort_i     (abort_i),
    .idle_o      (idle),
    .word_valid_o(word_valid),
    .word_o      (word),
    .word_ready_i(word_ready_i),
    .araddr_o    (araddr),
    .arlen_o     (arlen),
    .arsize_o    (arsize),
    .arburst_o   (arburst),
    .arvalid_o   (arvalid),
    .arready_i   (arready_i),
    .rdata_i     (rdata),
    .rresp_i     (rresp),
    .rlast_i     (rlast),
    .rvalid_i    (rvalid_i),
    .rready_o    (rready)
  );

  // slave: burst lengths taken, in order
  logic [MaxOutstanding-1:0][3:0] burst_len_q;
  logic [SlotW-1:0]               burst_wr_q;
  logic [SlotW-1:0]               burst_rd_q;
  logic [QueueW-1:0]              bursts_q;
  logic [3:0]                     beat_q;
  logic                           ar_fire;
  logic                           r_fire;
  logic                           r_done;

  assign ar_fire = arvalid && arready_i;
  assign r_fire = rvalid_i && rready;
  assign r_done = r_fire && rlast;
  assign rlast = (beat_q == burst_len_q[burst_rd_q]);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      burst_len_q <= '0;
      burst_wr_q <= '0;
      burst_rd_q <= '0;
      bursts_q <= '0;
      beat_q <= '0;
    end else begin
      if (ar_fire) begin
        burst_len_q[burst_wr_q] <= arlen[3:0];
        burst_wr_q <= burst_wr_q + 1'b1;
      end
      if (r_fire) begin
        beat_q <= rlast ? '0 : beat_q + 1'b1;
      end
      if (r_done) begin
        burst_rd_q <= burst_rd_q + 1'b1;
      end
      bursts_q <= bursts_q + QueueW'(ar_fire) - QueueW'(r_done);
    end
  end

  logic req_start;
  logic take;

  assign req_start = req_valid_i && req_ready && !abort_i && (req_words_i != '0);
  assign take = word_valid && word_ready_i;

  // address channel against the request
  logic [FlashAddrW-1:0] ar_next_q;
  logic [BeatsW-1:0]     ar_left_q;
  logic [BeatsW-1:0]     req_beats;
  logic [BeatsW-1:0]     ar_beats;

  if (WordsPerBeat > 1) begin : g_wide_beats
    assign req_beats = (BeatsW'(req_words_i) + BeatsW'(req_addr_i[2]) + 1'b1) >> 1;
  end else begin : g_narrow_beats
    assign req_beats = BeatsW'(req_words_i);
  end

  assign ar_beats = BeatsW'(arlen) + 1'b1;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ar_next_q <= '0;
      ar_left_q <= '0;
    end else if (req_start) begin
      ar_next_q <= {req_addr_i[FlashAddrW-1:BeatShift], BeatShift'(0)};
      ar_left_q <= req_beats;
    end else if (ar_fire) begin
      ar_next_q <= ar_next_q + (FlashAddrW'(ar_beats) << BeatShift);
      ar_left_q <= ar_left_q - ar_beats;
    end
  end

  // beat stream of the newest request
  logic [PlaceW-1:0] beat_place_q;
  logic              generation_q;
  logic [WordW-1:0]  generation_key;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beat_place_q <= '0;
      generation_q <= 1'b0;
    end else if (req_start) begin
      beat_place_q <= '0;
      generation_q <= !generation_q;
    end else if (r_fire) begin
      beat_place_q <= beat_place_q + PlaceW'(WordsPerBeat);
    end
  end

  assign generation_key = generation_q ? ~Key : Key;

  always_comb begin
    for (int unsigned w = 0; w < WordsPerBeat; w++) begin
      rdata[WordW*w+:WordW] = (beat_place_q + PlaceW'(w) == track_i) ? generation_key : '0;
    end
  end

  assign rresp = ((beat_place_q >> (HalfW - 1)) == (track_i >> (HalfW - 1))) ?
                 resp_key_i : AxiRespOkay;

  // Expected words, one entry a request. The DMA takes a new request once
  // the last word of the one before has entered its output buffer, so up to
  // three requests can have words still to leave.
  localparam int unsigned Requests = 3;

  logic [1:0]                         requests_q;
  logic [Requests-1:0][PlaceW-1:0]    place_q;
  logic [Requests-1:0][DmaLenW-1:0]   left_q;
  logic [Requests-1:0]                key_inv_q;
  logic [1:0]                         requests_d;
  logic [Requests-1:0][PlaceW-1:0]    place_d;
  logic [Requests-1:0][DmaLenW-1:0]   left_d;
  logic [Requests-1:0]                key_inv_d;
  logic [WordW-1:0]                   head_key;

  always_comb begin
    requests_d = requests_q;
    place_d = place_q;
    left_d = left_q;
    key_inv_d = key_inv_q;
    if (take) begin
      if (left_q[0] == DmaLenW'(1)) begin
        for (int unsigned r = 0; r + 1 < Requests; r++) begin
          place_d[r] = place_q[r+1];
          left_d[r] = left_q[r+1];
          key_inv_d[r] = key_inv_q[r+1];
        end
        requests_d = requests_q - 1'b1;
      end else begin
        place_d[0] = place_q[0] + 1'b1;
        left_d[0] = left_q[0] - 1'b1;
      end
    end
    if (req_start) begin
      for (int unsigned r = 0; r < Requests; r++) begin
        if (2'(r) == requests_d) begin
          place_d[r] = (WordsPerBeat > 1) ? PlaceW'(req_addr_i[2]) : '0;
          left_d[r] = req_words_i;
          key_inv_d[r] = !generation_q;
        end
      end
      requests_d = requests_d + 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      requests_q <= '0;
      place_q <= '0;
      left_q <= '0;
      key_inv_q <= '0;
    end else if (abort_i) begin
      requests_q <= '0;
    end else begin
      requests_q <= requests_d;
      place_q <= place_d;
      left_q <= left_d;
      key_inv_q <= key_inv_d;
    end
  end

  assign head_key = key_inv_q[0] ? ~Key : Key;

  // previous cycle
  logic                  started_q;
  logic                  live_q;
  logic                  ar_stall_q;
  logic [FlashAddrW-1:0] araddr_q;
  logic [7:0]            arlen_q;
  logic                  word_stall_q;
  dma_word_t             word_q;
  logic                  abort_q;
  logic [PlaceW-1:0]     track_q;
  logic [1:0]            resp_key_q;

  initial started_q = 1'b0;

  always @(posedge clk_i) begin
    started_q <= 1'b1;
    live_q <= rst_ni;
    ar_stall_q <= arvalid && !arready_i;
    araddr_q <= araddr;
    arlen_q <= arlen;
    word_stall_q <= word_valid && !word_ready_i;
    word_q <= word;
    abort_q <= abort_i;
    track_q <= track_i;
    resp_key_q <= resp_key_i;
  end

  logic        checked;
  logic        held;
  logic [12:0] burst_end;

  assign checked = rst_ni && started_q;
  assign held = checked && live_q;
  assign burst_end = {1'b0, araddr[11:0]} + ((13'(arlen) + 13'd1) << BeatShift);

`ifdef FORMAL
  // environment
  always_comb begin
    if (!started_q) begin
      assume (!rst_ni);
    end
    if (started_q) begin
      assume (track_i == track_q);
      assume (resp_key_i == resp_key_q);
    end
    assume (req_words_i <= DmaLenW'(MaxWords));
    assume ({1'b0, req_addr_i} + {1'b0, req_words_i, 2'b00} <= {1'b1, {FlashAddrW{1'b0}}});
    assume (!rvalid_i || (bursts_q != '0));
    assume (Aborts || !abort_i);
  end

  // checks for the proof
  always_comb begin
    assert (rready == rst_ni);
    if (checked) begin
      assert (bursts_q <= QueueW'(MaxOutstanding));
      if (arvalid) begin
        assert (arlen <= 8'(MaxBurstBeats - 1));
        assert (burst_end <= 13'(PageBytes));
        assert (araddr[BeatShift-1:0] == '0);
        assert (arsize == 3'(BeatShift));
        assert (arburst == AxiBurstIncr);
      end
      if (CheckWords && arvalid) begin
        assert (araddr == ar_next_q);
        assert (ar_beats <= ar_left_q);
      end
      if (CheckWords && word_valid) begin
        assert (requests_q != '0);
        assert (word.data == ((place_q[0] == track_i) ? head_key : '0));
        assert (word.resp == (((place_q[0] >> (HalfW - 1)) == (track_i >> (HalfW - 1))) ?
                              resp_key_i : AxiRespOkay));
        assert (word.last == (left_q[0] == DmaLenW'(1)));
      end
      if (CheckWords) begin
        assert (requests_q <= 2'(Requests));
        assert (requests_q != 2'(Requests) || !req_start || (take && left_q[0] == DmaLenW'(1)));
      end
    end
    if (held && ar_stall_q) begin
      assert (arvalid && araddr == araddr_q && arlen == arlen_q);
    end
    if (CheckWords && held && word_stall_q && !abort_q) begin
      assert (word_valid && word == word_q);
    end
  end

  // helpers on the unit's burst registers, for the unbounded proof
  localparam int unsigned BurstShift = BeatShift + $clog2(MaxBurstBeats);
  localparam int unsigned SpanW = $clog2(MaxBurstBeats) + 2;

  logic [SpanW-1:0] pend_end;
  logic [SpanW-1:0] ar_end;

  assign pend_end = SpanW'(u_dma.pend_addr_q[BurstShift-1:BeatShift]) + SpanW'(u_dma.pend_len_q);
  assign ar_end = SpanW'(u_dma.ar_addr_q[BurstShift-1:BeatShift]) + SpanW'(u_dma.ar_len_q) + 1'b1;

  always_comb begin
    if (checked) begin
      assert (u_dma.outstanding_q <= 3'(MaxOutstanding));
      assert (QueueW'(u_dma.outstanding_q) == bursts_q + QueueW'(u_dma.ar_valid_q));
      if (u_dma.ar_valid_q) begin
        assert (ar_end <= SpanW'(MaxBurstBeats));
        assert (u_dma.ar_addr_q[BeatShift-1:0] == '0);
      end
      if (u_dma.pend_valid_q) begin
        assert (u_dma.pend_len_q != '0);
        assert (pend_end <= SpanW'(MaxBurstBeats));
        assert (u_dma.pend_addr_q[BeatShift-1:0] == '0);
        assert (u_dma.rest_q == '0 || pend_end == SpanW'(MaxBurstBeats));
      end
      assert (!u_dma.calc_valid_q || u_dma.req_words_q != '0);
      assert (!u_dma.split_valid_q || u_dma.total_q != '0);
    end
  end

  // reach
  always_comb begin
    if (checked && !CheckWords) begin
      cover (bursts_q == QueueW'(MaxOutstanding));
      cover (arvalid && burst_end == 13'(PageBytes) && arlen != 8'(MaxBurstBeats - 1));
    end
    if (checked && CheckWords) begin
      cover (take && word.data != '0 && word.resp != AxiRespOkay && place_q[0] != '0);
      cover (take && word.last && requests_q == 2'd2);
    end
  end
`endif

endmodule

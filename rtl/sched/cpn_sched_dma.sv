`include "cpn_assert.svh"

module cpn_sched_dma
  import cpn_pkg::WordW;
  import cpn_sched_pkg::*;
#(
  parameter int unsigned AxiDataW = 64
) (
  input  logic                  clk_i,
  input  logic                  rst_ni,

  // request
  input  logic                  req_valid_i,
  input  dma_req_t              req_i,
  output logic                  req_ready_o,
  input  logic                  abort_i,
  output logic                  idle_o,

  // words in address order
  output logic                  word_valid_o,
  output dma_word_t             word_o,
  input  logic                  word_ready_i,

  // read address channel
  output logic [FlashAddrW-1:0] araddr_o,
  output logic [7:0]            arlen_o,
  output logic [2:0]            arsize_o,
  output logic [1:0]            arburst_o,
  output logic                  arvalid_o,
  input  logic                  arready_i,

  // read data channel
  input  logic [AxiDataW-1:0]   rdata_i,
  input  logic [1:0]            rresp_i,
  input  logic                  rlast_i,
  input  logic                  rvalid_i,
  output logic                  rready_o
);

  localparam int unsigned WordsPerBeat = AxiDataW / WordW;
  localparam int unsigned BeatBytes = AxiDataW / 8;
  localparam int unsigned BeatShift = $clog2(BeatBytes);
  localparam int unsigned BurstShift = BeatShift + $clog2(MaxBurstBeats);
  localparam int unsigned BeatLenW = $clog2(MaxBurstBeats + 1);
  localparam int unsigned BeatsW = DmaLenW + 1;
  localparam int unsigned OutstandW = $clog2(MaxOutstanding + 1);

  // Room for four whole bursts keeps one word a cycle flowing at 32 cycles of
  // latency. At 64 bits that is 128 words, and two bursts would not be enough.
  localparam int unsigned Depth = MaxOutstanding * MaxBurstBeats;
  localparam int unsigned PtrW = $clog2(Depth);
  localparam int unsigned LevelW = $clog2(Depth + 1);

  typedef struct packed {
    logic [1:0]          resp;
    logic [AxiDataW-1:0] data;
  } beat_t;

  logic [1:0] unused_addr_low;

  // request setup
  logic                  active_q;
  logic                  calc_valid_q;
  logic                  split_valid_q;
  logic [FlashAddrW-1:2] req_addr_q;
  logic [DmaLenW-1:0]    req_words_q;
  logic [BeatsW-1:0]     total_q;
  logic                  req_fire;
  logic                  req_start;

  // burst issue
  logic                  pend_valid_q;
  logic [FlashAddrW-1:0] pend_addr_q;
  logic [BeatLenW-1:0]   pend_len_q;
  logic [BeatsW-1:0]     rest_q;
  logic                  ar_valid_q;
  logic [FlashAddrW-1:0] ar_addr_q;
  logic [3:0]            ar_len_q;
  logic                  ar_fire;
  logic                  load;

  // outstanding bursts and fifo room
  logic [OutstandW-1:0]  outstanding_q;
  logic [OutstandW-1:0]  outstanding_d;
  logic [OutstandW-1:0]  discard_q;
  logic [LevelW-1:0]     free_q;
  logic                  r_fire;
  logic                  r_done;
  logic                  drop;
  logic                  push;

  // fifo
  beat_t [Depth-1:0]     mem_q;
  logic [PtrW-1:0]       wr_ptr_q;
  logic [PtrW-1:0]       rd_ptr_q;
  logic [LevelW-1:0]     level_q;
  logic                  fifo_valid;
  beat_t                 head;
  logic                  pop;

  // word hand-out
  logic [DmaLenW-1:0]    rd_left_q;
  logic                  rd_last_q;
  logic                  rd_odd_q;
  logic                  move;
  logic                  take;
  dma_word_t             moved_word;
  logic                  main_valid_q;
  logic                  spare_valid_q;
  dma_word_t             main_q;
  dma_word_t             spare_q;
  logic [WordW-1:0]      head_word;

  // the read channel is always ready, because every beat has room reserved
  assign rready_o = rst_ni;

  assign r_fire = rvalid_i && rready_o;
  assign r_done = r_fire && rlast_i;
  assign drop = r_fire && ((discard_q != '0) || abort_i);
  assign push = r_fire && !drop;

  assign ar_fire = ar_valid_q && arready_i;

  // request acceptance
  assign req_ready_o = !active_q;
  assign req_fire = req_valid_i && req_ready_o;
  assign req_start = req_fire && !abort_i && (req_i.words != '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      calc_valid_q <= 1'b0;
      req_addr_q <= '0;
      req_words_q <= '0;
    end else begin
      calc_valid_q <= req_start;
      // the request is copied whenever none is in progress, so no handshake
      // sits in front of these registers
      if (!active_q) begin
        req_addr_q <= req_i.addr[FlashAddrW-1:2];
        req_words_q <= req_i.words;
      end
    end
  end

  // beats of the request
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      split_valid_q <= 1'b0;
      total_q <= '0;
    end else begin
      split_valid_q <= calc_valid_q && !abort_i;
      if (calc_valid_q) begin
        if (WordsPerBeat > 1) begin
          total_q <= BeatsW'((BeatsW'(req_words_q) + BeatsW'(req_addr_q[2]) + 1'b1) >> 1);
        end else begin
          total_q <= BeatsW'(req_words_q);
        end
      end
    end
  end

  // first burst runs to the next 16-beat boundary, so no burst crosses 4 KB
  logic [BeatLenW-1:0] to_boundary;
  logic                split_long;
  logic [BeatsW-1:0]   split_rest;
  logic                rest_long;

  assign to_boundary = BeatLenW'(MaxBurstBeats) - BeatLenW'(req_addr_q[BurstShift-1:BeatShift]);
  assign split_long = total_q > BeatsW'(to_boundary);
  assign split_rest = total_q - BeatsW'(to_boundary);
  assign rest_long = rest_q >= BeatsW'(MaxBurstBeats);

  // An abort acts at the registers only, so it stays out of the address
  // adder. A burst loaded in the abort cycle is issued and discarded. A burst
  // is loaded only into an empty address register, so arready_i reaches the
  // register's valid flag alone and not the burst arithmetic.
  assign load = pend_valid_q && !ar_valid_q &&
                (outstanding_q != OutstandW'(MaxOutstanding)) &&
                (free_q >= LevelW'(pend_len_q));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pend_valid_q <= 1'b0;
      pend_addr_q <= '0;
      pend_len_q <= '0;
      rest_q <= '0;
    end else if (abort_i) begin
      pend_valid_q <= 1'b0;
    end else if (split_valid_q) begin
      pend_valid_q <= 1'b1;
      pend_addr_q <= {req_addr_q[FlashAddrW-1:BeatShift], BeatShift'(0)};
      pend_len_q <= split_long ? to_boundary : BeatLenW'(total_q);
      rest_q <= split_long ? split_rest : '0;
    end else if (load) begin
      pend_valid_q <= (rest_q != '0);
      pend_addr_q <= pend_addr_q + (FlashAddrW'(pend_len_q) << BeatShift);
      pend_len_q <= rest_long ? BeatLenW'(MaxBurstBeats) : BeatLenW'(rest_q);
      rest_q <= rest_long ? rest_q - BeatsW'(MaxBurstBeats) : '0;
    end
  end

  // address register, held until the slave takes it even across an abort
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ar_valid_q <= 1'b0;
      ar_addr_q <= '0;
      ar_len_q <= '0;
    end else begin
      if (load) begin
        ar_valid_q <= 1'b1;
        ar_addr_q <= pend_addr_q;
        ar_len_q <= 4'(pend_len_q - 1'b1);
      end else if (ar_fire) begin
        ar_valid_q <= 1'b0;
      end
    end
  end

  assign araddr_o = ar_addr_q;
  assign arlen_o = 8'(ar_len_q);
  assign arsize_o = 3'(BeatShift);
  assign arburst_o = AxiBurstIncr;
  assign arvalid_o = ar_valid_q;

  // Bursts count as outstanding from the load of the address register to
  // their last beat, so the limit also covers an address not yet taken. An
  // abort marks every outstanding burst for discard.
  always_comb begin
    outstanding_d = outstanding_q;
    if (load && !r_done) begin
      outstanding_d = outstanding_q + 1'b1;
    end else if (r_done && !load) begin
      outstanding_d = outstanding_q - 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      outstanding_q <= '0;
      discard_q <= '0;
    end else begin
      outstanding_q <= outstanding_d;
      if (abort_i) begin
        discard_q <= outstanding_d;
      end else if (r_done && (discard_q != '0)) begin
        discard_q <= discard_q - 1'b1;
      end
    end
  end

  // Room is taken for a whole burst at its load and given back as each beat
  // leaves the fifo or is dropped. An abort gives back the whole fifo at
  // once, including a beat that leaves it in that cycle.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      free_q <= LevelW'(Depth);
    end else if (abort_i) begin
      free_q <= free_q + level_q + LevelW'(drop) - (load ? LevelW'(pend_len_q) : '0);
    end else begin
      free_q <= free_q - (load ? LevelW'(pend_len_q) : '0) + LevelW'(pop) + LevelW'(drop);
    end
  end

  // beat fifo
  function automatic logic [PtrW-1:0] next_ptr(input logic [PtrW-1:0] ptr);
    return (ptr == PtrW'(Depth - 1)) ? '0 : ptr + 1'b1;
  endfunction

  assign fifo_valid = (level_q != '0);
  assign head = mem_q[rd_ptr_q];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_ptr_q <= '0;
      rd_ptr_q <= '0;
      level_q <= '0;
    end else if (abort_i) begin
      wr_ptr_q <= '0;
      rd_ptr_q <= '0;
      level_q <= '0;
    end else begin
      if (push) begin
        wr_ptr_q <= next_ptr(wr_ptr_q);
      end
      if (pop) begin
        rd_ptr_q <= next_ptr(rd_ptr_q);
      end
      level_q <= level_q + LevelW'(push) - LevelW'(pop);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mem_q <= '0;
    end else if (push) begin
      mem_q[wr_ptr_q] <= '{resp: rresp_i, data: rdata_i};
    end
  end

  // One word a cycle from the head beat into a two-entry output buffer. Its
  // ready is a register, so the consumer's ready reaches no counter.
  assign move = fifo_valid && !spare_valid_q;
  assign take = main_valid_q && word_ready_i;

  if (WordsPerBeat > 1) begin : g_wide
    assign head_word = rd_odd_q ? head.data[2*WordW-1:WordW] : head.data[WordW-1:0];
    assign pop = move && (rd_odd_q || rd_last_q);
  end else begin : g_narrow
    assign head_word = head.data[WordW-1:0];
    assign pop = move;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= 1'b0;
      rd_left_q <= '0;
      rd_last_q <= 1'b0;
      rd_odd_q <= 1'b0;
    end else begin
      if (abort_i) begin
        active_q <= 1'b0;
      end else if (req_start) begin
        active_q <= 1'b1;
      end else if (move) begin
        active_q <= !rd_last_q;
      end
      if (!active_q) begin
        rd_left_q <= req_i.words;
        rd_last_q <= (req_i.words == DmaLenW'(1));
        rd_odd_q <= (WordsPerBeat > 1) && req_i.addr[2];
      end else if (move) begin
        rd_left_q <= rd_left_q - 1'b1;
        rd_last_q <= (rd_left_q == DmaLenW'(2));
        rd_odd_q <= (WordsPerBeat > 1) && !rd_odd_q;
      end
    end
  end

  assign moved_word = '{resp: head.resp, last: rd_last_q, data: head_word};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      main_valid_q <= 1'b0;
      spare_valid_q <= 1'b0;
    end else if (abort_i) begin
      main_valid_q <= 1'b0;
      spare_valid_q <= 1'b0;
    end else begin
      unique case ({move, take})
        2'b10: begin
          main_valid_q <= 1'b1;
          spare_valid_q <= main_valid_q;
        end
        2'b01: begin
          main_valid_q <= spare_valid_q;
          spare_valid_q <= 1'b0;
        end
        default: ;
      endcase
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      main_q <= '0;
      spare_q <= '0;
    end else begin
      if (move && (!main_valid_q || (take && !spare_valid_q))) begin
        main_q <= moved_word;
      end else if (take && spare_valid_q) begin
        main_q <= spare_q;
      end
      if (move && main_valid_q && !take) begin
        spare_q <= moved_word;
      end
    end
  end

  assign word_valid_o = main_valid_q;
  assign word_o = main_q;

  assign idle_o = !active_q && (outstanding_q == '0) && !fifo_valid && !main_valid_q;

  assign unused_addr_low = req_i.addr[1:0];

  // parameters
  if (AxiDataW != 32 && AxiDataW != 64) begin : g_bad_data
    $error("AxiDataW must be 32 or 64");
  end

  // The read channel is ready exactly when the unit is out of reset. Both are
  // compared as sampled, so the check also holds at the edge that releases a
  // synchronized reset.
  `CPN_ASSERT(RreadyHigh, rready_o == rst_ni, clk_i, rst_ni)

  // address channel
  `CPN_ASSERT(OutstandingMax, outstanding_q <= OutstandW'(MaxOutstanding), clk_i, rst_ni)
  `CPN_ASSERT(DiscardBound, discard_q <= outstanding_q, clk_i, rst_ni)
  `CPN_ASSERT(ArLenMax, arvalid_o |-> arlen_o <= 8'(MaxBurstBeats - 1), clk_i, rst_ni)
  `CPN_ASSERT(ArNoPageCross,
              arvalid_o |-> ({1'b0, araddr_o[11:0]} + ((13'(arlen_o) + 13'd1) << BeatShift)) <=
                            13'(PageBytes), clk_i, rst_ni)
  `CPN_ASSERT(ArAligned, arvalid_o |-> araddr_o[BeatShift-1:0] == '0, clk_i, rst_ni)
  `CPN_ASSERT(ArStable,
              arvalid_o && !arready_i |=> arvalid_o && $stable({araddr_o, arlen_o, arsize_o, arburst_o}),
              clk_i, rst_ni)
  `CPN_ASSERT_KNOWN(ArValidKnown, arvalid_o, clk_i, rst_ni)

  // fifo room
  `CPN_ASSERT(FifoNoOverflow, push |-> (level_q != LevelW'(Depth)) || pop, clk_i, rst_ni)
  `CPN_ASSERT(FifoLevelBound, level_q <= LevelW'(Depth), clk_i, rst_ni)
  `CPN_ASSERT(FreeBound, (LevelW + 1)'(free_q) + (LevelW + 1)'(level_q) <= (LevelW + 1)'(Depth), clk_i,
              rst_ni)
  `CPN_ASSERT(FifoOnlyActive, fifo_valid |-> active_q, clk_i, rst_ni)

  // output
  `CPN_ASSERT(WordHeld, word_valid_o && !word_ready_i && !abort_i |=> word_valid_o && $stable(word_o),
              clk_i, rst_ni)
  `CPN_ASSERT(MoveOnlyActive, move |-> active_q && (rd_left_q != '0), clk_i, rst_ni)
  `CPN_ASSERT(SpareImpliesMain, spare_valid_q |-> main_valid_q, clk_i, rst_ni)
  `CPN_ASSERT(LastFlag, active_q |-> rd_last_q == (rd_left_q == DmaLenW'(1)), clk_i, rst_ni)
  `CPN_ASSERT_KNOWN(WordValidKnown, word_valid_o, clk_i, rst_ni)

  // aborts and room
  `CPN_COVER(AbortMidBurst, abort_i && r_fire && !rlast_i, clk_i, rst_ni)
  `CPN_COVER(AbortAddressHeld, abort_i && ar_valid_q && !arready_i, clk_i, rst_ni)
  `CPN_COVER(AbortFourOutstanding, abort_i && (outstanding_q == OutstandW'(MaxOutstanding)), clk_i,
             rst_ni)
  `CPN_COVER(StartWhileDiscarding, req_start && (discard_q != '0), clk_i, rst_ni)
  `CPN_COVER(RoomLimits, pend_valid_q && (free_q < LevelW'(pend_len_q)) &&
                         (outstanding_q != OutstandW'(MaxOutstanding)), clk_i, rst_ni)
  `CPN_COVER(ErrorWord, word_valid_o && word_ready_i && (word_o.resp != AxiRespOkay), clk_i, rst_ni)

`ifndef SYNTHESIS
  // Shadow bookkeeping for the checks: the bursts in the order taken by the
  // slave, the address of every beat in the fifo, and the next word address
  // expected from the request.
  logic [MaxOutstanding-1:0][FlashAddrW-1:0] sh_burst_addr_q;
  logic [MaxOutstanding-1:0][3:0]            sh_burst_len_q;
  logic [1:0]                                sh_burst_wr_q;
  logic [1:0]                                sh_burst_rd_q;
  logic [OutstandW:0]                        sh_bursts_q;
  logic [3:0]                                sh_beat_q;
  logic [FlashAddrW-1:0]                     sh_beat_addr;
  logic [Depth-1:0][FlashAddrW-1:0]          sh_fifo_addr_q;
  logic [FlashAddrW-1:0]                     sh_word_addr;
  logic [FlashAddrW-1:0]                     sh_next_addr_q;
  logic [DmaLenW-1:0]                        sh_words_q;
  logic [DmaLenW-1:0]                        sh_moved_q;
  logic [LevelW+4:0]                         sh_inflight_q;

  assign sh_beat_addr = sh_burst_addr_q[sh_burst_rd_q] + (FlashAddrW'(sh_beat_q) << BeatShift);
  assign sh_word_addr = sh_fifo_addr_q[rd_ptr_q] +
                        ((WordsPerBeat > 1) && rd_odd_q ? FlashAddrW'(4) : FlashAddrW'(0));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sh_burst_addr_q <= '0;
      sh_burst_len_q <= '0;
      sh_burst_wr_q <= '0;
      sh_burst_rd_q <= '0;
      sh_bursts_q <= '0;
      sh_beat_q <= '0;
      sh_fifo_addr_q <= '0;
      sh_next_addr_q <= '0;
      sh_words_q <= '0;
      sh_moved_q <= '0;
      sh_inflight_q <= '0;
    end else begin
      if (ar_fire) begin
        sh_burst_addr_q[sh_burst_wr_q] <= araddr_o;
        sh_burst_len_q[sh_burst_wr_q] <= ar_len_q;
        sh_burst_wr_q <= sh_burst_wr_q + 1'b1;
      end
      if (r_fire) begin
        sh_beat_q <= rlast_i ? '0 : sh_beat_q + 1'b1;
      end
      if (r_done) begin
        sh_burst_rd_q <= sh_burst_rd_q + 1'b1;
      end
      sh_bursts_q <= sh_bursts_q + (OutstandW + 1)'(ar_fire) - (OutstandW + 1)'(r_done);
      sh_inflight_q <= sh_inflight_q + (load ? (LevelW + 5)'(pend_len_q) : '0) - (LevelW + 5)'(r_fire);
      if (push) begin
        sh_fifo_addr_q[wr_ptr_q] <= sh_beat_addr;
      end
      if (req_start) begin
        sh_next_addr_q <= {req_i.addr[FlashAddrW-1:2], 2'b00};
        sh_words_q <= req_i.words;
        sh_moved_q <= '0;
      end else if (move) begin
        sh_next_addr_q <= sh_next_addr_q + FlashAddrW'(4);
        sh_moved_q <= sh_moved_q + 1'b1;
      end
    end
  end

  // the slave side
  `CPN_ASSERT(AxiOutstandingMax, sh_bursts_q <= (OutstandW + 1)'(MaxOutstanding), clk_i, rst_ni)
  `CPN_ASSERT(RvalidExpected, rvalid_i |-> sh_bursts_q != '0, clk_i, rst_ni)
  `CPN_ASSERT(RlastAtLength, r_fire |-> rlast_i == (sh_beat_q == sh_burst_len_q[sh_burst_rd_q]),
              clk_i, rst_ni)

  // every reserved beat is in flight, in the fifo or free
  `CPN_ASSERT(RoomBalance, (LevelW + 5)'(free_q) + (LevelW + 5)'(level_q) + sh_inflight_q ==
                           (LevelW + 5)'(Depth), clk_i, rst_ni)

  // words in address order, each exactly once, last on the final one
  `CPN_ASSERT(WordInOrder, move |-> sh_word_addr == sh_next_addr_q, clk_i, rst_ni)
  `CPN_ASSERT(WordOnce, move |-> sh_moved_q < sh_words_q, clk_i, rst_ni)
  `CPN_ASSERT(WordLast, move |-> rd_last_q == (sh_moved_q == sh_words_q - 1'b1), clk_i, rst_ni)
`endif

`ifdef FORMAL
  always @(posedge clk_i) begin
    if (rst_ni) begin
      f_rready: assert (rready_o == rst_ni);
      f_outstanding: assert (outstanding_q <= OutstandW'(MaxOutstanding));
      f_arlen: assert (!arvalid_o || (arlen_o <= 8'(MaxBurstBeats - 1)));
      f_page: assert (!arvalid_o || (({1'b0, araddr_o[11:0]} + ((13'(arlen_o) + 13'd1) << BeatShift)) <=
                                     13'(PageBytes)));
      f_overflow: assert (!push || (level_q != LevelW'(Depth)) || pop);
      f_free: assert ((LevelW + 1)'(free_q) + (LevelW + 1)'(level_q) <= (LevelW + 1)'(Depth));
    end
  end
`endif

endmodule

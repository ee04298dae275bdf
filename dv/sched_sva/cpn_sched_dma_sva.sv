// Interface checks of the read DMA, bound into every instance. The words of
// each beat are kept by address as they arrive, and every word handed out
// must be the next address of its request with the data and response of the
// beat that brought it.
module cpn_sched_dma_sva
  import cpn_pkg::WordW;
  import cpn_sched_pkg::*;
#(
  parameter int unsigned AxiDataW = 64
) (
  input logic                  clk_i,
  input logic                  rst_ni,
  input logic                  req_valid_i,
  input dma_req_t              req_i,
  input logic                  req_ready_o,
  input logic                  abort_i,
  input logic                  word_valid_o,
  input dma_word_t             word_o,
  input logic                  word_ready_i,
  input logic [FlashAddrW-1:0] araddr_o,
  input logic [7:0]            arlen_o,
  input logic [2:0]            arsize_o,
  input logic [1:0]            arburst_o,
  input logic                  arvalid_o,
  input logic                  arready_i,
  input logic [AxiDataW-1:0]   rdata_i,
  input logic [1:0]            rresp_i,
  input logic                  rlast_i,
  input logic                  rvalid_i,
  input logic                  rready_o
);

  localparam int unsigned WordsPerBeat = AxiDataW / WordW;
  localparam int unsigned BeatBytes = AxiDataW / 8;
  localparam int unsigned BeatShift = $clog2(BeatBytes);

  typedef struct {
    logic [FlashAddrW-1:0] next;
    int unsigned           left;
  } request_t;

  typedef struct packed {
    logic [1:0]       resp;
    logic [WordW-1:0] data;
  } seen_t;

  logic ar_fire;
  logic r_fire;
  logic r_done;
  logic req_start;
  logic take;

  assign ar_fire = arvalid_o && arready_i;
  assign r_fire = rvalid_i && rready_o;
  assign r_done = r_fire && rlast_i;
  assign req_start = req_valid_i && req_ready_o && !abort_i && (req_i.words != '0);
  assign take = word_valid_o && word_ready_i;

  // bursts taken by the slave and not finished
  int unsigned           bursts;
  logic [FlashAddrW-1:0] burst_addr[$];
  int unsigned           beat;

  // words seen on the read channel, by address
  seen_t                 seen[logic [FlashAddrW-1:0]];

  // requests with words still to leave
  request_t              requests[$];

  // expected word at the output
  logic                  expect_valid;
  logic                  expect_known;
  logic                  expect_last;
  seen_t                 expect_word;

  always_comb begin
    expect_valid = (requests.size() != 0);
    expect_known = 1'b0;
    expect_last = 1'b0;
    expect_word = '0;
    if (expect_valid) begin
      expect_last = (requests[0].left == 1);
      if (seen.exists(requests[0].next)) begin
        expect_known = 1'b1;
        expect_word = seen[requests[0].next];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bursts <= 0;
      burst_addr.delete();
      beat <= 0;
      seen.delete();
      requests.delete();
    end else begin
      if (r_fire && burst_addr.size() != 0) begin
        for (int unsigned w = 0; w < WordsPerBeat; w++) begin
          seen[burst_addr[0] + FlashAddrW'(beat * BeatBytes + 4 * w)] =
              '{resp: rresp_i, data: rdata_i[WordW*w+:WordW]};
        end
        if (rlast_i) begin
          void'(burst_addr.pop_front());
          beat <= 0;
        end else begin
          beat <= beat + 1;
        end
      end
      if (ar_fire) begin
        burst_addr.push_back(araddr_o);
      end
      bursts <= bursts + int'(ar_fire) - int'(r_done);

      if (abort_i) begin
        requests.delete();
      end else begin
        if (take && requests.size() != 0) begin
          if (requests[0].left == 1) begin
            void'(requests.pop_front());
          end else begin
            requests[0].next += 4;
            requests[0].left--;
          end
        end
        if (req_start) begin
          requests.push_back('{next: {req_i.addr[FlashAddrW-1:2], 2'b00}, left: int'(req_i.words)});
        end
      end
    end
  end

  // read channel
  DmaRreadyIsReset: assert property (@(posedge clk_i) rready_o === rst_ni);

  // address channel
  DmaOutstandingMax: assert property (@(posedge clk_i) disable iff (!rst_ni)
    bursts == MaxOutstanding && !r_done |-> !ar_fire);
  DmaArLenMax: assert property (@(posedge clk_i) disable iff (!rst_ni)
    arvalid_o |-> arlen_o <= 8'(MaxBurstBeats - 1));
  DmaArNoPageCross: assert property (@(posedge clk_i) disable iff (!rst_ni)
    arvalid_o |-> 32'(araddr_o[11:0]) + (32'(arlen_o) + 1) * BeatBytes <= PageBytes);
  DmaArAligned: assert property (@(posedge clk_i) disable iff (!rst_ni)
    arvalid_o |-> araddr_o[BeatShift-1:0] == '0 && arsize_o == 3'(BeatShift) &&
                  arburst_o == AxiBurstIncr);
  DmaArHeld: assert property (@(posedge clk_i) disable iff (!rst_ni)
    arvalid_o && !arready_i |=> arvalid_o && $stable(araddr_o) && $stable(arlen_o));

  // words, in address order and each once
  DmaWordInRequest: assert property (@(posedge clk_i) disable iff (!rst_ni)
    word_valid_o |-> expect_valid);
  DmaWordArrived: assert property (@(posedge clk_i) disable iff (!rst_ni)
    word_valid_o |-> expect_known);
  DmaWordInOrder: assert property (@(posedge clk_i) disable iff (!rst_ni)
    word_valid_o |-> word_o.data == expect_word.data && word_o.resp == expect_word.resp);
  DmaWordLast: assert property (@(posedge clk_i) disable iff (!rst_ni)
    word_valid_o |-> word_o.last == expect_last);
  DmaWordHeld: assert property (@(posedge clk_i) disable iff (!rst_ni)
    word_valid_o && !word_ready_i && !abort_i |=> word_valid_o && $stable(word_o));

endmodule

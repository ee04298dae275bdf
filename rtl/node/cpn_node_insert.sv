`include "cpn_assert.svh"

module cpn_node_insert
  import cpn_pkg::*;
  import cpn_node_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input  queue_entry_t entry_i,
    input  logic         entry_valid_i,
    output logic         entry_ready_o,

    input  logic [ShiftWordW-1:0] resp_i,
    input  logic                  resp_valid_i,
    output logic                  resp_ready_o,
    input  logic                  resp_compare_i,

    output beat_t beat_o,
    output logic  valid_o,
    input  logic  ready_i,

    output logic                  waiting_o,
    output logic [RespCountW-1:0] bits_o
);

  // response disassembler
  logic [RespStoreW-1:0] store_q;
  logic [  RespPtrW-1:0] wr_ptr_q;
  logic [  RespPtrW-1:0] rd_ptr_q;
  logic [RespCountW-1:0] count_q;
  logic                  room_q;

  logic                  accept;
  logic [  RespPtrW-1:0] resp_width;
  logic [RespStoreW-1:0] resp_data;
  logic [RespStoreW-1:0] resp_mask;
  logic [RespStoreW-1:0] write_data;
  logic [RespStoreW-1:0] write_mask;

  assign resp_ready_o = room_q;
  assign accept = resp_valid_i && room_q;
  assign resp_width = resp_compare_i ? RespPtrW'(CompareWordBits) : RespPtrW'(StreamWordBits);

  always_comb begin
    resp_data = '0;
    resp_mask = '0;
    if (resp_compare_i) begin
      resp_data[CompareWordBits-1:0] = resp_i[CompareWordBits-1:0];
      resp_mask[CompareWordBits-1:0] = '1;
    end else begin
      resp_data[StreamWordBits-1:0] = resp_i[StreamWordBits-1:0];
      resp_mask[StreamWordBits-1:0] = '1;
    end
  end

  // rotate left by the write pointer
  assign write_data = RespStoreW'(({resp_data, resp_data} << wr_ptr_q) >> RespStoreW);
  assign write_mask = RespStoreW'(({resp_mask, resp_mask} << wr_ptr_q) >> RespStoreW);

  // B1: head of the word queue
  logic                  b2_ready;
  logic                  enough;
  logic                  pop;
  logic [     WordW-1:0] read_bits;
  logic [RespCountW-1:0] count_d;

  assign enough = RespCountW'(entry_i.count) <= count_q;
  assign entry_ready_o = b2_ready && enough;
  assign pop = entry_valid_i && entry_ready_o;
  assign waiting_o = entry_valid_i && !enough;

  // rotate right by the read pointer
  assign read_bits = WordW'({store_q, store_q} >> rd_ptr_q);

  always_comb begin
    count_d = count_q;
    if (accept) begin
      count_d = count_d + RespCountW'(resp_width);
    end
    if (pop) begin
      count_d = count_d - RespCountW'(entry_i.count);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      store_q  <= '0;
      wr_ptr_q <= '0;
      rd_ptr_q <= '0;
      count_q  <= '0;
      room_q   <= 1'b0;
    end else begin
      if (accept) begin
        store_q  <= (store_q & ~write_mask) | (write_data & write_mask);
        wr_ptr_q <= wr_ptr_q + resp_width;
      end
      if (pop) begin
        rd_ptr_q <= rd_ptr_q + RespPtrW'(entry_i.count);
      end
      count_q <= count_d;
      room_q  <= count_d <= RespCountW'(RespStoreW - ShiftWordW);
    end
  end

  // B2 register
  logic                 b2_valid_q;
  beat_t                b2_beat_q;
  logic                 b2_field_q;
  logic  [WordBitW-1:0] b2_lo_q;
  logic  [WordBitW-1:0] b2_hi_q;
  logic  [   WordW-1:0] b2_bits_q;

  assign b2_ready = !b2_valid_q || ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      b2_valid_q <= 1'b0;
    end else if (b2_ready) begin
      b2_valid_q <= entry_valid_i && enough;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      b2_beat_q <= '0;
      b2_field_q <= 1'b0;
      b2_lo_q <= '0;
      b2_hi_q <= '0;
      b2_bits_q <= '0;
    end else if (pop) begin
      b2_beat_q <= entry_i.beat;
      b2_field_q <= entry_i.count != '0;
      b2_lo_q <= entry_i.lo;
      b2_hi_q <= entry_i.hi;
      b2_bits_q <= read_bits;
    end
  end

  // B2: insert barrel
  logic [WordW-1:0] insert_mask;
  logic [WordW-1:0] insert_bits;

  always_comb begin
    for (int unsigned i = 0; i < WordW; i++) begin
      insert_mask[i] = b2_field_q && (WordBitW'(i) >= b2_lo_q) && (WordBitW'(i) <= b2_hi_q);
    end
  end

  assign insert_bits = b2_bits_q << b2_lo_q;

  always_comb begin
    beat_o = b2_beat_q;
    beat_o.data = (b2_beat_q.data & ~insert_mask) | (insert_bits & insert_mask);
  end

  assign valid_o = b2_valid_q;
  assign bits_o  = count_q;

  `CPN_ASSERT(InsertRespHold, resp_valid_i && !resp_ready_o |=> resp_valid_i && $stable(resp_i),
              clk_i, rst_ni)
  `CPN_ASSERT(InsertRespBound, count_q <= RespCountW'(RespStoreW), clk_i, rst_ni)
  `CPN_ASSERT(InsertEntryCount, entry_valid_i |-> entry_i.count <= BitCountW'(WordW), clk_i, rst_ni)
  `CPN_ASSERT(
      InsertFieldShape,
      entry_valid_i && entry_i.count != '0 |-> BitCountW'(entry_i.hi) - BitCountW'(entry_i.lo) + 1'b1 == entry_i.count,
      clk_i, rst_ni)
  `CPN_ASSERT(InsertTagKept, valid_o |-> beat_o.tag == b2_beat_q.tag, clk_i, rst_ni)
  `CPN_ASSERT(InsertOutsideKept,
              valid_o |-> (beat_o.data & ~insert_mask) == (b2_beat_q.data & ~insert_mask), clk_i,
              rst_ni)

endmodule

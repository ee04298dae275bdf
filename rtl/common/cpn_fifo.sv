`include "cpn_assert.svh"

// Flop FIFO with registered full and empty flags. Ready toward the source is
// the registered not-full, so no ready path crosses the FIFO.
module cpn_fifo #(
  parameter type T = logic,
  parameter int unsigned Depth = 4,
  localparam int unsigned PtrW = (Depth > 1) ? $clog2(Depth) : 1,
  localparam int unsigned LevelW = $clog2(Depth + 1)
) (
  input  logic              clk_i,
  input  logic              rst_ni,

  input  T                  in_data_i,
  input  logic              in_valid_i,
  output logic              in_ready_o,

  output T                  out_data_o,
  output logic              out_valid_o,
  input  logic              out_ready_i,

  output logic [LevelW-1:0] level_o
);

  T [Depth-1:0]      mem_q;
  logic [PtrW-1:0]   wr_ptr_q;
  logic [PtrW-1:0]   rd_ptr_q;
  logic [LevelW-1:0] level_q;
  logic              full_q;
  logic              empty_q;

  logic push;
  logic pop;
  logic [LevelW-1:0] level_d;

  assign push = in_valid_i & ~full_q;
  assign pop = out_ready_i & ~empty_q;

  assign in_ready_o = ~full_q;
  assign out_valid_o = ~empty_q;
  assign out_data_o = mem_q[rd_ptr_q];
  assign level_o = level_q;

  always_comb begin
    level_d = level_q;
    if (push && !pop) begin
      level_d = level_q + 1'b1;
    end else if (pop && !push) begin
      level_d = level_q - 1'b1;
    end
  end

  function automatic logic [PtrW-1:0] next_ptr(input logic [PtrW-1:0] ptr);
    return (ptr == PtrW'(Depth - 1)) ? '0 : ptr + 1'b1;
  endfunction

  // pointers and flags
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_ptr_q <= '0;
      rd_ptr_q <= '0;
      level_q <= '0;
      full_q <= 1'b0;
      empty_q <= 1'b1;
    end else begin
      if (push) begin
        wr_ptr_q <= next_ptr(wr_ptr_q);
      end
      if (pop) begin
        rd_ptr_q <= next_ptr(rd_ptr_q);
      end
      level_q <= level_d;
      full_q <= (level_d == LevelW'(Depth));
      empty_q <= (level_d == '0);
    end
  end

  // storage
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mem_q <= '0;
    end else if (push) begin
      mem_q[wr_ptr_q] <= in_data_i;
    end
  end

  `CPN_ASSERT(FifoInHold, in_valid_i && !in_ready_o |=> in_valid_i && $stable(in_data_i), clk_i, rst_ni)
  `CPN_ASSERT(FifoLevelBound, level_q <= LevelW'(Depth), clk_i, rst_ni)
  `CPN_ASSERT(FifoFlags, (full_q == (level_q == LevelW'(Depth))) && (empty_q == (level_q == '0)), clk_i, rst_ni)

endmodule

// The k-th word out must be the k-th word in, for a chosen k and a chosen
// value, so order, loss and duplication are covered for every word.
module cpn_fifo_formal #(
  parameter int unsigned Depth = 4,
  parameter int unsigned DataW = 2,
  localparam int unsigned LevelW = $clog2(Depth + 1),
  localparam int unsigned CountW = LevelW + 1
) (
  input logic              clk_i,
  input logic              rst_ni,

  input logic [DataW-1:0]  in_data_i,
  input logic              in_valid_i,
  input logic              out_ready_i,

  input logic [CountW-1:0] chosen_index_i,
  input logic [DataW-1:0]  chosen_data_i
);

  typedef logic [DataW-1:0] word_t;

  word_t             out_data;
  logic              in_ready;
  logic              out_valid;
  logic [LevelW-1:0] level;

  cpn_fifo #(
    .T    (word_t),
    .Depth(Depth)
  ) u_fifo (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .in_data_i  (in_data_i),
    .in_valid_i (in_valid_i),
    .in_ready_o (in_ready),
    .out_data_o (out_data),
    .out_valid_o(out_valid),
    .out_ready_i(out_ready_i),
    .level_o    (level)
  );

  logic push;
  logic pop;

  assign push = in_valid_i & in_ready;
  assign pop = out_valid & out_ready_i;

  // transfer counters
  logic [CountW-1:0] in_count_q;
  logic [CountW-1:0] out_count_q;
  logic [CountW-1:0] stored;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_count_q <= '0;
      out_count_q <= '0;
    end else begin
      if (push) begin
        in_count_q <= in_count_q + 1'b1;
      end
      if (pop) begin
        out_count_q <= out_count_q + 1'b1;
      end
    end
  end

  assign stored = in_count_q - out_count_q;

  // previous cycle
  logic              started_q;
  logic              live_q;
  logic              in_stall_q;
  logic              out_stall_q;
  word_t             in_data_q;
  word_t             out_data_q;
  logic [CountW-1:0] chosen_index_q;
  word_t             chosen_data_q;

  initial started_q = 1'b0;

  always @(posedge clk_i) begin
    started_q <= 1'b1;
    live_q <= rst_ni;
    in_stall_q <= in_valid_i & ~in_ready;
    out_stall_q <= out_valid & ~out_ready_i;
    in_data_q <= in_data_i;
    out_data_q <= out_data;
    chosen_index_q <= chosen_index_i;
    chosen_data_q <= chosen_data_i;
  end

  logic checked;
  logic held;

  assign checked = rst_ni & started_q;
  assign held = checked & live_q;

`ifdef FORMAL
  // environment
  always_comb begin
    if (!started_q) begin
      assume (!rst_ni);
    end
    if (started_q) begin
      assume (chosen_index_i == chosen_index_q);
      assume (chosen_data_i == chosen_data_q);
    end
    if (held && in_stall_q) begin
      assume (in_valid_i && in_data_i == in_data_q);
    end
    if (checked && push && in_count_q == chosen_index_i) begin
      assume (in_data_i == chosen_data_i);
    end
  end

  // checks for the proof
  always_comb begin
    if (checked) begin
      assert (level <= LevelW'(Depth));
      assert (CountW'(level) == stored);
      assert (in_ready == (level != LevelW'(Depth)));
      assert (out_valid == (level != '0));
      if (pop && out_count_q == chosen_index_i) begin
        assert (out_data == chosen_data_i);
      end
    end
    if (held && out_stall_q) begin
      assert (out_valid && out_data == out_data_q);
    end
  end

`else
  // the same rules and checks for the simulator
  FifoInHoldEnv: assume property (@(posedge clk_i) disable iff (!rst_ni)
    in_valid_i && !in_ready |=> in_valid_i && $stable(in_data_i));
  FifoChosenEnv: assume property (@(posedge clk_i) disable iff (!rst_ni)
    push && in_count_q == chosen_index_i |-> in_data_i == chosen_data_i);
  FifoLevelBoundSva: assert property (@(posedge clk_i) disable iff (!rst_ni)
    level <= LevelW'(Depth));
  FifoLevelCountSva: assert property (@(posedge clk_i) disable iff (!rst_ni)
    CountW'(level) == stored);
  FifoFlagsSva: assert property (@(posedge clk_i) disable iff (!rst_ni)
    in_ready == (level != LevelW'(Depth)) && out_valid == (level != '0));
  FifoOrderSva: assert property (@(posedge clk_i) disable iff (!rst_ni)
    pop && out_count_q == chosen_index_i |-> out_data == chosen_data_i);
  FifoOutHoldSva: assert property (@(posedge clk_i) disable iff (!rst_ni)
    out_valid && !out_ready_i |=> out_valid && $stable(out_data));
`endif

endmodule

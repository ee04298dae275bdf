// Bytes are numbered in stream order from the word boundary found by the last
// SYNC match. The byte with a chosen number must carry a chosen value, and it
// must appear at its own byte of the word it completes. The width in use is
// modelled from the WIDTH rule and compared with the gearbox's.
module cpn_gearbox_formal
  import cpn_pkg::*;
#(
  localparam int unsigned ByteW = 8,
  localparam int unsigned CountW = 4
) (
  input logic              clk_i,
  input logic              rst_ni,

  input width_e            width_i,
  input logic [WordW-1:0]  lanes_i,
  input logic              take_i,
  input logic              synced_i,
  input logic              boundary_i,

  input logic [CountW-1:0] chosen_index_i,
  input logic [ByteW-1:0]  chosen_data_i
);

  localparam int unsigned HistoryW = WordW - ByteW;

  logic [WordW-1:0] word;
  logic             word_done;
  width_e           width;

  cpn_gearbox u_gearbox (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .width_i    (width_i),
    .lanes_i    (lanes_i),
    .take_i     (take_i),
    .synced_i   (synced_i),
    .boundary_i (boundary_i),
    .word_o     (word),
    .word_done_o(word_done),
    .width_o    (width)
  );

  // width in use and bytes per transfer
  width_e            width_q;
  logic [CountW-1:0] step;

  always_comb begin
    unique case (width_q)
      Width8:  step = CountW'(1);
      Width16: step = CountW'(2);
      default: step = CountW'(4);
    endcase
  end

  // last bytes received, newest at the top
  logic [HistoryW-1:0] history_q;
  logic [WordW-1:0]    recent;

  always_comb begin
    unique case (width_q)
      Width8:  recent = {lanes_i[ByteW-1:0], history_q};
      Width16: recent = {lanes_i[2*ByteW-1:0], history_q[HistoryW-1:ByteW]};
      default: recent = lanes_i;
    endcase
  end

  // bytes since the word boundary
  logic [CountW-1:0] bytes_q;
  logic [CountW-1:0] bytes_d;
  logic [CountW-1:0] base;
  logic [CountW-1:0] lane_index;
  logic              synced_take;
  logic              chosen_done;

  assign synced_take = take_i && synced_i;

  always_comb begin
    bytes_d = bytes_q;
    if (take_i) begin
      bytes_d = synced_i ? bytes_q + step : '0;
    end
  end

  assign base = bytes_d - CountW'(4);
  assign lane_index = chosen_index_i - bytes_q;
  assign chosen_done = synced_take && word_done && (chosen_index_i[CountW-1:2] == base[CountW-1:2]);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      width_q <= Width32;
      history_q <= '0;
      bytes_q <= '0;
    end else begin
      if (take_i) begin
        history_q <= recent[WordW-1:ByteW];
      end
      bytes_q <= bytes_d;
      if (bytes_d[1:0] == '0 && boundary_i && width_i != WidthRsvd) begin
        width_q <= width_i;
      end
    end
  end

  // previous cycle
  logic              started_q;
  width_e            width_past_q;
  logic [CountW-1:0] chosen_index_q;
  logic [ByteW-1:0]  chosen_data_q;

  initial started_q = 1'b0;

  always @(posedge clk_i) begin
    started_q <= 1'b1;
    width_past_q <= width;
    chosen_index_q <= chosen_index_i;
    chosen_data_q <= chosen_data_i;
  end

  logic checked;
  logic chosen_in_take;

  assign checked = rst_ni & started_q;
  assign chosen_in_take = synced_take && (lane_index < step);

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
    if (checked && chosen_in_take) begin
      assume (lanes_i[lane_index[1:0]*ByteW+:ByteW] == chosen_data_i);
    end
  end

  // checks for the proof
  always_comb begin
    if (checked) begin
      assert (width == width_q);
      if (synced_take) begin
        assert (word_done == (bytes_d[1:0] == '0));
      end
      if (take_i && !synced_i) begin
        assert (word_done == (recent == SyncWord));
        assert (!word_done || word == SyncWord);
      end
      if (!take_i) begin
        assert (!word_done);
      end
      if (chosen_done) begin
        assert (word[chosen_index_i[1:0]*ByteW+:ByteW] == chosen_data_i);
      end
    end
  end

  // reachability
  always_comb begin
    if (checked) begin
      cover (chosen_done && width == Width8);
      cover (chosen_done && width == Width16);
      cover (chosen_done && width == Width32 && chosen_index_i[1:0] == 2'd3);
      cover (take_i && !synced_i && word_done && width == Width8);
      cover (synced_take && word_done && started_q && width_past_q != width);
    end
  end
`else
  // the same rules and checks for the simulator
  GearboxChosenEnv: assume property (@(posedge clk_i) disable iff (!rst_ni)
    chosen_in_take |-> lanes_i[lane_index[1:0]*ByteW+:ByteW] == chosen_data_i);
  GearboxWidthSva: assert property (@(posedge clk_i) disable iff (!rst_ni)
    width == width_q);
  GearboxWordDoneSva: assert property (@(posedge clk_i) disable iff (!rst_ni)
    synced_take |-> word_done == (bytes_d[1:0] == '0));
  GearboxSyncSva: assert property (@(posedge clk_i) disable iff (!rst_ni)
    take_i && !synced_i |-> word_done == (recent == SyncWord) && (!word_done || word == SyncWord));
  GearboxIdleSva: assert property (@(posedge clk_i) disable iff (!rst_ni)
    !take_i |-> !word_done);
  GearboxOrderSva: assert property (@(posedge clk_i) disable iff (!rst_ni)
    chosen_done |-> word[chosen_index_i[1:0]*ByteW+:ByteW] == chosen_data_i);
`endif

endmodule

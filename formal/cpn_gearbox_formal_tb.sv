module cpn_gearbox_formal_tb;

  import cpn_pkg::*;

  localparam int unsigned Cycles = 40000;
  localparam int unsigned CountW = 4;

  logic              clk;
  logic              rst_n;
  width_e            width;
  logic [WordW-1:0]  lanes;
  logic              take;
  logic              synced;
  logic              boundary;
  logic [CountW-1:0] chosen_index;
  logic [7:0]        chosen_data;

  cpn_gearbox_formal u_harness (
    .clk_i         (clk),
    .rst_ni        (rst_n),
    .width_i       (width),
    .lanes_i       (lanes),
    .take_i        (take),
    .synced_i      (synced),
    .boundary_i    (boundary),
    .chosen_index_i(chosen_index),
    .chosen_data_i (chosen_data)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // bytes of the SYNC code still to send, low byte first
  logic [WordW-1:0] sync_left;
  int unsigned      sync_bytes;

  task automatic drive();
    int unsigned step;
    int unsigned lane;
    step = (u_harness.width_q == Width8) ? 1 : (u_harness.width_q == Width16) ? 2 : 4;
    take = ($urandom_range(3) != 0);
    lanes = $urandom;
    if (!synced && sync_bytes == 0 && $urandom_range(7) == 0) begin
      sync_left = SyncWord;
      sync_bytes = 4;
    end
    if (take && sync_bytes != 0) begin
      for (int unsigned b = 0; b < step && sync_bytes != 0; b++) begin
        lanes[b*8+:8] = sync_left[7:0];
        sync_left = sync_left >> 8;
        sync_bytes--;
      end
    end
    if (take && synced) begin
      lane = 4'(chosen_index - u_harness.bytes_q);
      if (lane < step) begin
        lanes[lane*8+:8] = chosen_data;
      end
    end
    boundary = ($urandom_range(3) == 0);
    width = width_e'($urandom_range(3));
  endtask

  int unsigned chosen_words[3];
  int unsigned sync_matches;
  int unsigned width_changes;
  logic        matched;

  initial begin
    chosen_index = CountW'($urandom);
    chosen_data = 8'($urandom);
    rst_n = 1'b0;
    take = 1'b0;
    synced = 1'b0;
    boundary = 1'b0;
    lanes = '0;
    width = Width32;
    sync_left = '0;
    sync_bytes = 0;
    chosen_words = '{default: 0};
    sync_matches = 0;
    width_changes = 0;
    repeat (3) @(posedge clk);
    #1 rst_n = 1'b1;
    drive();

    for (int unsigned cycle = 0; cycle < Cycles; cycle++) begin
      @(posedge clk);
      if (u_harness.chosen_done) begin
        chosen_words[u_harness.width]++;
      end
      matched = take && !synced && u_harness.word_done;
      sync_matches += matched;
      #1;
      width_changes += (u_harness.width != u_harness.width_past_q);
      // in sync after a match, and out of it now and then at a word boundary as
      // after a header error
      if (matched) begin
        synced = 1'b1;
        sync_bytes = 0;
      end else if (synced && u_harness.bytes_q[1:0] == 2'd0 && $urandom_range(199) == 0) begin
        synced = 1'b0;
      end
      if (cycle % 10000 == 9999) begin
        rst_n = 1'b0;
        synced = 1'b0;
        @(posedge clk);
        #1 rst_n = 1'b1;
      end
      drive();
    end

    if (chosen_words[Width8] == 0 || chosen_words[Width16] == 0 || chosen_words[Width32] == 0
        || sync_matches < 20 || width_changes < 20) begin
      $display("TEST cpn_gearbox_formal FAIL too little traffic: %0d/%0d/%0d chosen words at 8/16/32, %0d syncs, %0d width changes",
               chosen_words[Width8], chosen_words[Width16], chosen_words[Width32], sync_matches, width_changes);
    end else begin
      $display("TEST cpn_gearbox_formal PASS %0d/%0d/%0d chosen words at 8/16/32, %0d syncs, %0d width changes",
               chosen_words[Width8], chosen_words[Width16], chosen_words[Width32], sync_matches, width_changes);
    end
    $finish;
  end

endmodule

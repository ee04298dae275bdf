module cpn_egress_formal_tb;

  import cpn_pkg::*;

  localparam int unsigned Cycles = 40000;

  logic             clk;
  logic             rst_n;
  beat_t            beat;
  logic             beat_valid;
  logic             out_ready;
  logic             pick;
  logic [WordW-1:0] chosen_data;
  width_e           chosen_width;

  cpn_egress_formal u_harness (
    .clk_i         (clk),
    .rst_ni        (rst_n),
    .beat_i        (beat),
    .beat_valid_i  (beat_valid),
    .out_ready_i   (out_ready),
    .pick_i        (pick),
    .chosen_data_i (chosen_data),
    .chosen_width_i(chosen_width)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // packets of random length at one width each, with no CRC word, no stale
  // header and no launched beat, so every beat is forwarded as it is
  logic   stalled;
  width_e packet_width;

  task automatic drive();
    beat_kind_e kinds[4] = '{BeatSync, BeatHeader, BeatConfig, BeatPayload};
    if (!stalled) begin
      if (u_harness.eop_q) begin
        packet_width = width_e'($urandom_range(2));
      end
      beat_valid = ($urandom_range(3) != 0);
      beat = '0;
      beat.data = $urandom;
      beat.tag.kind = kinds[$urandom_range(3)];
      if (beat.tag.kind == BeatSync) begin
        beat.data = SyncWord;
      end
      beat.tag.eop = ($urandom_range(5) == 0);
      beat.tag.sof = 1'($urandom);
      beat.tag.width = packet_width;
      beat.tag.verdict = ($urandom_range(1) != 0) ? VerdictApply : VerdictActive;
      pick = ($urandom_range(3) == 0);
    end
    if (!u_harness.tracking_q) begin
      chosen_data = beat.data;
      chosen_width = packet_width;
    end
    out_ready = ($urandom_range(3) != 0);
    #0;
    stalled = beat_valid && !u_harness.beat_ready;
  endtask

  int unsigned chosen_parts[3];
  int unsigned fullest;

  initial begin
    rst_n = 1'b0;
    beat = '0;
    beat_valid = 1'b0;
    out_ready = 1'b0;
    pick = 1'b0;
    chosen_data = '0;
    chosen_width = Width32;
    packet_width = Width32;
    stalled = 1'b0;
    chosen_parts = '{default: 0};
    fullest = 0;
    repeat (3) @(posedge clk);
    #1 rst_n = 1'b1;
    drive();

    for (int unsigned cycle = 0; cycle < Cycles; cycle++) begin
      @(posedge clk);
      if (rst_n && u_harness.chosen_pop) begin
        chosen_parts[chosen_width]++;
      end
      if (u_harness.owed_q > fullest) begin
        fullest = u_harness.owed_q;
      end
      #1;
      if (cycle % 10000 == 9999) begin
        rst_n = 1'b0;
        @(posedge clk);
        #1 rst_n = 1'b1;
        stalled = 1'b0;
      end
      drive();
    end

    if (chosen_parts[Width8] < 100 || chosen_parts[Width16] < 100 || chosen_parts[Width32] < 100) begin
      $display("TEST cpn_egress_formal FAIL too little traffic: %0d/%0d/%0d chosen transfers at 8/16/32",
               chosen_parts[Width8], chosen_parts[Width16], chosen_parts[Width32]);
    end else begin
      $display("TEST cpn_egress_formal PASS %0d/%0d/%0d chosen transfers at 8/16/32, at most %0d transfers owed",
               chosen_parts[Width8], chosen_parts[Width16], chosen_parts[Width32], fullest);
    end
    $finish;
  end

endmodule

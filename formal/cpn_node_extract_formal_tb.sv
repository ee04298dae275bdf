module cpn_node_extract_formal_tb;

  import cpn_pkg::*;
  import cpn_node_pkg::*;

  localparam int unsigned Cycles = 40000;

  logic            clk;
  logic            rst_n;
  beat_t           beat;
  logic            valid;
  logic            process;
  field_span_t     span;
  segment_switch_t switch_word;
  logic            entry_ready;
  logic            word_ready;
  logic            word_credit;
  logic            pick;
  logic [4:0]      pick_bit;
  logic            chosen_value;

  cpn_node_extract_formal u_harness (
    .clk_i         (clk),
    .rst_ni        (rst_n),
    .beat_i        (beat),
    .valid_i       (valid),
    .process_i     (process),
    .span_i        (span),
    .switch_i      (switch_word),
    .entry_ready_i (entry_ready),
    .word_ready_i  (word_ready),
    .word_credit_i (word_credit),
    .pick_i        (pick),
    .pick_bit_i    (pick_bit),
    .chosen_value_i(chosen_value)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // frames of 1 to 4 payload words behind a header, a field anywhere in the
  // frame, and now and then a mode change once the old field bits have left
  logic        stalled;
  int unsigned frame_left;
  logic        header_process;
  logic        process_live;

  task automatic new_span();
    int unsigned first;
    int unsigned last;
    first = $urandom_range(127);
    last = $urandom_range(127, first);
    span.first_word = FrameLenW'(first / 32);
    span.first_bit = 5'(first % 32);
    span.last_word = FrameLenW'(last / 32);
    span.last_bit = 5'(last % 32);
  endtask

  task automatic drive();
    mode_e next;
    if (!stalled) begin
      valid = ($urandom_range(3) != 0);
      beat = '0;
      switch_word = '0;
      if (frame_left == 0) begin
        beat.tag.kind = BeatHeader;
        beat.data = $urandom;
        frame_left = $urandom_range(4, 1);
        new_span();
        next = mode_e'($urandom_range(2));
        if (u_harness.switch_allowed && next != u_harness.mode_q && $urandom_range(1) == 0) begin
          switch_word.valid = 1'b1;
          switch_word.mode = next;
          switch_word.restart = next != ModeOff;
          switch_word.marker = next == ModeOff;
          header_process = next != ModeOff;
        end else begin
          header_process = (u_harness.mode_q != ModeOff) && ($urandom_range(7) != 0);
        end
      end else begin
        beat.tag.kind = BeatPayload;
        beat.data = $urandom;
      end
      process = process_live;
      pick = ($urandom_range(3) == 0);
    end
    if (!u_harness.tracking_q) begin
      chosen_value = beat.data[pick_bit];
    end
    entry_ready = ($urandom_range(3) != 0);
    word_ready = ($urandom_range(3) != 0);
    word_credit = ($urandom_range(7) != 0);
    #0;
    stalled = valid && !u_harness.ready;
  endtask

  int unsigned picked_words[3];
  int unsigned markers;
  int unsigned switches;

  initial begin
    pick_bit = 5'($urandom);
    chosen_value = 1'b0;
    rst_n = 1'b0;
    beat = '0;
    valid = 1'b0;
    process = 1'b0;
    span = '0;
    switch_word = '0;
    entry_ready = 1'b0;
    word_ready = 1'b0;
    word_credit = 1'b0;
    pick = 1'b0;
    stalled = 1'b0;
    frame_left = 0;
    header_process = 1'b0;
    process_live = 1'b0;
    picked_words = '{default: 0};
    markers = 0;
    switches = 0;
    repeat (3) @(posedge clk);
    #1 rst_n = 1'b1;
    drive();

    for (int unsigned cycle = 0; cycle < Cycles; cycle++) begin
      @(posedge clk);
      if (rst_n) begin
        if (u_harness.picked_pop) begin
          picked_words[u_harness.mode_q]++;
        end
        markers += u_harness.word_valid && u_harness.word.last && word_ready;
        switches += u_harness.take && switch_word.valid;
        if (u_harness.take && beat.tag.kind == BeatPayload) begin
          frame_left--;
        end
        if (u_harness.take && beat.tag.kind == BeatHeader) begin
          process_live = header_process;
        end
      end
      #1;
      if (cycle % 10000 == 9999) begin
        rst_n = 1'b0;
        @(posedge clk);
        #1 rst_n = 1'b1;
        stalled = 1'b0;
        frame_left = 0;
        process_live = 1'b0;
      end
      drive();
    end

    if (picked_words[ModeStream] < 100 || picked_words[ModeCompare] < 100 || markers < 5) begin
      $display("TEST cpn_node_extract_formal FAIL too little traffic: %0d/%0d picked bits in stream/compare words, %0d markers, %0d mode changes",
               picked_words[ModeStream], picked_words[ModeCompare], markers, switches);
    end else begin
      $display("TEST cpn_node_extract_formal PASS %0d/%0d picked bits in stream/compare words, %0d markers, %0d mode changes",
               picked_words[ModeStream], picked_words[ModeCompare], markers, switches);
    end
    $finish;
  end

endmodule

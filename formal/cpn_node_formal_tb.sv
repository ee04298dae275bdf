module cpn_node_formal_tb;

  import cpn_pkg::*;

  localparam int unsigned Frames = 2;
  localparam int unsigned MaxFrameLen = 3;
  localparam int unsigned Runs = 600;
  localparam int unsigned RunCycles = 400;
  localparam int unsigned HeaderBeats = 5;

  logic clk;
  logic rst_n;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // stimulus of one harness
  typedef struct {
    logic                  offer;
    logic [WordW-1:0]      payload;
    logic                  grant;
    logic                  dn_ready;
    logic                  word_ready;
    logic                  resp_offer;
    logic [ShiftWordW-1:0] resp_data;
    logic [EpochW-1:0]     epoch;
    logic [1:0]            frame_len_m1;
    logic                  compare;
    logic                  mask_reload;
    logic [3:0]            field_words;
    logic [6:0]            offset;
    logic [4:0]            sel_beat;
    logic [4:0]            sel_bit;
    logic                  sel_frame;
    logic [1:0]            sel_slot;
    logic [3:0]            sel_word;
    logic [4:0]            sel_shift_bit;
  } drive_t;

  drive_t order;
  drive_t error;

  cpn_node_formal #(
    .Frames     (Frames),
    .MaxFrameLen(MaxFrameLen)
  ) u_order (
    .clk_i          (clk),
    .rst_ni         (rst_n),
    .offer_i        (order.offer),
    .payload_i      (order.payload),
    .grant_i        (order.grant),
    .dn_ready_i     (order.dn_ready),
    .word_ready_i   (order.word_ready),
    .resp_offer_i   (order.resp_offer),
    .resp_data_i    (order.resp_data),
    .epoch_i        (order.epoch),
    .frame_len_m1_i (order.frame_len_m1),
    .compare_i      (order.compare),
    .mask_reload_i  (order.mask_reload),
    .field_words_i  (order.field_words),
    .offset_i       (order.offset),
    .sel_beat_i     (order.sel_beat),
    .sel_bit_i      (order.sel_bit),
    .sel_frame_i    (order.sel_frame),
    .sel_slot_i     (order.sel_slot),
    .sel_word_i     (order.sel_word),
    .sel_shift_bit_i(order.sel_shift_bit)
  );

  cpn_node_formal #(
    .Frames     (Frames),
    .MaxFrameLen(MaxFrameLen),
    .CoreInError(1'b1)
  ) u_error (
    .clk_i          (clk),
    .rst_ni         (rst_n),
    .offer_i        (error.offer),
    .payload_i      (error.payload),
    .grant_i        (error.grant),
    .dn_ready_i     (error.dn_ready),
    .word_ready_i   (error.word_ready),
    .resp_offer_i   (error.resp_offer),
    .resp_data_i    (error.resp_data),
    .epoch_i        (error.epoch),
    .frame_len_m1_i (error.frame_len_m1),
    .compare_i      (error.compare),
    .mask_reload_i  (error.mask_reload),
    .field_words_i  (error.field_words),
    .offset_i       (error.offset),
    .sel_beat_i     (error.sel_beat),
    .sel_bit_i      (error.sel_bit),
    .sel_frame_i    (error.sel_frame),
    .sel_slot_i     (error.sel_slot),
    .sel_word_i     (error.sel_word),
    .sel_shift_bit_i(error.sel_shift_bit)
  );

  // a legal layout and tracked bits, chosen at random
  function automatic drive_t choose();
    drive_t      d;
    int unsigned frame_len;
    int unsigned width;
    int unsigned most;
    int unsigned position;
    int unsigned ordinal;
    d = '{default: '0};
    d.epoch = EpochW'($urandom);
    d.frame_len_m1 = 2'($urandom_range(MaxFrameLen - 1));
    frame_len = d.frame_len_m1 + 1;
    d.compare = 1'($urandom);
    d.mask_reload = 1'($urandom);
    width = d.compare ? CompareWordBits : StreamWordBits;
    most = (32 * frame_len) / width;
    if (most > (d.compare ? MaxCompareField / CompareWordBits : MaxStreamField / StreamWordBits)) begin
      most = d.compare ? MaxCompareField / CompareWordBits : MaxStreamField / StreamWordBits;
    end
    d.field_words = 4'($urandom_range(most, 1));
    d.offset = 7'($urandom_range(32 * frame_len - d.field_words * width));
    d.sel_frame = 1'($urandom_range(Frames - 1));
    d.sel_word = 4'($urandom_range(d.field_words - 1));
    d.sel_shift_bit = 5'($urandom_range(width - 1));
    if ($urandom_range(1)) begin
      // a field bit
      position = d.offset + d.sel_word * width + d.sel_shift_bit;
      d.sel_slot = 2'(position / 32);
      d.sel_bit = 5'(position % 32);
      d.sel_beat = 5'(HeaderBeats + d.sel_frame * (frame_len + 1) + d.sel_slot);
    end else begin
      d.sel_beat = 5'($urandom_range(HeaderBeats + Frames * (frame_len + 1) - 1));
      d.sel_bit = 5'($urandom);
      if (d.sel_beat >= HeaderBeats) begin
        d.sel_frame = 1'((d.sel_beat - HeaderBeats) / (frame_len + 1));
        d.sel_slot = 2'((d.sel_beat - HeaderBeats) % (frame_len + 1));
        position = d.sel_slot * 32 + d.sel_bit;
        if (d.sel_slot < frame_len && position >= d.offset && position < d.offset + d.field_words * width) begin
          ordinal = position - d.offset;
          d.sel_word = 4'(ordinal / width);
          d.sel_shift_bit = 5'(ordinal % width);
        end
      end
    end
    return d;
  endfunction

  // random handshakes that keep the valid and ready rule
  logic order_up_stall;
  logic order_resp_stall;
  logic error_up_stall;
  logic error_resp_stall;

  task automatic step();
    if (!order_up_stall) begin
      order.offer = ($urandom_range(3) != 0);
      order.payload = WordW'($urandom);
    end
    if (!order_resp_stall) begin
      order.resp_offer = ($urandom_range(2) != 0);
      order.resp_data = ShiftWordW'($urandom);
    end
    order.grant = ($urandom_range(3) != 0);
    order.dn_ready = ($urandom_range(3) != 0);
    order.word_ready = ($urandom_range(3) != 0);

    error.offer = 1'b1;
    if (!error_up_stall) begin
      error.payload = WordW'($urandom);
    end
    if (!error_resp_stall) begin
      error.resp_offer = (u_error.resp_count_q < u_error.words_sent_q[3]) || ($urandom_range(1) != 0);
      error.resp_data = ShiftWordW'($urandom);
    end
    error.grant = ($urandom_range(3) != 0);
    error.dn_ready = ($urandom_range(3) != 0);
    error.word_ready = 1'($urandom);
    #0;
    order_up_stall = u_order.up_valid && !u_order.up_ready;
    order_resp_stall = u_order.resp_valid && !u_order.resp_ready;
    error_up_stall = u_error.up_valid && !u_error.up_ready;
    error_resp_stall = u_error.resp_valid && !u_error.resp_ready;
  endtask

  int unsigned word_checks;
  int unsigned field_checks;
  int unsigned other_checks;
  int unsigned longest_wait;
  int unsigned complete_runs;

  initial begin
    word_checks = 0;
    field_checks = 0;
    other_checks = 0;
    longest_wait = 0;
    complete_runs = 0;
    for (int unsigned run = 0; run < Runs; run++) begin
      rst_n = 1'b0;
      order = choose();
      error = choose();
      order_up_stall = 1'b0;
      order_resp_stall = 1'b0;
      error_up_stall = 1'b0;
      error_resp_stall = 1'b0;
      repeat (2) @(posedge clk);
      #1 rst_n = 1'b1;
      step();
      for (int unsigned cycle = 0; cycle < RunCycles; cycle++) begin
        @(posedge clk);
        word_checks += u_order.track_check;
        field_checks += u_order.sel_check && u_order.sel_in_field;
        other_checks += u_order.sel_check && !u_order.sel_in_field;
        if (u_error.wait_q > longest_wait) begin
          longest_wait = u_error.wait_q;
        end
        #1;
        step();
      end
      complete_runs += (u_order.out_count_q == u_order.total_beats)
          && (u_order.words_q == u_order.total_words);
    end

    if (word_checks < Runs / 2 || field_checks < Runs / 8 || other_checks < Runs / 8
        || complete_runs < Runs * 3 / 4 || longest_wait == 0) begin
      $display("TEST cpn_node_formal FAIL too little traffic: %0d word, %0d field, %0d other checks, %0d complete runs, longest wait %0d",
               word_checks, field_checks, other_checks, complete_runs, longest_wait);
    end else begin
      $display("TEST cpn_node_formal PASS %0d word, %0d field, %0d other checks, %0d of %0d runs complete, longest stage B wait %0d",
               word_checks, field_checks, other_checks, complete_runs, Runs, longest_wait);
    end
    $finish;
  end

endmodule

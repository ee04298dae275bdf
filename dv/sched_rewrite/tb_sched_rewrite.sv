module tb_sched_rewrite #(
  parameter int unsigned NumCores = 4
);

  timeunit 1ns;
  timeprecision 1ps;

  import cpn_pkg::WordW;
  import cpn_sched_pkg::*;
  import cpn_prng_pkg::prng;
  import sched_rewrite_tb_pkg::*;

  localparam real HalfPeriod = 1.25;
  localparam longint unsigned OpCycleLimit = 200000;

  logic              clk;
  logic              rst_n;
  logic              start;
  logic [TileIdW-1:0] tile;
  logic [RunNumberW-1:0] run;
  logic [WordW-1:0]  epoch;
  logic              cmd_valid;
  rw_cmd_t           cmd;
  logic              cmd_ready;
  logic              abort;
  logic              done;
  rw_status_t        status;
  logic              word_valid;
  dma_word_t         word;
  logic              word_ready;
  logic [WordW-1:0]  out_data;
  logic              out_valid;
  logic              out_ready;
  pkt_count_t        sent;

  cpn_sched_rewrite u_dut (
    .clk_i       (clk),
    .rst_ni      (rst_n),
    .start_i     (start),
    .tile_i      (tile),
    .run_i       (run),
    .epoch_i     (epoch),
    .cmd_valid_i (cmd_valid),
    .cmd_i       (cmd),
    .cmd_ready_o (cmd_ready),
    .abort_i     (abort),
    .done_o      (done),
    .status_o    (status),
    .word_valid_i(word_valid),
    .word_i      (word),
    .word_ready_o(word_ready),
    .out_data_o  (out_data),
    .out_valid_o (out_valid),
    .out_ready_i (out_ready),
    .sent_o      (sent)
  );

  // environment
  string           test_name;
  longint unsigned seed;
  rw_model         model;
  image_gen        gen;
  prng             rng_test;
  prng             rng_in;
  prng             rng_out;
  longint          cycle;
  int unsigned     errors;
  string           first_error;
  int unsigned     runs;

  // stimulus knobs
  int unsigned     gap_percent;
  int unsigned     ready_percent;
  int unsigned     flip_percent;
  int unsigned     resp_percent;
  int unsigned     cut_percent;
  int unsigned     abort_percent;
  int unsigned     empty_percent;
  int unsigned     reset_percent;
  int unsigned     packets_max;
  bit              check_rate;

  // outcome counts
  int unsigned     outcome[int];
  int unsigned     reached[string];
  int unsigned     ops;
  int unsigned     filler_ops;
  int unsigned     words_checked;
  int unsigned     rate_checks;
  int unsigned     resets;
  bit              op_reset;

  // image feed
  logic [31:0]     feed_data[$];
  logic [1:0]      feed_resp[$];
  int unsigned     feed_len;
  int unsigned     feed_pos;
  bit              feeding;
  longint          first_take;
  longint          last_take;
  int unsigned     abort_wait;
  bit              abort_sent;

  // stream out
  logic [31:0]     seen[$];
  longint          seen_cycle[$];
  int unsigned     seen_sync;
  int unsigned     seen_config;
  int unsigned     seen_data;

  initial clk = 1'b0;
  always #(HalfPeriod) clk = ~clk;

  function automatic void fail(input string text);
    errors++;
    if (errors == 1) first_error = text;
    if (errors <= 10) $display("%0t ERROR %s", $time, text);
  endfunction

  always @(posedge clk) begin
    cycle <= cycle + 1;
  end

  // flash side, abort and network side
  always @(posedge clk) begin
    if (rst_n) begin
      if (word_valid && word_ready) begin
        if (feed_pos == 0) first_take = cycle;
        last_take = cycle;
        feed_pos++;
      end
      if (!feeding) begin
        word_valid <= 1'b0;
      end else if (!(word_valid && !word_ready)) begin
        if (feed_pos < feed_len && !rng_in.percent(gap_percent)) begin
          word_valid <= 1'b1;
          word.data <= feed_data[feed_pos];
          word.resp <= feed_resp[feed_pos];
          word.last <= (feed_pos + 1 == feed_len);
        end else begin
          word_valid <= 1'b0;
          word <= dma_word_t'(rng_in.next());
        end
      end

      abort <= 1'b0;
      if (abort_wait != 0) begin
        abort_wait--;
        if (abort_wait == 0) begin
          abort <= 1'b1;
          abort_sent = 1'b1;
        end
      end

      if (out_valid && out_ready) begin
        seen.push_back(out_data);
        seen_cycle.push_back(cycle);
      end
      seen_sync += sent.sync;
      seen_config += sent.cfg;
      seen_data += sent.data;
      out_ready <= rng_out.percent(ready_percent);
    end
  end

  task automatic run_op(input rw_op_e op, input int unsigned length, input logic [31:0] base,
                        input bit retarget, input bit with_abort);
    rw_cmd_t    command;
    rw_status_t got;
    longint     waited;
    int unsigned taken;
    longint     reset_at;

    if (seen.size() != 0) begin
      fail($sformatf("%0d words left the rewriter after its done", seen.size()));
    end
    seen.delete();
    seen_cycle.delete();
    seen_sync = 0;
    seen_config = 0;
    seen_data = 0;
    feed_pos = 0;
    feed_len = (op == RwOpStream) ? length : 0;
    feeding = (op == RwOpStream);
    abort_sent = 1'b0;

    command.op = op;
    command.retarget = retarget;
    command.length = DmaLenW'(length);
    command.base = base;
    cmd <= command;
    cmd_valid <= 1'b1;
    @(posedge clk);
    while (!cmd_ready) @(posedge clk);
    cmd_valid <= 1'b0;
    cmd <= rw_cmd_t'({rng_test.next(), rng_test.next()});
    if (with_abort) abort_wait = rng_test.range(1, length + 8);
    reset_at = rng_test.percent(reset_percent) ? longint'(rng_test.range(1, length + 12)) : 0;
    op_reset = 1'b0;

    waited = 0;
    while (!done && waited < OpCycleLimit) begin
      @(posedge clk);
      waited++;
      if (!done && waited == reset_at) begin
        reset_in_op();
        return;
      end
    end
    got = status;
    abort_wait = 0;
    feeding = 1'b0;
    if (!done) begin
      fail($sformatf("operation not done after %0d cycles", OpCycleLimit));
      return;
    end
    ops++;

    // the model walks the words that the rewriter took before an abort, or the whole image
    if (op == RwOpReset) begin
      model.reset_sequence();
    end else begin
      taken = abort_sent ? feed_pos : length;
      model.stream(feed_data, feed_resp, base, retarget, length, taken);
    end

    if (seen.size() != model.words.size()) begin
      fail($sformatf("op %0d: %0d words sent, model %0d (error %s)", ops, seen.size(),
                     model.words.size(), error_name(model.error)));
    end
    foreach (model.words[i]) begin
      if (i < seen.size()) begin
        words_checked++;
        if (seen[i] !== model.words[i]) begin
          fail($sformatf("op %0d word %0d: sent %08h, model %08h (error %s)", ops, i, seen[i],
                         model.words[i], error_name(model.error)));
          break;
        end
      end
    end
    if (int'(got.error) != model.error || got.addr !== model.error_addr) begin
      fail($sformatf("op %0d: status %s at %08h, model %s at %08h", ops,
                     error_name(int'(got.error)), got.addr, error_name(model.error),
                     model.error_addr));
    end
    if (seen_sync != model.sync_count || seen_config != model.config_count
        || seen_data != model.data_count) begin
      fail($sformatf("op %0d: sent %0d/%0d/%0d SYNC/CONFIG/DATA, model %0d/%0d/%0d", ops,
                     seen_sync, seen_config, seen_data, model.sync_count, model.config_count,
                     model.data_count));
    end
    if (outcome.exists(model.error)) outcome[model.error]++;
    else outcome[model.error] = 1;
    if (model.filler_words != 0) filler_ops++;
    if (op == RwOpStream && model.error != CodeNone) begin
      if (reached.exists(place_key(model.error, model.error_place))) begin
        reached[place_key(model.error, model.error_place)]++;
      end else begin
        reached[place_key(model.error, model.error_place)] = 1;
      end
    end

    // one word a cycle in and out when neither side stalls
    if (check_rate && model.error == CodeNone && seen.size() > 1) begin
      rate_checks++;
      if (seen_cycle[seen.size()-1] - seen_cycle[0] != longint'(seen.size() - 1)) begin
        fail($sformatf("op %0d: %0d words left over %0d cycles", ops, seen.size(),
                       seen_cycle[seen.size()-1] - seen_cycle[0] + 1));
      end
      if (op == RwOpStream && last_take - first_take != longint'(length - 1)) begin
        fail($sformatf("op %0d: %0d words taken over %0d cycles", ops, length,
                       last_take - first_take + 1));
      end
    end
    seen.delete();
    seen_cycle.delete();
  endtask

  // asynchronous reset in mid-operation, released on a clock edge
  task automatic reset_in_op();
    #(HalfPeriod / 3);
    rst_n = 1'b0;
    resets++;
    op_reset = 1'b1;
    model.reset();
    feeding = 1'b0;
    abort_wait = 0;
    repeat (rng_test.range(1, 3)) begin
      @(posedge clk);
      if (out_valid !== 1'b0 || word_ready !== 1'b0 || done !== 1'b0) begin
        fail("stream or image handshake offered in reset");
      end
    end
    rst_n <= 1'b1;
    seen.delete();
    seen_cycle.delete();
  endtask

  // one image with the faults of the test
  task automatic stream_op(input bit retarget);
    logic [31:0] image[$];
    int unsigned length;
    int unsigned index;
    int unsigned bit_index;
    logic [31:0] base;
    bit          with_abort;

    gen.build(image, retarget, rng_test.range(1, packets_max));
    feed_data = image;
    feed_resp.delete();
    foreach (image[i]) feed_resp.push_back(rng_test.percent(50) ? 2'd0 : 2'd1);
    if (image.size() != 0 && rng_test.percent(flip_percent)) begin
      repeat (rng_test.range(1, 2)) begin
        index = rng_test.below(image.size());
        bit_index = rng_test.below(32);
        feed_data[index][bit_index] = ~feed_data[index][bit_index];
      end
    end
    if (image.size() != 0 && rng_test.percent(resp_percent)) begin
      index = rng_test.below(image.size());
      feed_resp[index] = rng_test.percent(50) ? 2'd2 : 2'd3;
    end
    length = image.size();
    if (length != 0 && rng_test.percent(cut_percent)) length = rng_test.below(length);
    if (rng_test.percent(empty_percent)) length = 0;
    base = 32'(rng_test.next()) & 32'hFFFF_FFFC;
    with_abort = rng_test.percent(abort_percent);
    run_op(RwOpStream, length, base, retarget, with_abort);
  endtask

  // the run number is held for the whole run, the tile and epoch only at the start
  task automatic run_start();
    run_start_with(rng_test.below(TileLimit), RunNumberW'(rng_test.range(1, 65535)),
                   32'(rng_test.next()));
  endtask

  task automatic run_start_with(input int unsigned run_tile,
                                input logic [RunNumberW-1:0] run_number,
                                input logic [31:0] epoch_reg);
    start <= 1'b1;
    tile <= TileIdW'(run_tile);
    run <= run_number;
    epoch <= epoch_reg;
    @(posedge clk);
    start <= 1'b0;
    tile <= TileIdW'(rng_test.next());
    epoch <= 32'(rng_test.next());
    model.run_start(run_tile, run_number, epoch_reg);
    gen.new_run(run_tile);
  endtask

  // one good CONFIG packet, whatever faults the test draws elsewhere
  task automatic config_op();
    logic [31:0] image[$];
    int unsigned saved[4];
    saved = '{gen.foreign_percent, gen.source_percent, gen.records_percent,
              gen.global_percent};
    gen.foreign_percent = 0;
    gen.source_percent = 0;
    gen.records_percent = 0;
    gen.global_percent = 0;
    gen.add_config(image, 1'b1);
    {gen.foreign_percent, gen.source_percent, gen.records_percent, gen.global_percent} =
        {saved[0], saved[1], saved[2], saved[3]};
    feed_data = image;
    feed_resp.delete();
    foreach (image[i]) feed_resp.push_back(2'd0);
    run_op(RwOpStream, image.size(), 32'h0000_1000, 1'b1, 1'b0);
  endtask

  function automatic void expect_last_epoch(input string step, input bit [2:0] expected);
    if (model.error != CodeNone || model.last_epoch != expected) begin
      fail($sformatf("%s: last epoch %0d (error %s), expected %0d", step, model.last_epoch,
                     error_name(model.error), expected));
    end
  endfunction

  // Runs whose EPOCH value still shows the active and pending epochs of the
  // run before must go on after that run's last epoch. The expected epochs
  // are worked out by hand from the allocation rule. Every step stops on the
  // first error, because a rewriter that never finishes would hold the next
  // command forever.
  task automatic stale_epoch_step(input string step, input bit stream, input bit [2:0] expected);
    if (errors != 0) return;
    if (stream) config_op();
    else run_op(RwOpReset, 0, '0, 1'b0, 1'b0);
    if (errors == 0) expect_last_epoch(step, expected);
  endtask

  task automatic stale_epoch_runs();
    int unsigned saved_reset_percent;
    saved_reset_percent = reset_percent;
    reset_percent = 0;

    // active 0: reset 1, CONFIG 2, error sequence 3
    run_start_with(0, 16'd1, 32'h0000_0010);
    stale_epoch_step("first run reset", 1'b0, 3'd1);
    stale_epoch_step("first run CONFIG", 1'b1, 3'd2);
    stale_epoch_step("first run error sequence", 1'b0, 3'd3);

    // active 1 and pending 2 from the first run: reset 4, CONFIG 5
    if (errors == 0) run_start_with(1, 16'd2, 32'h0000_1211);
    stale_epoch_step("second run reset", 1'b0, 3'd4);
    stale_epoch_step("second run CONFIG", 1'b1, 3'd5);

    // active 6 and pending 7 are skipped after 5: reset 0
    if (errors == 0) run_start_with(2, 16'd3, 32'h0000_1716);
    stale_epoch_step("third run reset", 1'b0, 3'd0);

    reset_percent = saved_reset_percent;
  endtask

  function automatic void configure();
    gap_percent = 20;
    ready_percent = 70;
    flip_percent = 0;
    resp_percent = 0;
    cut_percent = 0;
    abort_percent = 0;
    empty_percent = 2;
    reset_percent = 0;
    packets_max = 6;
    check_rate = 1'b0;
    gen.foreign_percent = 0;
    gen.source_percent = 0;
    gen.records_percent = 0;
    gen.type_percent = 0;
    gen.epoch_percent = 0;
    gen.reserved_percent = 20;
    gen.global_percent = 0;
    gen.long_frame_percent = 10;
    case (test_name)
      "basic": ;
      "full_rate": begin
        gap_percent = 0;
        ready_percent = 100;
        empty_percent = 0;
        check_rate = 1'b1;
      end
      "backpressure": begin
        gap_percent = 50;
        ready_percent = 25;
      end
      "flips": flip_percent = 60;
      "format": begin
        cut_percent = 15;
        gen.foreign_percent = 6;
        gen.source_percent = 4;
        gen.records_percent = 4;
        gen.type_percent = 3;
        gen.epoch_percent = 6;
        gen.global_percent = 6;
      end
      "axi": resp_percent = 40;
      "abort": begin
        abort_percent = 50;
        ready_percent = 60;
      end
      "resets": begin
        reset_percent = 25;
        flip_percent = 10;
        resp_percent = 10;
        abort_percent = 10;
      end
      "random": begin
        gap_percent = rng_test.range(0, 40);
        ready_percent = rng_test.range(40, 100);
        flip_percent = 15;
        resp_percent = 10;
        cut_percent = 5;
        abort_percent = 10;
        gen.foreign_percent = 2;
        gen.source_percent = 1;
        gen.records_percent = 1;
        gen.type_percent = 1;
        gen.epoch_percent = 2;
        gen.global_percent = 2;
      end
      default: fail($sformatf("unknown test %s", test_name));
    endcase
  endfunction

  function automatic string place_key(input int code, input rw_model::place_e place);
    return {error_name(code), " at ", place.name()};
  endfunction

  function automatic int unsigned reached_at(input int code, input rw_model::place_e place);
    return reached.exists(place_key(code, place)) ? reached[place_key(code, place)] : 0;
  endfunction

  // every place of a packet where the test's fault must have been found
  function automatic void need_places(input int code, input rw_model::place_e places[]);
    foreach (places[i]) begin
      if (reached_at(code, places[i]) == 0) begin
        fail($sformatf("no %s found %s", error_name(code), places[i].name()));
      end
    end
  endfunction

  function automatic int unsigned count_of(input int code);
    return outcome.exists(code) ? outcome[code] : 0;
  endfunction

  // a fault test that never reached its faults proves nothing
  function automatic void check_reach();
    rw_model::place_e axi_places[] = '{rw_model::AtHeader, rw_model::AtGlobal, rw_model::AtRecord,
                                       rw_model::AtConfigCrc, rw_model::AtPayload,
                                       rw_model::AtFrameCrc};
    int unsigned found;
    case (test_name)
      "flips": begin
        if (count_of(CodeFlash) < 10) fail("fewer than 10 flash data errors");
        need_places(CodeFlash, '{rw_model::AtHeader, rw_model::AtConfigCrc,
                                 rw_model::AtFrameCrc});
      end
      "format": begin
        if (count_of(CodeFormat) < 10) fail("fewer than 10 format errors");
        need_places(CodeFormat, '{rw_model::AtHeader, rw_model::AtGlobal, rw_model::AtRecord,
                                  rw_model::AtPayload});
      end
      "axi": begin
        if (count_of(CodeSlave) < 5 || count_of(CodeDecode) < 5) begin
          fail("fewer than 5 of each AXI error");
        end
        foreach (axi_places[i]) begin
          found = reached_at(CodeSlave, axi_places[i]) + reached_at(CodeDecode, axi_places[i]);
          if (found == 0) fail($sformatf("no AXI error found %s", axi_places[i].name()));
        end
      end
      "abort": begin
        if (count_of(CodeAbort) < 10) fail("fewer than 10 aborts");
        need_places(CodeAbort, '{rw_model::AtHeader, rw_model::AtPayload});
      end
      "random": begin
        if (count_of(CodeFlash) == 0 || count_of(CodeFormat) == 0 || count_of(CodeAbort) == 0
            || count_of(CodeSlave) + count_of(CodeDecode) == 0) begin
          fail("not every error kind was reached");
        end
      end
      "full_rate": if (rate_checks < 50) fail("fewer than 50 operations checked for rate");
      "resets": if (resets < 10) fail("fewer than 10 resets in mid-operation");
      default: ;
    endcase
    if (test_name != "basic" && test_name != "full_rate" && test_name != "backpressure"
        && filler_ops < 5) begin
      fail("fewer than 5 operations ended with filler");
    end
    if (count_of(CodeNone) < 20) fail("fewer than 20 operations without error");
  endfunction

  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "basic";
    if (!$value$plusargs("seed=%d", seed)) seed = longint'($urandom());
    if (!$value$plusargs("runs=%d", runs)) runs = 80;
    model = new();
    gen = new(seed ^ 64'h5EED_0000_0000_0001);
    rng_test = new(seed ^ 64'h5EED_0000_0000_0002);
    rng_in = new(seed ^ 64'h5EED_0000_0000_0003);
    rng_out = new(seed ^ 64'h5EED_0000_0000_0004);
    errors = 0;
    resets = 0;
    cycle = 0;
    configure();

    rst_n = 1'b0;
    start = 1'b0;
    tile = '0;
    run = '0;
    epoch = '0;
    cmd_valid = 1'b0;
    cmd = '0;
    abort = 1'b0;
    word_valid = 1'b0;
    word = '0;
    out_ready = 1'b0;
    feeding = 1'b0;
    abort_wait = 0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    repeat (2) @(posedge clk);

    stale_epoch_runs();

    for (int unsigned r = 0; r < runs && errors == 0; r++) begin
      run_start();
      run_op(RwOpReset, 0, '0, 1'b0, 1'b0);
      if (op_reset) continue;
      repeat (rng_test.range(1, 6)) begin
        if (errors != 0) break;
        repeat (rng_test.below(4)) @(posedge clk);
        stream_op(rng_test.percent(50));
        if (op_reset) break;
        if (model.error != CodeNone) begin
          run_op(RwOpReset, 0, '0, 1'b0, 1'b0);
          break;
        end
      end
    end

    if (errors == 0) check_reach();
    $display("ops %0d, words %0d, none %0d, flash %0d, slverr %0d, decerr %0d", ops,
             words_checked, count_of(CodeNone), count_of(CodeFlash), count_of(CodeSlave),
             count_of(CodeDecode));
    $display("format %0d, abort %0d, filler %0d, resets %0d", count_of(CodeFormat),
             count_of(CodeAbort), filler_ops, resets);
    foreach (reached[key]) $display("%s: %0d", key, reached[key]);
    if (errors != 0) begin
      $display("TEST %s FAIL %s", test_name, first_error);
      $error("test failed");
    end else begin
      $display("TEST %s PASS (%0d cycles)", test_name, cycle);
    end
    $finish;
  end

endmodule

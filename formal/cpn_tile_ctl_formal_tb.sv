module cpn_tile_ctl_formal_tb;

  import cpn_pkg::*;

  localparam int unsigned Cycles = 60000;
  localparam int unsigned Handshakes = 4;
  localparam int unsigned Iso = 1;
  localparam int unsigned Occ = 3;

  logic                  clk;
  logic                  bus_rst_n;
  logic                  tile_rst_n;
  logic                  test_req;
  logic                  abort;
  core_word_t            word;
  logic                  word_valid;
  logic                  resp_taken;
  logic [   SettleW-1:0] settle;
  logic [  TimeoutW-1:0] timeout_setting [Handshakes];
  logic [Handshakes-1:0] ack;

  int unsigned grants;
  int unsigned captures;
  int unsigned capture_errors;
  int unsigned glitches;
  int unsigned timeouts;
  int unsigned resets;
  int unsigned scan_losses;

  cpn_tile_ctl_formal u_harness (
      .clk_i          (clk),
      .bus_rst_ni     (bus_rst_n),
      .tile_ctl_rst_ni(tile_rst_n),
      .test_req_i     (test_req),
      .abort_i        (abort),
      .word_i         (word),
      .word_valid_i   (word_valid),
      .resp_taken_i   (resp_taken),
      .lbist_i        (1'b0),
      .lbist_compact_i(1'b0),
      .lbist_final_i  (1'b0),
      .settle_i       (settle),
      .drain_timeout_i(timeout_setting[0]),
      .iso_timeout_i  (timeout_setting[1]),
      .reset_timeout_i(timeout_setting[2]),
      .occ_timeout_i  (timeout_setting[3]),
      .drain_ack_i    (ack[0]),
      .iso_ack_i      (ack[Iso]),
      .tile_rst_ack_i (ack[2]),
      .occ_ack_i      (ack[Occ])
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // far sides that follow their request after a delay, now and then too late
  int unsigned delay[Handshakes];
  int unsigned glitch_left;

  always @(posedge clk) begin
    #1;
    for (int h = 0; h < Handshakes; h++) begin
      if (ack[h] == u_harness.port_req[h]) begin
        delay[h] = ($urandom_range(24) == 0) ? $urandom_range(80, 30) : $urandom_range(8, 1);
      end else if (delay[h] > 0) begin
        delay[h]--;
      end else begin
        ack[h] = u_harness.port_req[h];
      end
    end

    // the isolation ack drops for a few cycles, mostly while a capture waits
    // or is about to be asked for
    if (glitch_left > 0) begin
      glitch_left--;
      ack[Iso] = (glitch_left == 0);
    end else if (ack[Iso] && u_harness.iso_req &&
                 ($urandom_range((u_harness.occ_req || u_harness.u_seq.state_q == 3'd3) ? 6 : 400)
                  == 0)) begin
      glitch_left = $urandom_range(4, 1);
      ack[Iso] = 1'b0;
    end
  end

  // counts
  always @(posedge clk) begin
    if (u_harness.started_q && bus_rst_n && tile_rst_n) begin
      grants += !u_harness.u_tile.grant_q && u_harness.u_tile.permit;
      captures += u_harness.capture_done;
      capture_errors += u_harness.capture_err;
      glitches += u_harness.occ_req && u_harness.iso_req && !ack[Iso];
      timeouts += $countones(u_harness.timeout);
      scan_losses += u_harness.scan_lost;
    end
  end

  // A core slice offers init and shift words of stream patterns only under the
  // grant, ends a test with a marker and drops its test request once the
  // sequencer is idle. It aborts a running test whose grant is lost.
  logic taken;
  logic ending;
  logic running;

  always @(posedge clk) begin
    taken = word_valid && u_harness.u_seq.word_ready_o;
    #1;
    if (!u_harness.rst_bus_n) begin
      word_valid = 1'b0;
      ending = 1'b0;
      running = 1'b0;
      abort = 1'b0;
      test_req = 1'b0;
    end else begin
      abort = running && !u_harness.grant;
      running = test_req && (running || u_harness.grant);
      if (!word_valid || taken) begin
        word_valid = u_harness.grant && test_req && !ending && ($urandom_range(3) != 0);
        word.last = 1'b0;
        word.restart = 1'b0;
        word.mode = ModeStream;
        word.mask_reload = 1'b0;
        word.data = ShiftWordW'($urandom);
        // a test in error is ended soon, as by a layout that turns the core off
        if ($urandom_range(!test_req ? 100 : (u_harness.u_seq.state_q == 3'd5) ? 20 : 1500) == 0) begin
          if (!test_req) begin
            test_req = 1'b1;
          end else begin
            ending = 1'b1;
            word.last = 1'b1;
            word_valid = 1'b1;
          end
        end
      end
      if (ending && !word_valid && u_harness.u_seq.idle_o && !u_harness.capture_req) begin
        test_req = 1'b0;
        ending = 1'b0;
      end
    end
    resp_taken = (u_harness.u_seq.owed_q != '0) && ($urandom_range(1) == 0);
  end

  task automatic pulse_reset(ref logic rst_n, input int unsigned cycles);
    rst_n = 1'b0;
    repeat (cycles) @(posedge clk);
    #1 rst_n = 1'b1;
  endtask

  initial begin
    bus_rst_n = 1'b0;
    tile_rst_n = 1'b0;
    test_req = 1'b0;
    abort = 1'b0;
    ending = 1'b0;
    running = 1'b0;
    word = '0;
    word_valid = 1'b0;
    resp_taken = 1'b0;
    settle = SettleW'(3);
    ack = '0;
    glitch_left = 0;
    for (int h = 0; h < Handshakes; h++) begin
      delay[h] = 0;
      timeout_setting[h] = TimeoutW'(24 + 8 * h);
    end
    grants = 0;
    captures = 0;
    capture_errors = 0;
    glitches = 0;
    timeouts = 0;
    resets = 0;
    scan_losses = 0;
    repeat (6) @(posedge clk);
    #1 bus_rst_n = 1'b1;
    tile_rst_n = 1'b1;

    for (int unsigned cycle = 0; cycle < Cycles; cycle++) begin
      @(posedge clk);
      #1;
      // resets of either domain in mid-traffic, some a single cycle long, and
      // new settings while the controller is in reset
      if (cycle % 4000 == 3999) begin
        resets++;
        if (cycle % 12000 == 3999) begin
          pulse_reset(bus_rst_n, $urandom_range(3, 1));
        end else if (cycle % 12000 == 7999) begin
          pulse_reset(tile_rst_n, $urandom_range(3, 1));
        end else begin
          tile_rst_n = 1'b0;
          repeat (3) @(posedge clk);
          #1 settle = SettleW'($urandom_range(5));
          for (int h = 0; h < Handshakes; h++) begin
            timeout_setting[h] = TimeoutW'($urandom_range(40, 2));
          end
          repeat (3) @(posedge clk);
          #1 tile_rst_n = 1'b1;
        end
      end
    end

    if (grants == 0 || captures == 0 || capture_errors == 0 || glitches == 0 || timeouts == 0 ||
        scan_losses == 0) begin
      $display("TEST cpn_tile_ctl_formal FAIL too little traffic: %0d grants, %0d captures, %0d capture errors, %0d isolation drops under an OCC request, %0d timeouts, %0d resets, %0d scan losses",
               grants, captures, capture_errors, glitches, timeouts, resets, scan_losses);
    end else begin
      $display("TEST cpn_tile_ctl_formal PASS %0d grants, %0d captures, %0d capture errors, %0d isolation drops under an OCC request, %0d timeouts, %0d resets, %0d scan losses",
               grants, captures, capture_errors, glitches, timeouts, resets, scan_losses);
    end
    $finish;
  end

endmodule

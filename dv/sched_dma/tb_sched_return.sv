// Return checker bench. The bench sends packets with their sent pulses,
// passes them through an in-order network stand-in with programmable latency
// and faults, and checks the outcome of every wait against the outcome table.
// Words of an earlier run can be put ahead of a run's own returns.
module tb_sched_return
  import cpn_sched_pkg::*;
#(
  parameter int unsigned NumCores = 1
);

  timeunit 1ns;
  timeprecision 1ps;

  localparam realtime ClkPeriod = 2.5;
  localparam logic [31:0] Sync = 32'hF4C3_5A96;
  localparam int unsigned Latency = 12;
  localparam int unsigned SlowLatency = 300;

  typedef enum int unsigned {
    FaultNone,
    FaultDrop,
    FaultDuplicate,
    FaultCrc,
    FaultHeader,
    FaultType
  } fault_e;

  typedef struct {
    logic [31:0]     data;
    longint unsigned due;
  } flight_t;

  typedef struct {
    error_e          status;
    longint unsigned at;
  } outcome_t;

  logic                      clk;
  logic                      rst_n;
  logic [31:0]               in_data;
  logic                      in_valid;
  logic                      in_ready;
  pkt_count_t                sent;
  logic [RunNumberW-1:0]     run;
  logic                      clear;
  logic                      start;
  logic                      wait_pulse;
  logic                      drain;
  logic [ReturnTimeoutW-1:0] timeout;
  logic                      done;
  error_e                    status;

  string           test_name;
  int unsigned     failures;
  int unsigned     checks;
  string           first_failure;
  longint unsigned cycle;
  longint unsigned last_return;
  flight_t         flight[$];
  int unsigned     seed;
  bit              blackhole;
  logic [31:0]     words[$];
  outcome_t        outcomes[$];
  bit              in_wait;
  bit              wait_with_last;
  int unsigned     latency;

  cpn_sched_return u_return (
    .clk_i     (clk),
    .rst_ni    (rst_n),
    .in_data_i (in_data),
    .in_valid_i(in_valid),
    .in_ready_o(in_ready),
    .sent_i    (sent),
    .run_i     (run),
    .clear_i   (clear),
    .start_i   (start),
    .wait_i    (wait_pulse),
    .drain_i   (drain),
    .timeout_i (timeout),
    .done_o    (done),
    .status_o  (status)
  );

  initial begin
    clk = 1'b0;
    forever #(ClkPeriod / 2) clk = ~clk;
  end

  function automatic void fail(string text);
    failures++;
    if (first_failure == "") first_failure = text;
    $error("%s", text);
  endfunction

  // check codes written out bit by bit, apart from the package functions
  function automatic logic [7:0] check8(logic [31:0] word);
    logic [7:0] c;
    c = 8'h00;
    for (int i = 31; i >= 8; i--) begin
      c = {c[6:0], 1'b0} ^ ((c[7] ^ word[i]) ? 8'h07 : 8'h00);
    end
    return c;
  endfunction

  function automatic logic [31:0] crc_step(logic [31:0] c, logic [31:0] word);
    for (int i = 31; i >= 0; i--) begin
      c = {c[30:0], 1'b0} ^ ((c[31] ^ word[i]) ? 32'h04C1_1DB7 : 32'h0);
    end
    return c;
  endfunction

  function automatic logic [31:0] with_check(logic [31:0] word);
    return {word[31:8], check8(word)};
  endfunction

  // every outcome, also one that ends a command before its wait
  always @(posedge clk) begin
    if (rst_n && done) begin
      if (!in_wait) fail($sformatf("outcome %s outside a wait", status.name()));
      outcomes.push_back('{status, cycle});
    end
  end

  // network stand-in: every word leaves Latency cycles after it was sent
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_valid <= 1'b0;
      in_data <= '0;
      cycle = 0;
    end else begin
      cycle++;
      if (in_valid) last_return = cycle;
      if (flight.size() != 0 && flight[0].due <= cycle) begin
        in_valid <= 1'b1;
        in_data <= flight.pop_front().data;
      end else begin
        in_valid <= 1'b0;
        in_data <= 'x;
      end
      if (in_valid !== 1'b0 && !in_ready) fail("in_ready low");
    end
  end

  // one packet: words out one a cycle, the sent pulse with the first word,
  // and the returned copy changed by the fault
  task automatic send_packet(logic [31:0] words[$], int unsigned kind, fault_e fault);
    longint unsigned due;
    logic [31:0] back[$];
    back = words;
    case (fault)
      FaultCrc: back[back.size() - 1] ^= 32'h0000_0100;
      FaultHeader: back[0] ^= 32'h0001_0000;
      default: ;
    endcase
    foreach (words[i]) begin
      pkt_count_t first;
      first = '0;
      if (i == 0) begin
        first.sync = (kind == 0);
        first.cfg = (kind == 1);
        first.data = (kind == 2);
      end
      sent <= first;
      // the wait may begin with the last word
      if (wait_with_last && i == words.size() - 1) begin
        in_wait = 1'b1;
        wait_pulse <= 1'b1;
      end
      @(posedge clk);
    end
    due = cycle + 64'(latency);
    if (fault != FaultDrop && !blackhole) begin
      foreach (back[i]) flight.push_back('{back[i], due});
    end
    if (fault == FaultDuplicate) begin
      foreach (back[i]) flight.push_back('{back[i], due});
    end
  endtask

  function automatic void sync_packet(ref logic [31:0] words[$]);
    words = {Sync};
  endfunction

  function automatic void config_with_global(ref logic [31:0] words[$],
                                             input int unsigned records, input bit bad_type,
                                             input logic [31:0] global_word);
    logic [31:0] crc;
    logic [31:0] header;
    header = {bad_type ? 3'd3 : 3'd1, 4'($urandom_range(7)), 5'(records), 12'h0, 8'h0};
    words = {with_check(header), global_word};
    for (int unsigned r = 0; r < records; r++) words.push_back($urandom());
    crc = 32'hFFFF_FFFF;
    foreach (words[i]) crc = crc_step(crc, words[i]);
    words.push_back(~crc);
  endfunction

  // stored CONFIG packets have bits 31:16 of the global word clear
  function automatic void config_packet(ref logic [31:0] words[$], input int unsigned records,
                                        input bit bad_type);
    config_with_global(words, records, bad_type, 32'(9'($urandom_range(511))));
  endfunction

  // the CONFIG packet of a reset sequence, which carries the run number
  function automatic void marker_packet(ref logic [31:0] words[$],
                                        input logic [RunNumberW-1:0] number);
    config_with_global(words, 0, 1'b0, {number, 16'h0000});
  endfunction

  function automatic logic [RunNumberW-1:0] next_run(logic [RunNumberW-1:0] number);
    return (number == '1) ? RunNumberW'(1) : number + RunNumberW'(1);
  endfunction

  // payload words may equal the SYNC code, which must not count
  function automatic void data_packet(ref logic [31:0] words[$], input int unsigned frames,
                                      input int unsigned length);
    logic [31:0] crc;
    logic [31:0] word;
    words = {with_check({3'd2, 4'($urandom_range(7)), 9'(length - 1), 8'(frames), 8'h0})};
    for (int unsigned f = 0; f < frames; f++) begin
      crc = 32'hFFFF_FFFF;
      for (int unsigned w = 0; w < length; w++) begin
        word = ($urandom_range(9) == 0) ? Sync : $urandom();
        words.push_back(word);
        crc = crc_step(crc, word);
      end
      words.push_back(~crc);
    end
  endfunction

  // A run starts once the returns of the last one are in. A stray word after
  // the clear and before the run's marker is neither counted nor a fault.
  task automatic run_start(bit stray);
    while (flight.size() != 0) @(posedge clk);
    run_start_now();
    if (stray) flight.push_back('{32'h1234_5678, cycle});
  endtask

  // a run that starts while words of the last one are still in the network
  task automatic run_start_now();
    repeat (4) @(posedge clk);
    run <= next_run(run);
    clear <= 1'b1;
    @(posedge clk);
    clear <= 1'b0;
  endtask

  // words that an earlier run left in the network, never sent by this one
  task automatic earlier_words(logic [31:0] words[$]);
    foreach (words[i]) flight.push_back('{words[i], cycle});
  endtask

  // a run whose reset sequence and error sequence give up while their six
  // packets are still in the network
  task automatic slow_run();
    timeout = ReturnTimeoutW'(10);
    latency = SlowLatency;
    run_start(1'b0);
    command_start();
    reset_sequence(FaultNone);
    expect_outcome(ErrReturnTimeout, "slow reset sequence", 1'b1);
    drain = 1'b1;
    command_start();
    reset_sequence(FaultNone);
    expect_outcome(ErrReturnTimeout, "slow error sequence", 1'b1);
    drain = 1'b0;
  endtask

  task automatic command_start();
    start <= 1'b1;
    @(posedge clk);
    start <= 1'b0;
  endtask

  // the reset sequence of a run: SYNC, CONFIG with no records, empty DATA
  task automatic reset_sequence(fault_e fault);
    reset_sequence_at(fault, FaultNone);
  endtask

  task automatic reset_sequence_at(fault_e config_fault, fault_e data_fault);
    logic [31:0] words[$];
    sync_packet(words);
    send_packet(words, 0, FaultNone);
    marker_packet(words, run);
    send_packet(words, 1, config_fault);
    data_packet(words, 0, 1);
    send_packet(words, 2, data_fault);
  endtask

  // the returned words of a reset sequence of another run
  function automatic void other_reset(ref logic [31:0] words[$],
                                      input logic [RunNumberW-1:0] number);
    logic [31:0] part[$];
    sync_packet(words);
    marker_packet(part, number);
    words = {words, part};
    data_packet(part, 0, 1);
    words = {words, part};
  endfunction

  // a command image of random packets, with the fault on one of them
  task automatic image(int unsigned packets, fault_e fault);
    logic [31:0] words[$];
    int unsigned faulty;
    faulty = (packets == 0) ? 0 : $urandom_range(packets - 1);
    for (int unsigned p = 0; p < packets; p++) begin
      fault_e this_fault;
      int unsigned kind;
      this_fault = (p == faulty) ? fault : FaultNone;
      kind = $urandom_range(2);
      if (this_fault inside {FaultCrc, FaultHeader}) kind = $urandom_range(1, 2);
      if (this_fault == FaultType) kind = 1;
      case (kind)
        0: begin
          sync_packet(words);
          send_packet(words, 0, this_fault);
        end
        1: begin
          config_packet(words, $urandom_range(0, 3), this_fault == FaultType);
          send_packet(words, 1, this_fault == FaultType ? FaultNone : this_fault);
        end
        default: begin
          data_packet(words, $urandom_range(this_fault == FaultCrc ? 1 : 0, 3), $urandom_range(1, 20));
          send_packet(words, 2, this_fault);
        end
      endcase
    end
  endtask

  // waits for the outcome and checks it and its time
  task automatic expect_outcome(error_e want, string what, bit timed);
    longint unsigned began;
    longint unsigned limit;
    longint unsigned quiet;
    outcome_t        one;
    began = cycle;
    // every returned word restarts the timer
    limit = 64'(timeout) + 200;
    sent <= '0;
    if (!in_wait) begin
      in_wait = 1'b1;
      wait_pulse <= 1'b1;
      @(posedge clk);
    end
    wait_pulse <= 1'b0;
    while (outcomes.size() == 0) begin
      @(posedge clk);
      if (cycle - ((last_return > began) ? last_return : began) > limit) begin
        fail($sformatf("%s: no outcome after %0d cycles", what, limit));
        return;
      end
    end
    one = outcomes.pop_front();
    in_wait = 1'b0;
    checks++;
    if (one.status == ErrNone && flight.size() != 0) begin
      fail($sformatf("%s: ended with %0d words still to return", what, flight.size()));
    end
    if (one.status != want) begin
      fail($sformatf("%s: status %s, expected %s", what, one.status.name(), want.name()));
    end
    quiet = one.at - ((last_return > began) ? last_return : began);
    if (timed && (quiet < 64'(timeout) || quiet > 64'(timeout) + 8)) begin
      fail($sformatf("%s: timeout after %0d quiet cycles, limit %0d", what, quiet, timeout));
    end
    repeat (2) @(posedge clk);
    if (outcomes.size() != 0) begin
      fail($sformatf("%s: a second outcome %s", what, outcomes[0].status.name()));
      outcomes.delete();
    end
  endtask

  task automatic one_command(int unsigned packets, fault_e fault, error_e want, string what);
    command_start();
    image(packets, fault);
    expect_outcome(want, what, want inside {ErrReturnMissing, ErrReturnTimeout});
  endtask

  initial begin
    rst_n = 1'b0;
    sent = '0;
    clear = 1'b0;
    start = 1'b0;
    wait_pulse = 1'b0;
    drain = 1'b0;
    timeout = ReturnTimeoutW'(60);
    failures = 0;
    checks = 0;
    first_failure = "";
    last_return = 0;
    blackhole = 1'b0;
    outcomes = {};
    in_wait = 1'b0;
    wait_with_last = 1'b0;
    latency = Latency;
    run = '0;
    if (!$value$plusargs("test=%s", test_name)) test_name = "outcomes";
    words = {};
    if (!$value$plusargs("seed=%d", seed)) seed = $urandom();
    void'($urandom(seed));
    repeat (3) @(posedge clk);
    #(ClkPeriod / 4) rst_n = 1'b1;
    @(posedge clk);
    if (!in_ready) fail("in_ready low after reset");

    case (test_name)
      "outcomes": begin
        for (int unsigned round = 0; round < 40; round++) begin
          run_start(round % 4 == 0);
          command_start();
          wait_with_last = 1'b1;
          reset_sequence(FaultNone);
          wait_with_last = 1'b0;
          expect_outcome(ErrNone, "reset sequence", 1'b0);
          one_command($urandom_range(1, 8), FaultNone, ErrNone, "clean image");
          // one SYNC with the wait in its own cycle, after equal counts
          command_start();
          wait_with_last = 1'b1;
          sync_packet(words);
          send_packet(words, 0, FaultNone);
          wait_with_last = 1'b0;
          expect_outcome(ErrNone, "sync with the wait", 1'b0);
          one_command($urandom_range(2, 8), FaultDrop, ErrReturnMissing, "dropped packet");

          run_start(1'b0);
          command_start();
          reset_sequence(FaultNone);
          expect_outcome(ErrNone, "reset sequence", 1'b0);
          // A SYNC comes back twice and a DATA packet follows, so the SYNC count
          // passes the sent count before the other counts are equal.
          command_start();
          image($urandom_range(0, 4), FaultNone);
          sync_packet(words);
          send_packet(words, 0, FaultDuplicate);
          data_packet(words, $urandom_range(0, 2), $urandom_range(1, 8));
          send_packet(words, 2, FaultNone);
          expect_outcome(ErrReturnExtra, "extra packet", 1'b0);

          // an extra packet after a wait ended is reported at the next wait
          run_start(1'b0);
          command_start();
          reset_sequence(FaultNone);
          expect_outcome(ErrNone, "reset sequence", 1'b0);
          flight.push_back('{32'(with_check({3'd2, 4'd1, 9'd0, 8'd0, 8'd0})), cycle});
          repeat (Latency) @(posedge clk);
          one_command($urandom_range(1, 8), FaultNone, ErrReturnExtra, "extra between commands");

          // a bad CRC does not carry into the next command
          run_start(1'b0);
          command_start();
          reset_sequence(FaultNone);
          expect_outcome(ErrNone, "reset sequence", 1'b0);
          one_command($urandom_range(1, 8), FaultCrc, ErrReturnCrc, "bad crc");
          one_command($urandom_range(1, 4), FaultNone, ErrNone, "after bad crc");

          run_start(1'b0);
          command_start();
          reset_sequence(FaultNone);
          expect_outcome(ErrNone, "reset sequence", 1'b0);
          one_command($urandom_range(1, 8), FaultHeader, ErrReturnCrc, "bad header");

          // error sequence: the drain ends on equal counts whatever was seen
          run_start(1'b0);
          command_start();
          reset_sequence(FaultNone);
          expect_outcome(ErrNone, "reset sequence", 1'b0);
          one_command($urandom_range(1, 8), FaultCrc, ErrReturnCrc, "bad crc before drain");
          drain = 1'b1;
          command_start();
          reset_sequence(FaultNone);
          data_packet(words, $urandom_range(1, 3), $urandom_range(2, 20));
          send_packet(words, 2, FaultCrc);
          expect_outcome(ErrNone, "drain", 1'b0);
          drain = 1'b0;

          run_start(1'b0);
          command_start();
          reset_sequence(FaultNone);
          expect_outcome(ErrNone, "reset sequence", 1'b0);
          one_command($urandom_range(1, 8), FaultType, ErrReturnCrc, "unknown type");

          run_start(1'b0);
          blackhole = 1'b1;
          command_start();
          reset_sequence(FaultNone);
          expect_outcome(ErrReturnTimeout, "nothing returned", 1'b1);
          blackhole = 1'b0;
        end
      end
      "counts": begin
        // many packets in one command, one wait at the end
        run_start(1'b1);
        command_start();
        reset_sequence(FaultNone);
        expect_outcome(ErrNone, "reset sequence", 1'b0);
        one_command(400, FaultNone, ErrNone, "long image");
        drain = 1'b1;
        command_start();
        reset_sequence(FaultDrop);
        expect_outcome(ErrReturnMissing, "drain with a loss", 1'b1);
        drain = 1'b0;
      end
      "saturate": begin
        // more SYNC words unreturned than the count holds: the count must
        // neither wrap to an extra packet nor ever show equal counts again
        run_start(1'b0);
        command_start();
        reset_sequence(FaultNone);
        expect_outcome(ErrNone, "reset sequence", 1'b0);
        command_start();
        blackhole = 1'b1;
        sync_packet(words);
        for (int unsigned n = 0; n < 65537; n++) send_packet(words, 0, FaultNone);
        blackhole = 1'b0;
        expect_outcome(ErrReturnTimeout, "saturated count", 1'b1);
        // as many SYNC words come back as the count held
        command_start();
        for (int unsigned n = 0; n < 65535; n++) flight.push_back('{Sync, cycle});
        while (flight.size() != 0) @(posedge clk);
        expect_outcome(ErrReturnMissing, "returns after saturation", 1'b1);
        run_start(1'b0);
        command_start();
        reset_sequence(FaultNone);
        expect_outcome(ErrNone, "next run", 1'b0);
      end
      "marker": begin
        for (int unsigned round = 0; round < 20; round++) begin
          logic [31:0] old[$];
          logic [31:0] part[$];

          // a SYNC word of an earlier run just ahead of the marker
          run_start(1'b0);
          earlier_words('{Sync});
          command_start();
          reset_sequence(FaultNone);
          expect_outcome(ErrNone, "sync ahead of the marker", 1'b0);
          one_command($urandom_range(1, 4), FaultNone, ErrNone, "image after the marker");

          // the reset sequence of another run
          run_start(1'b0);
          other_reset(old, run ^ RunNumberW'($urandom_range(1, 65535)));
          earlier_words(old);
          command_start();
          reset_sequence(FaultNone);
          expect_outcome(ErrNone, "reset sequence of another run", 1'b0);

          // the run's number in a CONFIG packet with a record
          run_start(1'b0);
          sync_packet(old);
          config_with_global(part, 1, 1'b0, {run, 16'h0000});
          earlier_words({old, part});
          command_start();
          reset_sequence(FaultNone);
          expect_outcome(ErrNone, "run number in a CONFIG with a record", 1'b0);

          // the run's number behind a header that fails its check code
          run_start(1'b0);
          other_reset(old, run);
          old[1] ^= 32'h0001_0000;
          earlier_words(old);
          command_start();
          reset_sequence(FaultNone);
          expect_outcome(ErrNone, "run number behind a bad check code", 1'b0);

          // a SYNC word in the place of a global word can start the marker
          run_start(1'b0);
          earlier_words('{Sync, with_check({3'd1, 4'($urandom_range(7)), 5'd0, 12'h0, 8'h0})});
          command_start();
          reset_sequence(FaultNone);
          expect_outcome(ErrNone, "sync in the place of a global word", 1'b0);

          // the marker's CRC fails: a return fault of the run
          run_start(1'b0);
          command_start();
          reset_sequence(FaultCrc);
          expect_outcome(ErrReturnCrc, "marker with a bad crc", 1'b0);

          // the marker's header fails: nothing of the run counts
          run_start(1'b0);
          command_start();
          reset_sequence(FaultHeader);
          expect_outcome(ErrReturnTimeout, "marker with a bad header", 1'b1);

          // the marker returned and the DATA packet did not
          run_start(1'b0);
          command_start();
          reset_sequence_at(FaultNone, FaultDrop);
          expect_outcome(ErrReturnMissing, "data lost after the marker", 1'b1);
        end
      end
      "earlier": begin
        for (int unsigned round = 0; round < 10; round++) begin
          slow_run();

          // the next run loses its own packets while those six come back
          timeout = ReturnTimeoutW'(400);
          latency = Latency;
          run_start_now();
          blackhole = 1'b1;
          command_start();
          reset_sequence(FaultNone);
          blackhole = 1'b0;
          expect_outcome(ErrReturnTimeout, "own packets lost behind an earlier run", 1'b1);
          // its error sequence's marker starts the count, one reset sequence short
          drain = 1'b1;
          command_start();
          reset_sequence(FaultNone);
          expect_outcome(ErrReturnMissing, "error sequence after a lost marker", 1'b1);
          drain = 1'b0;

          // the same slow run, then a run whose packets all return behind
          // those of the slow run
          slow_run();
          timeout = ReturnTimeoutW'(400);
          latency = Latency;
          run_start_now();
          command_start();
          reset_sequence(FaultNone);
          expect_outcome(ErrNone, "own reset sequence behind an earlier run", 1'b0);
          one_command($urandom_range(1, 4), FaultNone, ErrNone, "image after an earlier run");
        end
      end
      default: fail($sformatf("unknown test %s", test_name));
    endcase

    if (failures == 0 && checks != 0) begin
      $display("TEST %s PASS (%0d outcomes checked)", test_name, checks);
    end else begin
      $display("TEST %s FAIL %s", test_name, checks == 0 ? "no outcome checked" : first_failure);
    end
    $finish;
  end

  // cycle watchdog
  initial begin
    #(ClkPeriod * 2_000_000);
    $display("TEST %s FAIL watchdog", test_name);
    $finish;
  end

endmodule

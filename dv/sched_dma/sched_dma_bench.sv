module sched_dma_bench
  import cpn_sched_pkg::*;
  import sched_dma_tb_pkg::*;
#(
  parameter int unsigned AxiDataW = 64
);

  timeunit 1ns;
  timeprecision 1ps;

  localparam realtime ClkPeriod = 2.5;
  localparam int unsigned BeatBytes = AxiDataW / 8;
  localparam int unsigned RateWords = 10000;
  localparam int unsigned RequestLimit = 50000;

  typedef struct {
    logic [31:0] addr;
    logic [31:0] data;
    logic [1:0]  resp;
    logic        last;
  } expect_t;

  logic clk;
  logic rst_n;

  // request side
  logic      req_valid;
  dma_req_t  req;
  logic      req_ready;
  logic      abort;
  logic      idle;
  logic      word_valid;
  dma_word_t word;
  logic      word_ready;

  // axi
  logic [31:0]         araddr;
  logic [7:0]          arlen;
  logic [2:0]          arsize;
  logic [1:0]          arburst;
  logic                arvalid;
  logic                arready;
  logic [AxiDataW-1:0] rdata;
  logic [1:0]          rresp;
  logic                rlast;
  logic                rvalid;
  logic                rready;

  // knobs
  logic [63:0] salt;
  int unsigned latency;
  int unsigned ar_ready_pct;
  int unsigned r_valid_pct;
  int unsigned err_permille;
  int unsigned ready_pct;

  // bookkeeping
  string           test_name;
  expect_t         expected[$];
  longint unsigned cycle;
  longint unsigned words_checked;
  longint unsigned errors_seen;
  int unsigned     requests_done;
  int unsigned     aborts_done;
  int unsigned     resets_done;
  int unsigned     failures;
  string           first_failure;
  int unsigned     slave_bursts;
  int unsigned     slave_errors;
  string           slave_first_error;
  longint unsigned last_word_cycle;
  longint unsigned max_cycles;
  int unsigned     seed;

  cpn_sched_dma #(
    .AxiDataW(AxiDataW)
  ) u_dma (
    .clk_i       (clk),
    .rst_ni      (rst_n),
    .req_valid_i (req_valid),
    .req_i       (req),
    .req_ready_o (req_ready),
    .abort_i     (abort),
    .idle_o      (idle),
    .word_valid_o(word_valid),
    .word_o      (word),
    .word_ready_i(word_ready),
    .araddr_o    (araddr),
    .arlen_o     (arlen),
    .arsize_o    (arsize),
    .arburst_o   (arburst),
    .arvalid_o   (arvalid),
    .arready_i   (arready),
    .rdata_i     (rdata),
    .rresp_i     (rresp),
    .rlast_i     (rlast),
    .rvalid_i    (rvalid),
    .rready_o    (rready)
  );

  sched_dma_axi_slave #(
    .AxiDataW (AxiDataW),
    .MaxBursts(MaxOutstanding)
  ) u_slave (
    .clk_i         (clk),
    .rst_ni        (rst_n),
    .salt_i        (salt),
    .latency_i     (latency),
    .ar_ready_pct_i(ar_ready_pct),
    .r_valid_pct_i (r_valid_pct),
    .err_permille_i(err_permille),
    .araddr_i      (araddr),
    .arlen_i       (arlen),
    .arsize_i      (arsize),
    .arburst_i     (arburst),
    .arvalid_i     (arvalid),
    .arready_o     (arready),
    .rdata_o       (rdata),
    .rresp_o       (rresp),
    .rlast_o       (rlast),
    .rvalid_o      (rvalid),
    .rready_i      (rready),
    .bursts_o      (slave_bursts),
    .errors_o      (slave_errors),
    .first_error_o (slave_first_error)
  );

  initial begin
    clk = 1'b0;
    forever #(ClkPeriod / 2) clk = ~clk;
  end

  function automatic void fail(string text);
    failures++;
    if (first_failure == "") first_failure = text;
    $error("%s", text);
    if (failures == 10) stop_failed();
  endfunction

  function automatic void stop_failed();
    $display("TEST %s FAIL %s", test_name, first_failure);
    $finish;
  endfunction

  // consumer: random ready, every word checked against the flash function
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      word_ready <= 1'b0;
      cycle = 0;
    end else begin
      cycle++;
      if (word_valid && word_ready) begin
        if (expected.size() == 0) begin
          fail($sformatf("word %h handed out with none expected", word.data));
        end else begin
          expect_t one;
          one = expected.pop_front();
          if (word.data !== one.data || word.resp !== one.resp || word.last !== one.last) begin
            fail($sformatf("word at %h: data %h resp %0d last %0d, expected %h %0d %0d", one.addr,
                           word.data, word.resp, word.last, one.data, one.resp, one.last));
          end
          if (one.resp != 2'b00) errors_seen++;
          words_checked++;
          last_word_cycle = cycle;
        end
      end
      word_ready <= ($urandom_range(99) < ready_pct);
    end
  end

  // request inputs at rest
  task automatic drive_idle();
    req_valid <= 1'b0;
    req <= '0;
    abort <= 1'b0;
  endtask

  task automatic apply_reset(int unsigned cycles);
    rst_n <= 1'b0;
    drive_idle();
    // words taken at this edge are checked first
    #(ClkPeriod / 4);
    expected.delete();
    repeat (cycles) @(posedge clk);
    #(ClkPeriod / 4) rst_n <= 1'b1;
    @(posedge clk);
    if (!idle || !req_ready || word_valid || arvalid) begin
      fail("not idle after reset");
    end
  endtask

  // expected words of one request
  task automatic expect_words(logic [31:0] addr, int unsigned words);
    for (int unsigned i = 0; i < words; i++) begin
      expect_t one;
      logic [31:0] at;
      at = addr + 32'(4 * i);
      one.addr = at;
      one.data = flash_word(salt, at);
      one.resp = flash_resp(salt, at & ~32'(BeatBytes - 1), err_permille);
      one.last = (i + 1 == words);
      expected.push_back(one);
    end
  endtask

  // A request starts at the falling edge, so it never meets the write that
  // ended the last one in the same time step: Verilator was seen to lose the
  // later of two such writes.
  task automatic send_request(logic [31:0] addr, int unsigned words);
    int unsigned waited;
    dma_req_t    one;
    one.addr = addr;
    one.words = DmaLenW'(words);
    @(negedge clk);
    req_valid <= 1'b1;
    req <= one;
    waited = 0;
    do begin
      @(posedge clk);
      waited++;
      if (waited == RequestLimit) begin
        fail("request not taken");
        stop_failed();
      end
    end while (!req_ready);
    expect_words(addr, words);
    req_valid <= 1'b0;
    req <= '0;
  endtask

  task automatic pulse_abort();
    abort <= 1'b1;
    @(posedge clk);
    // a word taken in the abort cycle is checked at this edge, the rest are gone
    #(ClkPeriod / 4);
    expected.delete();
    abort <= 1'b0;
  endtask

  task automatic wait_idle(int unsigned limit, string what);
    int unsigned waited;
    waited = 0;
    while (!idle || expected.size() != 0) begin
      @(posedge clk);
      waited++;
      if (waited > limit) begin
        fail($sformatf("%s: not idle after %0d cycles (%0d words expected)", what, limit,
                       expected.size()));
        stop_failed();
      end
    end
  endtask

  // request shapes
  function automatic logic [31:0] pick_addr(int unsigned mode);
    logic [31:0] base;
    base = 32'h1000_0000 | (32'($urandom_range(4095)) << 12);
    case (mode)
      // just below a 4 KB boundary
      1: return base + 32'h1000 - 32'(4 * $urandom_range(1, 80));
      // anywhere
      default: return base + 32'(4 * $urandom_range(0, 1023));
    endcase
  endfunction

  function automatic int unsigned pick_words(int unsigned mode);
    case (mode)
      // a request of no words gives none
      1: return $urandom_range(0, 3);
      2: return $urandom_range(60, 400);
      default: begin
        case ($urandom_range(3))
          0: return $urandom_range(1, 4);
          1: return $urandom_range(5, 40);
          default: return $urandom_range(41, 300);
        endcase
      end
    endcase
  endfunction

  // One request with an optional abort after a random number of cycles.
  // After the abort the bench either waits for idle, as the command unit
  // does, or sends the next request at once.
  task automatic one_request(logic [31:0] addr, int unsigned words, int unsigned abort_pct,
                             int unsigned limit);
    int unsigned abort_at;
    int unsigned waited;
    send_request(addr, words);
    if ($urandom_range(99) < abort_pct) begin
      abort_at = $urandom_range(0, latency + 2 * words);
      waited = 0;
      while (waited < abort_at && expected.size() != 0) begin
        @(posedge clk);
        waited++;
      end
      pulse_abort();
      aborts_done++;
      if ($urandom_range(1) != 0) begin
        wait_idle(limit, "after abort");
      end
    end else begin
      wait_idle(limit, $sformatf("request at %h of %0d words", addr, words));
    end
    requests_done++;
  endtask

  task automatic random_requests(int unsigned count, int unsigned addr_mode, int unsigned words_mode,
                                 int unsigned abort_pct, int unsigned reset_pct);
    for (int unsigned n = 0; n < count; n++) begin
      if ($urandom_range(99) < reset_pct) begin
        fork
          one_request(pick_addr(addr_mode), pick_words(words_mode), 0, RequestLimit);
          begin
            repeat ($urandom_range(1, 60)) @(posedge clk);
          end
        join_any
        disable fork;
        apply_reset($urandom_range(1, 3));
        resets_done++;
      end else begin
        one_request(pick_addr(addr_mode), pick_words(words_mode), abort_pct, RequestLimit);
      end
      repeat ($urandom_range(0, 3)) @(posedge clk);
    end
  endtask

  // 10,000 words from a slave of fixed latency with no gaps, consumer always ready
  task automatic rate_test();
    longint unsigned start;
    real rate;
    latency = 32;
    ar_ready_pct = 100;
    r_valid_pct = 100;
    err_permille = 0;
    ready_pct = 100;
    repeat (4) @(posedge clk);
    start = cycle;
    send_request(32'h2000_0010, RateWords);
    wait_idle(4 * RateWords, "rate");
    rate = real'(RateWords) / real'(last_word_cycle - start);
    $display("rate: %0d words in %0d cycles from the request, %0.2f %% (target 95 %%)", RateWords,
             last_word_cycle - start, 100.0 * rate);
    if (rate < 0.95) fail($sformatf("rate %0.4f below 0.95", rate));
  endtask

  initial begin
    rst_n = 1'b0;
    drive_idle();
    failures = 0;
    first_failure = "";
    words_checked = 0;
    errors_seen = 0;
    requests_done = 0;
    aborts_done = 0;
    resets_done = 0;
    if (!$value$plusargs("test=%s", test_name)) test_name = "random";
    if (!$value$plusargs("seed=%d", seed)) seed = $urandom();
    salt = mix(64'(seed) ^ 64'h5C4E_D000_0000_0000);
    latency = $urandom_range(1, 40);
    ar_ready_pct = 70;
    r_valid_pct = 70;
    err_permille = 30;
    ready_pct = 80;
    max_cycles = 2_000_000;
    apply_reset(3);

    case (test_name)
      "random": begin
        random_requests(300, 0, 0, 15, 0);
      end
      "boundary": begin
        random_requests(200, 1, 0, 0, 0);
        latency = 1;
        ar_ready_pct = 100;
        r_valid_pct = 100;
        random_requests(100, 1, 2, 0, 0);
      end
      "aborts": begin
        random_requests(300, 0, 2, 70, 0);
        ready_pct = 100;
        r_valid_pct = 100;
        random_requests(200, 1, 0, 70, 0);
      end
      "errors": begin
        err_permille = 300;
        random_requests(200, 1, 0, 10, 0);
      end
      "small": begin
        latency = 2;
        random_requests(400, 0, 1, 5, 0);
      end
      "slow": begin
        // a slow consumer behind a fast slave, so the fifo room decides
        latency = 4;
        ar_ready_pct = 100;
        r_valid_pct = 100;
        ready_pct = 15;
        random_requests(60, 0, 2, 10, 0);
      end
      "resets": begin
        random_requests(200, 1, 0, 10, 25);
      end
      "rate": begin
        rate_test();
      end
      default: fail($sformatf("unknown test %s", test_name));
    endcase

    // bursts of a last abort may still be coming in
    wait_idle(RequestLimit, "at the end");
    repeat (latency + 20) @(posedge clk);
    if (!idle) fail("not idle at the end");
    if (expected.size() != 0) fail($sformatf("%0d words never handed out", expected.size()));
    if (slave_errors != 0) fail($sformatf("slave: %s", slave_first_error));
    $display("requests %0d, aborts %0d, resets %0d, words %0d (%0d with an error response), bursts %0d, max outstanding %0d",
             requests_done, aborts_done, resets_done, words_checked, errors_seen, slave_bursts,
             u_slave.max_seen);
    if (failures == 0 && words_checked != 0) begin
      $display("TEST %s PASS", test_name);
    end else begin
      $display("TEST %s FAIL %s", test_name, words_checked == 0 ? "no word checked" : first_failure);
    end
    $finish;
  end

  // cycle watchdog
  initial begin
    #(ClkPeriod * 20);
    wait (cycle > max_cycles);
    $display("TEST %s FAIL watchdog: not finished after %0d cycles", test_name, max_cycles);
    $finish;
  end

endmodule

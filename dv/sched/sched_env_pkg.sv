package sched_env_pkg;

  timeunit 1ns;
  timeprecision 1ps;

  import cpn_sched_pkg::*;
  import cpn_sched_model_pkg::*;
  import cpn_prng_pkg::*;

  // The bench's models, checks and tests are methods of one class, so that each is compiled once and not
  // copied into every caller.
  class sched_env #(
    int unsigned NumTiles = 4,
    int unsigned AxiDataW = 64
  );

    localparam int unsigned BeatBytes = AxiDataW / 8;

    virtual sched_if #(.NumTiles(NumTiles), .AxiDataW(AxiDataW)) vif;
    bit active = 1'b0;
    longint unsigned cycle = 0;
    longint unsigned release_cycle = 0;

    // models
    sched_flash flash;
    sched_net_plan net;
    sched_state state;
    sched_predictor predictor;
    prng rng;
    prng rng_axi;
    prng rng_net;
    prng rng_ready;
    prng rng_idle;
    longint unsigned seed;

    // bookkeeping
    string test_name;
    int unsigned checks = 0;
    int unsigned failures = 0;
    string first_failure = "";
    longint unsigned cycle_limit = 400000;

    // cover points of the test plan, counted by the bench
    int unsigned cover_hits[string];

    function void mismatch(string message);
      failures++;
      if (first_failure == "") first_failure = message;
      $display("[%0d] MISMATCH %s", cycle, message);
    endfunction

    function void expect_word(string what, logic [31:0] seen, logic [31:0] expected);
      checks++;
      if (seen !== expected) mismatch($sformatf("%s: seen %08h, expected %08h", what, seen, expected));
    endfunction

    function void expect_true(string what, bit condition);
      checks++;
      if (!condition) mismatch(what);
    endfunction

    function void cover_hit(string name);
      if (cover_hits.exists(name)) cover_hits[name]++;
      else cover_hits[name] = 1;
    endfunction

    // cycles since reset was released, counted at the clock
    function longint unsigned since_release();
      return vif.rst_n ? cycle - release_cycle : 0;
    endfunction

    `include "sched_flash.svh"
    `include "sched_standin.svh"
    `include "sched_monitor.svh"
    `include "sched_driver.svh"
    `include "sched_tests.svh"

    // reset outputs of the specification
    function void reset_check();
      if (active && !vif.rst_n) begin
        checks++;
        if (vif.pready !== 1'b0 || vif.in_ready !== 1'b0 || vif.rready !== 1'b0 || vif.out_valid !== 1'b0 ||
            vif.arvalid !== 1'b0 || vif.m_psel !== 1'b0)
          mismatch("a port handshake is not low in reset");
      end
    endfunction

    task main();
      if (!$value$plusargs("test=%s", test_name)) test_name = "smoke";
      if (!$value$plusargs("seed=%d", seed)) seed = longint'($urandom());
      if (!$value$plusargs("cycles=%d", cycle_limit)) cycle_limit = 400000;
      void'($value$plusargs("tick_offset=%d", tick_offset));
      rng = new(seed ^ 64'h5C4E_D000_0000_0001);
      rng_axi = new(seed ^ 64'h5C4E_D000_0000_0002);
      rng_net = new(seed ^ 64'h5C4E_D000_0000_0003);
      rng_ready = new(seed ^ 64'h5C4E_D000_0000_0004);
      rng_idle = new(seed ^ 64'h5C4E_D000_0000_0005);
      flash = new(BeatBytes);
      net = new();
      state = new(NumTiles);
      predictor = new(flash);
      foreach (idle_pin[t]) idle_pin[t] = 1;

      // the reset falls after time zero, so that it is an edge for the design's asynchronous reset
      #0.2;
      vif.rst_n = 1'b0;
      active = 1'b1;
      $display("sched bench: test %s, %0d tiles, %0d-bit flash, seed %0d", test_name, NumTiles, AxiDataW, seed);
      fork
        run_test(test_name);
        begin
          while (cycle < cycle_limit) @(posedge vif.clk);
          mismatch($sformatf("watchdog: test still running after %0d cycles", cycle_limit));
        end
      join_any
      report();
    endtask

    function void report();
      foreach (cover_hits[name]) $display("COVER %s %0d", name, cover_hits[name]);
      if (failures == 0 && checks > 0) begin
        $display("TEST %s PASS (%0d checks, %0d runs)", test_name, checks, runs_done);
      end else begin
        if (checks == 0) first_failure = "no check was made";
        $display("TEST %s FAIL (%0d of %0d checks failed, first: %s)", test_name, failures, checks, first_failure);
      end
      $finish;
    endfunction

  endclass

endpackage

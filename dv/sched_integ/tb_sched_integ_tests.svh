  // network registers (13-bit byte addresses)
  localparam bit [15:0] NetId = 16'h000;
  localparam bit [15:0] NetWidth = 16'h008;
  localparam bit [15:0] NetErr = 16'h00C;
  localparam bit [15:0] NetStaleCount = 16'h014;
  localparam bit [15:0] NetCrcCount = 16'h018;
  localparam bit [15:0] NetEpoch = 16'h01C;
  localparam bit [15:0] NetDrainTimeout = 16'h024;
  localparam bit [15:0] NetCoreBase = 16'h400;
  localparam bit [15:0] NetCoreStatus = 16'h000;
  localparam bit [15:0] NetSignatureLo = 16'h020;
  localparam bit [15:0] NetSignatureHi = 16'h024;
  localparam bit [15:0] NetDiagCount = 16'h02C;

  localparam bit [31:0] StatusFail = 32'h0000_0001;
  localparam bit [31:0] StatusRefused = 32'h0000_0002;
  localparam bit [31:0] StatusRestoreTimeout = 32'h0000_0008;
  localparam bit [31:0] StatusLbistDone = 32'h0000_0020;
  localparam bit [31:0] StatusLbistPass = 32'h0000_0040;
  localparam bit [31:0] StatusIdleBits = 32'h0000_C600;
  localparam bit [31:0] StatusNotRunBits = 32'h0000_300E;

  localparam bit [31:0] ErrHeader = 32'h0000_0001;
  localparam bit [31:0] ErrCrc = 32'h0000_0002;
  localparam bit [31:0] ErrCfgReject = 32'h0000_0004;
  localparam bit [31:0] ErrStale = 32'h0000_0010;

  // run limits of the scheduler, in cycles
  localparam int unsigned PrescaleCycles = 100;
  localparam int unsigned ReturnTimeout = 8000;
  localparam int unsigned PollTimeout = 20000;
  localparam int unsigned RunWait = 200000;

  typedef cpn_sched_pkg::result_e result_e;
  typedef cpn_sched_pkg::error_e error_e;

  // expected counters
  int unsigned expect_runs = 0;
  int unsigned expect_pass = 0;
  int unsigned expect_fail = 0;
  int unsigned expect_not_run = 0;
  int unsigned expect_error = 0;

  // register access of the safety CPU

  task automatic sched_access(input bit write, input bit [11:0] addr, input bit [31:0] wdata,
                              output bit [31:0] rdata, output bit error);
    sched_lock.get();
    @(posedge clk);
    sched_psel <= 1'b1;
    sched_penable <= 1'b0;
    sched_pwrite <= write;
    sched_paddr <= addr;
    sched_pwdata <= wdata;
    @(posedge clk);
    sched_penable <= 1'b1;
    do @(posedge clk); while (!sched_pready);
    rdata = sched_prdata;
    error = sched_pslverr;
    sched_psel <= 1'b0;
    sched_penable <= 1'b0;
    sched_lock.put();
  endtask

  task automatic sched_write(input bit [11:0] addr, input bit [31:0] data);
    bit [31:0] rdata;
    bit error;
    sched_access(1'b1, addr, data, rdata, error);
    if (error) check_fail($sformatf("scheduler register write %h answered with an error", addr));
  endtask

  task automatic sched_read(input bit [11:0] addr, output bit [31:0] data);
    bit error;
    sched_access(1'b0, addr, '0, data, error);
    if (error) check_fail($sformatf("scheduler register read %h answered with an error", addr));
  endtask

  task automatic net_access(input bit write, input bit [15:0] addr, input bit [31:0] wdata,
                            output bit [31:0] rdata, output bit error);
    net_lock.get();
    @(posedge clk);
    arb_psel[Cpu] <= 1'b1;
    arb_penable[Cpu] <= 1'b0;
    arb_pwrite[Cpu] <= write;
    arb_paddr[Cpu] <= addr;
    arb_pwdata[Cpu] <= wdata;
    @(posedge clk);
    arb_penable[Cpu] <= 1'b1;
    do @(posedge clk); while (!arb_pready[Cpu]);
    rdata = arb_prdata[Cpu];
    error = arb_pslverr[Cpu];
    arb_psel[Cpu] <= 1'b0;
    arb_penable[Cpu] <= 1'b0;
    net_lock.put();
  endtask

  task automatic net_write(input bit [15:0] addr, input bit [31:0] data);
    bit [31:0] rdata;
    bit error;
    net_access(1'b1, addr, data, rdata, error);
    if (error) check_fail($sformatf("network register write %h answered with an error", addr));
  endtask

  task automatic net_read(input bit [15:0] addr, output bit [31:0] data);
    bit error;
    net_access(1'b0, addr, '0, data, error);
    if (error) check_fail($sformatf("network register read %h answered with an error", addr));
  endtask

  function automatic bit [15:0] core_reg(int unsigned tile, bit [15:0] offset);
    return NetCoreBase + 16'(tile * 'h100) + offset;
  endfunction

  function automatic bit [11:0] tile_reg(int unsigned tile, bit [3:0] offset);
    return cpn_sched_pkg::RegTileBase + 12'(tile * cpn_sched_pkg::TileWindowBytes) + 12'(offset);
  endfunction

  task automatic require(bit condition, string message);
    if (!condition) check_fail(message);
  endtask

  // set-up after the power-up reset

  task automatic power_up();
    repeat (10) @(posedge clk);
    rst_n <= 1'b1;
    tile_ctl_rst_n <= 1'b1;
    trst_n <= 1'b1;
    repeat (20) @(posedge clk);
  endtask

  task automatic configure();
    bit [31:0] data;
    sched_read(cpn_sched_pkg::RegId, data);
    require(data == (32'hC0E6_0100 | NumCores), $sformatf("scheduler ID %h", data));
    net_read(NetId, data);
    require(data == (32'hC0E5_0100 | NumCores), $sformatf("network ID %h", data));
    sched_write(cpn_sched_pkg::RegPrescale, PrescaleCycles - 1);
    sched_write(cpn_sched_pkg::RegReturnTimeout, ReturnTimeout);
    sched_write(cpn_sched_pkg::RegPollTimeout, PollTimeout);
    sched_write(cpn_sched_pkg::RegIrqEnable, 32'h7);
    net_write(NetDrainTimeout, 1000);
    for (int t = 0; t < NumCores; t++) sched_write(tile_reg(t, cpn_sched_pkg::TileProg), manifest.prog["compare"]);
  endtask

  task automatic wait_tile_idle(int unsigned tile, output bit [31:0] status);
    int unsigned tries;
    tries = 0;
    do begin
      repeat (50) @(posedge clk);
      net_read(core_reg(tile, NetCoreStatus), status);
      tries++;
    end while ((status & StatusIdleBits) != 0 && tries < 2000);
    require((status & StatusIdleBits) == 0,
            $sformatf("tile %0d not restored, CORE_STATUS %h", tile, status));
  endtask

  task automatic wait_runs(int unsigned count);
    bit [31:0] data;
    longint started;
    started = cycle;
    do begin
      repeat (64) @(posedge clk);
      sched_read(cpn_sched_pkg::RegRunCount, data);
    end while (data[15:0] < count && cycle - started < RunWait);
    require(data[15:0] >= count, $sformatf("%0d runs ended within %0d cycles, %0d expected", data[15:0],
                                           RunWait, count));
  endtask

  task automatic wait_not_busy();
    bit [31:0] data;
    longint started;
    started = cycle;
    do begin
      repeat (32) @(posedge clk);
      sched_read(cpn_sched_pkg::RegStatus, data);
    end while (data[0] && cycle - started < RunWait);
    require(!data[0], "scheduler still busy");
  endtask

  function automatic string result_name(bit [2:0] code);
    case (code)
      3'd0: return "NONE";
      3'd1: return "PASS";
      3'd2: return "FAIL";
      3'd3: return "NOT RUN";
      3'd4: return "ERROR";
      default: return $sformatf("code %0d", code);
    endcase
  endfunction

  function automatic void count_expected(result_e result);
    expect_runs++;
    case (result)
      cpn_sched_pkg::ResultPass: expect_pass++;
      cpn_sched_pkg::ResultFail: expect_fail++;
      cpn_sched_pkg::ResultNotRun: expect_not_run++;
      default: expect_error++;
    endcase
  endfunction

  // one run through RUN_NOW
  task automatic run_tile(input int unsigned tile, input string prog_name, output bit [31:0] result,
                          output bit [31:0] log_a, output bit [31:0] log_b);
    bit [31:0] count_before;
    bit [31:0] data;
    sched_write(tile_reg(tile, cpn_sched_pkg::TileProg), manifest.prog[prog_name]);
    sched_write(cpn_sched_pkg::RegCtrl, 32'h8);
    sched_write(cpn_sched_pkg::RegIrqStatus, 32'hF);
    sched_read(cpn_sched_pkg::RegRunCount, count_before);
    sched_write(cpn_sched_pkg::RegRunNow, 32'(1) << tile);
    wait_runs(count_before[15:0] + 1);
    sched_read(tile_reg(tile, cpn_sched_pkg::TileResult), result);
    sched_read(cpn_sched_pkg::RegLogBase, log_a);
    sched_read(cpn_sched_pkg::RegLogBase + 12'h4, log_b);
    $display("%0t: tile %0d program %s: %s, error %0d, log %h %h", $realtime, tile, prog_name,
             result_name(result[2:0]), result[7:4], log_a, log_b);
  endtask

  task automatic check_irq(result_e result);
    bit [31:0] data;
    int unsigned bit_index;
    sched_read(cpn_sched_pkg::RegIrqStatus, data);
    if (result == cpn_sched_pkg::ResultPass) begin
      require(data[2:0] == 3'b000, $sformatf("IRQ_STATUS %h after a PASS", data));
      require(!sched_irq, "irq_o high after a PASS");
      return;
    end
    bit_index = (result == cpn_sched_pkg::ResultFail) ? 0 : (result == cpn_sched_pkg::ResultNotRun) ? 1 : 2;
    require(data[bit_index] && $countones(data[2:0]) == 1, $sformatf("IRQ_STATUS %h after %s", data,
                                                                       result_name(result)));
    require(sched_irq, $sformatf("irq_o low after %s", result_name(result)));
    sched_write(cpn_sched_pkg::RegIrqStatus, 32'hF);
    repeat (2) @(posedge clk);
    require(!sched_irq, "irq_o still high after IRQ_STATUS was cleared");
  endtask

  // run with its result, log entry and interrupt
  task automatic expect_run(int unsigned tile, string prog_name, result_e result, error_e error,
                            string command, bit [31:0] value, bit [31:0] value_mask);
    bit [31:0] got;
    bit [31:0] log_a;
    bit [31:0] log_b;
    int unsigned started;
    bit loads_on;
    loads_on = check_loads[tile];
    started = tests_started[tile];
    run_tile(tile, prog_name, got, log_a, log_b);
    count_expected(result);
    require(got[2:0] == result && got[7:4] == error,
            $sformatf("tile %0d program %s: RESULT %h, expected %s with error %0d", tile, prog_name, got,
                      result_name(result), error));
    if (result == cpn_sched_pkg::ResultPass) begin
      require(log_a == 0 && log_b == 0, $sformatf("log entry %h %h after a PASS", log_a, log_b));
      if (loads_on && prog_name != "lbist") begin
        require(tests_started[tile] == started + 1,
                $sformatf("tile %0d: %0d tests in one run", tile, tests_started[tile] - started));
        require(capture_index[tile] == manifest.patterns + 1,
                $sformatf("tile %0d: %0d captures, %0d patterns in the image", tile, capture_index[tile],
                          manifest.patterns + 1));
      end
    end else begin
      if (result == cpn_sched_pkg::ResultError) begin
        require(closed_by_reset_sequence(), $sformatf("run of tile %0d in error did not end with SYNC, an empty CONFIG and an empty DATA packet (last packets %p)",
                                                      tile, closing));
      end
      require(log_a[4:0] == tile && log_a[10:8] == result && log_a[15:12] == error &&
              log_a[27:16] == manifest.at(prog_name, command),
              $sformatf("log entry %h: expected tile %0d, result %0d, error %0d, command %0d", log_a, tile,
                        result, error, manifest.at(prog_name, command)));
      require((log_b & value_mask) == (value & value_mask),
              $sformatf("log value %h, expected %h under mask %h", log_b, value, value_mask));
    end
    check_irq(result);
  endtask

  // healthy tile, every chain load checked
  task automatic pass_run(int unsigned tile);
    bit [31:0] data;
    check_loads[tile] = 1'b1;
    net_write(NetErr, 32'h0000_0C7F);
    expect_run(tile, "compare", cpn_sched_pkg::ResultPass, cpn_sched_pkg::ErrNone, "end", '0, '0);
    net_read(NetErr, data);
    require((data & 32'h0000_0C7F) == 0, $sformatf("network ERR %h after a passing run", data));
    net_read(core_reg(tile, NetDiagCount), data);
    require(data[15:0] == 0, $sformatf("tile %0d: %0d failing shift cycles after a PASS", tile, data[15:0]));
  endtask

  task automatic clear_hold(int unsigned tile);
    bit [31:0] data;
    sched_read(cpn_sched_pkg::RegHold, data);
    require(data[tile], $sformatf("tile %0d not held off after an error (HOLD %h)", tile, data));
    sched_write(cpn_sched_pkg::RegHold, 32'(1) << tile);
  endtask

  task automatic final_counts();
    bit [31:0] runs;
    bit [31:0] pass;
    bit [31:0] fail;
    bit [31:0] not_run;
    bit [31:0] error;
    wait_not_busy();
    sched_read(cpn_sched_pkg::RegRunCount, runs);
    sched_read(cpn_sched_pkg::RegPassCount, pass);
    sched_read(cpn_sched_pkg::RegFailCount, fail);
    sched_read(cpn_sched_pkg::RegNotRunCount, not_run);
    sched_read(cpn_sched_pkg::RegErrorCount, error);
    $display("counters: %0d runs, %0d PASS, %0d FAIL, %0d NOT RUN, %0d ERROR", runs, pass, fail, not_run,
             error);
    require(runs == expect_runs && pass == expect_pass && fail == expect_fail && not_run == expect_not_run &&
            error == expect_error,
            $sformatf("counters differ from the %0d runs expected (%0d PASS, %0d FAIL, %0d NOT RUN, %0d ERROR)",
                      expect_runs, expect_pass, expect_fail, expect_not_run, expect_error));
  endtask

  // CPU traffic on the network's port
  bit cpu_traffic = 1'b0;
  int unsigned cpu_reads = 0;

  task automatic cpu_background();
    bit [31:0] data;
    while (cpu_traffic) begin
      net_read(NetId, data);
      require(data == (32'hC0E5_0100 | NumCores), $sformatf("network ID %h under traffic", data));
      net_read(NetEpoch, data);
      cpu_reads += 2;
      repeat ($urandom_range(5, 40)) @(posedge clk);
    end
  endtask

  // tests

  // Tiles 0 and 2 are idle and tested every period; 1 and 3 run and must see nothing, until
  // tile 1 stops and is tested in its turn.
  task automatic test_periodic();
    bit [31:0] data;
    int unsigned runs_before;
    single_test = 1'b1;
    tile_running[1] = 1'b1;
    tile_running[3] = 1'b1;
    for (int t = 0; t < NumCores; t++) check_loads[t] = 1'b1;
    sched_write(cpn_sched_pkg::RegGrace, 20);
    for (int t = 0; t < NumCores; t++) begin
      sched_write(tile_reg(t, cpn_sched_pkg::TilePeriod), 30);
      sched_write(tile_reg(t, cpn_sched_pkg::TileCtrl), 1);
    end
    cpu_traffic = 1'b1;
    fork
      cpu_background();
    join_none
    sched_write(cpn_sched_pkg::RegCtrl, 32'h1);
    wait_runs(6);
    require(tests_started[0] >= 3 && tests_started[2] >= 3,
            $sformatf("tests of tile 0 and 2: %0d and %0d", tests_started[0], tests_started[2]));
    sched_read(cpn_sched_pkg::RegOverdue, data);
    require(data[3] && data[1], $sformatf("OVERDUE %h: running tiles 1 and 3 not overdue", data));

    // tile 1 ends its work and is due
    sched_read(cpn_sched_pkg::RegRunCount, data);
    runs_before = data[15:0];
    tile_running[1] = 1'b0;
    while (tests_started[1] == 0 && cycle < cycle_limit - 20000) @(posedge clk);
    wait_runs(runs_before + 2);
    sched_write(cpn_sched_pkg::RegCtrl, 32'h0);
    wait_not_busy();
    cpu_traffic = 1'b0;
    sched_read(cpn_sched_pkg::RegRunCount, data);
    expect_runs = data[15:0];
    expect_pass = data[15:0];
    for (int t = 0; t < NumCores; t++) begin
      sched_read(tile_reg(t, cpn_sched_pkg::TileResult), data);
      require(data[7:0] == ((t == 3) ? 8'h00 : 8'h01),
              $sformatf("RESULT(%0d) %h after periodic runs", t, data));
    end
    require(tests_started[1] >= 1, "tile 1 not tested after it stopped");
    require(tests_started[3] == 0 && tile_shifts[3] == 0 && tile_isolations[3] == 0 && tile_captures[3] == 0,
            "running tile 3 was touched");
    sched_read(cpn_sched_pkg::RegLogCount, data);
    require(data == 0, $sformatf("LOG_COUNT %h after passing runs", data));
    require(!sched_irq, "irq_o high after passing runs");
    for (int t = 0; t < NumCores; t++) begin
      if (tests_started[t] > 0) captures_of_test[t].push_back(capture_index[t]);
      for (int i = 0; i < captures_of_test[t].size(); i++) begin
        require(captures_of_test[t][i] == manifest.patterns + 1,
                $sformatf("tile %0d test %0d: %0d captures, %0d patterns in the image", t, i,
                          captures_of_test[t][i], manifest.patterns + 1));
      end
    end
    $display("periodic: tests of tiles 0 to 3: %0d %0d %0d %0d, %0d CPU reads beside them", tests_started[0],
             tests_started[1], tests_started[2], tests_started[3], cpu_reads);
  endtask

  // a tile whose capture function is faulty (the X-heavy one) reads FAIL and is logged
  task automatic test_fail_logged();
    bit [31:0] data;
    tile_running[0] = 1'b1;
    tile_running[1] = 1'b1;
    tile_knobs[2].xheavy = 1'b1;
    check_loads[2] = 1'b1;
    expect_run(2, "compare", cpn_sched_pkg::ResultFail, cpn_sched_pkg::ErrNone, "check_fail", StatusFail,
               StatusFail | StatusIdleBits | StatusNotRunBits);
    net_read(core_reg(2, NetDiagCount), data);
    require(data[15:0] > 0, "no failing shift cycle in the network's diagnosis count");
    sched_read(cpn_sched_pkg::RegLogCount, data);
    require(data[15:0] == 1 && data[18:16] == 1, $sformatf("LOG_COUNT %h", data));
    tile_knobs[2].xheavy = 1'b0;
    pass_run(2);
    require(tests_started[0] == 0 && tests_started[1] == 0, "a running tile was tested");
  endtask

  // LBIST through registers alone, then with a wrong expected signature
  task automatic test_lbist();
    bit [31:0] low;
    bit [31:0] high;
    int unsigned captures;
    tile_running[0] = 1'b1;
    tile_running[2] = 1'b1;
    captures = tile_captures[1];
    expect_run(1, "lbist", cpn_sched_pkg::ResultPass, cpn_sched_pkg::ErrNone, "end", '0, '0);
    net_read(core_reg(1, NetSignatureLo), low);
    net_read(core_reg(1, NetSignatureHi), high);
    require({high, low} == manifest.lbist_signature,
            $sformatf("signature %h, the pattern tool's %h", {high, low}, manifest.lbist_signature));
    require(tile_captures[1] - captures == manifest.lbist_patterns,
            $sformatf("%0d LBIST captures", tile_captures[1] - captures));
    expect_run(1, "lbist_wrong", cpn_sched_pkg::ResultFail, cpn_sched_pkg::ErrNone, "check_fail",
               StatusLbistDone, StatusLbistDone | StatusLbistPass);
    expect_run(1, "lbist", cpn_sched_pkg::ResultPass, cpn_sched_pkg::ErrNone, "end", '0, '0);
    require(tests_started[0] == 0 && tests_started[2] == 0, "a running tile was tested");
  endtask

  // T2: the tile starts work after it was picked and never drains, reads NOT RUN, and its next
  // run passes
  task automatic test_no_drain();
    bit [31:0] result;
    bit [31:0] log_a;
    bit [31:0] log_b;
    bit [31:0] status;
    longint shifts;
    tile_knobs[3].drain_min = 40;
    tile_knobs[3].drain_max = 40;
    shifts = tile_shifts[3];
    fork
      begin
        @(posedge drain_req[3]);
        drain_allowed[3] = 1'b1;
        tile_running[3] = 1'b1;
        tile_knobs[3].drain_never = 1'b1;
      end
    join_none
    run_tile(3, "compare", result, log_a, log_b);
    count_expected(cpn_sched_pkg::ResultNotRun);
    require(result[2:0] == cpn_sched_pkg::ResultNotRun && result[7:4] == 0,
            $sformatf("RESULT(3) %h, expected NOT RUN", result));
    require(log_a[10:0] == 11'h303, $sformatf("log entry %h", log_a));
    if (log_a[27:16] == manifest.at("compare", "poll")) begin
      require((log_b & StatusIdleBits) != 0, $sformatf("POLL logged %h, an idle tile", log_b));
    end else begin
      require(log_a[27:16] == manifest.at("compare", "check_not_run") && (log_b & StatusRefused) != 0,
              $sformatf("log entry %h %h: NOT RUN from neither the poll nor the refusal check", log_a, log_b));
    end
    check_irq(cpn_sched_pkg::ResultNotRun);
    net_read(core_reg(3, NetCoreStatus), status);
    require((status & StatusRefused) != 0, $sformatf("CORE_STATUS(3) %h, refusal not flagged", status));
    require(tile_shifts[3] == shifts && tile_isolations[3] == 0, "tile 3 isolated or shifted without its drain");

    // the work ends, the fabric drains and the tile is released
    tile_knobs[3].drain_never = 1'b0;
    tile_knobs[3].drain_min = 2;
    tile_knobs[3].drain_max = 12;
    wait (!drain_req[3]);
    tile_running[3] = 1'b0;
    drain_allowed[3] = 1'b0;
    wait_tile_idle(3, status);
    pass_run(3);
  endtask

  // a flipped bit in a stored CONFIG and in a stored DATA frame, each followed by a passing run
  task automatic test_flash_errors();
    bit [31:0] data;
    bit [31:0] crc_before;
    int unsigned started;
    tile_running[1] = 1'b1;
    started = tests_started[0];
    net_write(NetErr, 32'h3FFF);
    expect_run(0, "cfg_flip", cpn_sched_pkg::ResultError, cpn_sched_pkg::ErrFlashData, "stream",
               manifest.error_addr["cfg_flip"], '1);
    require(tests_started[0] == started, "tile 0 was tested under a rejected CONFIG");
    net_read(NetErr, data);
    require((data & ErrCfgReject) != 0, $sformatf("network ERR %h: the inverted CONFIG CRC was not rejected", data));

    // held off: a run-now request waits
    sched_write(cpn_sched_pkg::RegRunNow, 32'h1);
    repeat (3000) @(posedge clk);
    sched_read(cpn_sched_pkg::RegRunCount, data);
    require(data[15:0] == expect_runs, "a held-off tile was run");
    sched_read(cpn_sched_pkg::RegRunNow, data);
    require(data[0], "the run-now request of a held-off tile is not pending");
    sched_write(tile_reg(0, cpn_sched_pkg::TileProg), manifest.prog["compare"]);
    check_loads[0] = 1'b1;
    clear_hold(0);
    wait_runs(expect_runs + 1);
    count_expected(cpn_sched_pkg::ResultPass);
    sched_read(tile_reg(0, cpn_sched_pkg::TileResult), data);
    require(data[7:0] == 8'h01, $sformatf("RESULT(0) %h after the hold was cleared", data));
    require(capture_index[0] == manifest.patterns + 1, "captures of the run after the CONFIG error");

    // stored DATA frame error: the stimulus of that pattern is wrong on purpose
    check_loads[0] = 1'b0;
    net_write(NetErr, 32'h3FFF);
    net_read(NetCrcCount, crc_before);
    expect_run(0, "data_flip", cpn_sched_pkg::ResultError, cpn_sched_pkg::ErrFlashData, "stream",
               manifest.error_addr["data_flip"], '1);
    net_read(NetErr, data);
    require((data & ErrCrc) != 0, $sformatf("network ERR %h: the bad frame was not flagged", data));

    // the stored frame's CRC goes out unchanged and every frame after it as filler with an
    // inverted CRC, so each is one CRC event at the network
    net_read(NetCrcCount, data);
    require(data[15:0] - crc_before[15:0] == manifest.frames - manifest.flip_frame,
            $sformatf("network CRC_CNT rose by %0d, %0d bad frames sent", data[15:0] - crc_before[15:0],
                      manifest.frames - manifest.flip_frame));
    wait_tile_idle(0, data);
    clear_hold(0);
    pass_run(0);
    require(tests_started[1] == 0, "running tile 1 was tested");
  endtask

  // the network refuses a tile (isolation never acknowledged in time) and an APB write
  task automatic test_refusal();
    bit [31:0] result;
    bit [31:0] log_a;
    bit [31:0] log_b;
    bit [31:0] status;
    longint shifts;
    tile_running[3] = 1'b1;
    tile_knobs[1].iso_min = 2500;
    tile_knobs[1].iso_max = 2500;
    shifts = tile_shifts[1];
    run_tile(1, "compare", result, log_a, log_b);
    count_expected(cpn_sched_pkg::ResultNotRun);
    require(result[7:0] == 8'h03, $sformatf("RESULT(1) %h, expected NOT RUN", result));
    require(log_a[10:0] == 11'h301 && log_a[27:16] == manifest.at("compare", "check_not_run"),
            $sformatf("log entry %h, expected NOT RUN of tile 1 at the refusal check", log_a));
    require((log_b & StatusRefused) != 0, $sformatf("log value %h without the refusal", log_b));
    check_irq(cpn_sched_pkg::ResultNotRun);
    require(tile_shifts[1] == shifts, "a refused tile was shifted");
    tile_knobs[1].iso_min = 1;
    tile_knobs[1].iso_max = 10;
    wait_tile_idle(1, status);
    pass_run(1);

    // a write that the network refuses ends the run in error with its address
    expect_run(1, "apb_refused", cpn_sched_pkg::ResultError, cpn_sched_pkg::ErrApb, "write", 32'(NetWidth), '1);
    net_read(NetWidth, status);
    require(status == 32'h2, $sformatf("network WIDTH %h after the refused write", status));
    clear_hold(1);
    pass_run(1);
    require(tests_started[3] == 0, "running tile 3 was tested");
  endtask

  // a CONFIG that the network rejects makes the DATA behind it stale, and the drop is missed
  task automatic test_stale();
    bit [31:0] data;
    bit [31:0] count_before;
    tile_running[0] = 1'b1;
    net_read(NetStaleCount, count_before);
    net_write(NetErr, 32'h3FFF);
    expect_run(2, "stale", cpn_sched_pkg::ResultError, cpn_sched_pkg::ErrReturnMissing, "stream", '0, '1);
    net_read(NetStaleCount, data);
    require(data[15:0] > count_before[15:0], $sformatf("network STALE_CNT %0d, no stale drop", data[15:0]));
    net_read(NetErr, data);
    require((data & ErrStale) != 0 && (data & ErrCfgReject) != 0, $sformatf("network ERR %h", data));
    wait_tile_idle(2, data);
    clear_hold(2);
    pass_run(2);
  endtask

  // T1: a header error at the network's ingress in mid-run, or at the packet boundary between two
  // STREAM commands. The error sequence must release the tile, and the next run of the same tile
  // must pass with every chain load in place.
  task automatic test_t1(bit boundary);
    bit [31:0] data;
    int unsigned tile;
    string prog_name;
    tile = boundary ? 1 : 2;
    prog_name = boundary ? "split2" : "split1";
    tile_running[0] = 1'b1;
    check_loads[tile] = 1'b1;
    inject_at = manifest.inject_split;
    inject_mask = 32'h0000_0001;
    injected = 1'b0;
    inject_armed = 1'b1;
    net_write(NetErr, 32'h3FFF);
    if (boundary) begin
      expect_run(tile, prog_name, cpn_sched_pkg::ResultError, cpn_sched_pkg::ErrReturnTimeout, "stream2", '0, '1);
    end else begin
      expect_run(tile, prog_name, cpn_sched_pkg::ResultError, cpn_sched_pkg::ErrReturnMissing, "stream", '0, '1);
    end
    require(injected, "the header error was never injected");
    net_read(NetErr, data);
    require((data & ErrHeader) != 0, $sformatf("network ERR %h: no header error seen", data));
    wait_tile_idle(tile, data);
    require(!iso_req[tile] && !drain_req[tile], $sformatf("tile %0d left isolated after the error", tile));
    clear_hold(tile);
    pass_run(tile);
    pass_run(tile);
  endtask

  // T3: the tile-reset acknowledge never comes, so the restore cannot finish
  task automatic test_t3();
    bit [31:0] result;
    bit [31:0] log_a;
    bit [31:0] log_b;
    bit [31:0] status;
    tile_running[2] = 1'b1;
    check_loads[0] = 1'b1;
    tile_knobs[0].reset_drop = 1'b1;
    run_tile(0, "compare", result, log_a, log_b);
    require(result[2:0] != cpn_sched_pkg::ResultPass, "a restore that never ended passed");
    require(result[7:0] == 8'h03, $sformatf("RESULT(0) %h, expected NOT RUN", result));
    require(log_a[27:16] == manifest.at("compare", "poll") && (log_b & 32'h0000_C000) == 32'h0000_8000,
            $sformatf("log entry %h %h, expected the poll with the tile restoring", log_a, log_b));
    count_expected(cpn_sched_pkg::ResultNotRun);
    check_irq(cpn_sched_pkg::ResultNotRun);
    net_read(core_reg(0, NetCoreStatus), status);
    require((status & StatusRestoreTimeout) != 0, $sformatf("CORE_STATUS(0) %h without the restore timeout",
                                                             status));
    tile_knobs[0].reset_drop = 1'b0;
    wait_tile_idle(0, status);
    pass_run(0);
  endtask

  // CTRL.ABORT in the middle of the DATA packet: the open packet is completed with filler
  // frames, the error sequence releases the tile, and the next run passes
  task automatic test_abort();
    bit [31:0] crc_before;
    bit [31:0] data;
    tile_running[3] = 1'b1;
    net_read(NetCrcCount, crc_before);
    fork
      begin
        @(posedge sched_busy);
        repeat (2) @(posedge clk);
        wait (run_words >= 60);
        sched_write(cpn_sched_pkg::RegCtrl, 32'h2);
      end
    join_none
    expect_run(1, "compare", cpn_sched_pkg::ResultError, cpn_sched_pkg::ErrAbort, "stream", '0, '1);
    net_read(NetCrcCount, data);
    require(data[15:0] != crc_before[15:0] && data[15:0] - crc_before[15:0] <= manifest.frames,
            $sformatf("network CRC_CNT rose by %0d after an abort inside the DATA packet",
                      data[15:0] - crc_before[15:0]));
    wait_tile_idle(1, data);
    require(!iso_req[1] && !drain_req[1], "tile 1 left isolated after the abort");
    clear_hold(1);
    pass_run(1);

    // an abort while the POLL waits for a restore that does not end
    tile_knobs[1].reset_drop = 1'b1;
    fork
      begin
        int unsigned reads;
        reads = 0;
        @(posedge sched_busy);
        while (reads < 3) begin
          @(posedge clk);
          if (arb_psel[Master] && arb_penable[Master] && arb_pready[Master] && !arb_pwrite[Master] &&
              arb_paddr[Master] == core_reg(1, NetCoreStatus)) reads++;
        end
        sched_write(cpn_sched_pkg::RegCtrl, 32'h2);
      end
    join_none
    expect_run(1, "compare", cpn_sched_pkg::ResultError, cpn_sched_pkg::ErrAbort, "poll", '0, '1);
    tile_knobs[1].reset_drop = 1'b0;
    wait_tile_idle(1, data);
    clear_hold(1);
    pass_run(1);
    require(tests_started[3] == 0, "running tile 3 was tested");
  endtask

  // error responses of the flash on an image word and on a command word
  task automatic test_axi_errors();
    bit [31:0] address;
    bit [31:0] data;
    tile_running[0] = 1'b1;
    // the response belongs to the whole beat, so the run meets it at the beat's first word
    address = manifest.image_addr["compare"] + 32'd400;
    u_flash.error_addr = address;
    u_flash.error_resp = 2'b10;
    expect_run(2, "compare", cpn_sched_pkg::ResultError, cpn_sched_pkg::ErrAxiSlvErr, "stream",
               address & ~32'(AxiDataW / 8 - 1), '1);
    u_flash.error_addr = '1;
    wait_tile_idle(2, data);
    clear_hold(2);
    pass_run(2);

    // the first word of the third command (the DIAG_CTRL write) answers DECERR
    address = manifest.prog["compare"] + 32'd16;
    u_flash.error_addr = address;
    u_flash.error_resp = 2'b11;
    expect_run(2, "compare", cpn_sched_pkg::ResultError, cpn_sched_pkg::ErrAxiDecErr, "clear_diag", address, '1);
    u_flash.error_addr = '1;
    clear_hold(2);
    pass_run(2);
    require(tests_started[0] == 0, "running tile 0 was tested");
  endtask

  // The network's port hangs for the scheduler's accesses to CORE_STATUS(0): the access times
  // out, the run ends in error and the scheduler stops until software clears STOPPED.
  task automatic test_apb_timeout();
    bit [31:0] data;
    bit [31:0] runs;
    tile_running[3] = 1'b1;
    sched_write(cpn_sched_pkg::RegApbTimeout, 200);
    u_arb.block_master = Master;
    u_arb.block_addr = core_reg(0, NetCoreStatus);
    u_arb.block_on = 1'b1;
    expect_run(0, "compare", cpn_sched_pkg::ResultError, cpn_sched_pkg::ErrApbTimeout, "clear_status",
               32'(core_reg(0, NetCoreStatus)), '1);
    sched_read(cpn_sched_pkg::RegStatus, data);
    require(data[1:0] == 2'b10, $sformatf("STATUS %h after an APB timeout, STOPPED expected", data));

    // stopped: a run-now request waits
    sched_read(cpn_sched_pkg::RegRunCount, runs);
    sched_write(cpn_sched_pkg::RegRunNow, 32'h2);
    repeat (5000) @(posedge clk);
    sched_read(cpn_sched_pkg::RegRunCount, data);
    require(data == runs, "a run was picked while the scheduler was stopped");
    u_arb.block_on = 1'b0;
    check_loads[1] = 1'b1;
    sched_write(cpn_sched_pkg::RegStatus, 32'h2);
    wait_runs(runs[15:0] + 1);
    count_expected(cpn_sched_pkg::ResultPass);
    sched_read(tile_reg(1, cpn_sched_pkg::TileResult), data);
    require(data[7:0] == 8'h01, $sformatf("RESULT(1) %h after STOPPED was cleared", data));
    sched_read(cpn_sched_pkg::RegStatus, data);
    require(data[1] == 1'b0, $sformatf("STATUS %h after the clear", data));
    wait_tile_idle(0, data);
    clear_hold(0);
    pass_run(0);
    require(tests_started[3] == 0, "running tile 3 was tested");
  endtask

  // a run-now request for a tile at work stays pending until the tile is idle
  task automatic test_run_now_pending();
    bit [31:0] data;
    bit [31:0] runs;
    tile_running[3] = 1'b1;
    check_loads[3] = 1'b1;
    sched_read(cpn_sched_pkg::RegRunCount, runs);
    sched_write(cpn_sched_pkg::RegRunNow, 32'h8);
    repeat (6000) @(posedge clk);
    sched_read(cpn_sched_pkg::RegRunCount, data);
    require(data == runs, "a tile at work was run");
    sched_read(cpn_sched_pkg::RegRunNow, data);
    require(data[3:0] == 4'b1000, $sformatf("RUN_NOW %h while tile 3 works", data));
    pass_run(0);
    sched_read(cpn_sched_pkg::RegRunNow, data);
    require(data[3:0] == 4'b1000, $sformatf("RUN_NOW %h after another tile's run", data));
    tile_running[3] = 1'b0;
    wait_runs(runs[15:0] + 2);
    count_expected(cpn_sched_pkg::ResultPass);
    sched_read(tile_reg(3, cpn_sched_pkg::TileResult), data);
    require(data[7:0] == 8'h01, $sformatf("RESULT(3) %h once the tile was idle", data));
    require(tests_started[3] == 1 && capture_index[3] == manifest.patterns + 1, "tile 3's pending run");
    sched_read(cpn_sched_pkg::RegRunNow, data);
    require(data[3:0] == 0, $sformatf("RUN_NOW %h after the pending run", data));
  endtask

  // The scheduler and the network's bus domain are reset together in the middle of a run. The
  // tile controller, outside the bus domain, restores the tile, and the next run passes from a
  // fresh pattern count.
  task automatic test_reset_mid_run();
    bit [31:0] data;
    bit error;
    int unsigned waits;
    tile_running[2] = 1'b1;
    check_loads[1] = 1'b1;
    sched_write(tile_reg(1, cpn_sched_pkg::TileProg), manifest.prog["compare"]);
    sched_write(cpn_sched_pkg::RegRunNow, 32'h2);
    @(posedge sched_busy);
    repeat (2) @(posedge clk);
    wait (run_words >= 120);
    require(iso_req[1], "tile 1 not in its test at the reset");
    rst_n <= 1'b0;
    repeat (10) @(posedge clk);
    rst_n <= 1'b1;

    // access from the first cycle after the reset
    waits = 0;
    sched_psel <= 1'b1;
    sched_penable <= 1'b0;
    sched_pwrite <= 1'b0;
    sched_paddr <= cpn_sched_pkg::RegId;
    @(posedge clk);
    sched_penable <= 1'b1;
    do begin
      @(posedge clk);
      waits++;
    end while (!sched_pready && waits < 20);
    data = sched_prdata;
    error = sched_pslverr;
    sched_psel <= 1'b0;
    sched_penable <= 1'b0;
    require(sched_pready && !error && data == (32'hC0E6_0100 | NumCores),
            $sformatf("first access after the reset: ready %0b error %0b ID %h after %0d access cycles",
                      sched_pready, error, data, waits));
    $display("first access after the reset answered after %0d access cycles", waits);
    sched_read(cpn_sched_pkg::RegRunCount, data);
    require(data == 0 && !sched_busy, $sformatf("RUN_CNT %h, busy %0b after the reset", data, sched_busy));
    expect_runs = 0;
    expect_pass = 0;
    repeat (10) @(posedge clk);
    configure();
    wait_tile_idle(1, data);
    require(!iso_req[1] && !drain_req[1], "tile 1 left isolated after the bus reset");
    pass_run(1);
    pass_run(1);
    require(tests_started[2] == 0, "running tile 2 was tested");
  endtask

  // A random mix of the scenarios above on random tiles, with random tiles at work. Each run's
  // outcome is the one the directed test of its scenario expects.
  task automatic test_random();
    int unsigned runs;
    int unsigned tile;
    int unsigned scenario;
    int unsigned flip;
    int unsigned word;
    bit [31:0] address;
    bit [31:0] data;
    string name;
    if (!$value$plusargs("runs=%d", runs)) runs = 16;
    for (int r = 0; r < runs; r++) begin
      // tiles at work and the tile tested
      tile = $urandom_range(0, NumCores - 1);
      for (int t = 0; t < NumCores; t++) tile_running[t] = (t != tile) && ($urandom % 100) < 40;
      scenario = $urandom_range(0, 7);
      $display("%0t: random run %0d: scenario %0d on tile %0d", $realtime, r, scenario, tile);
      case (scenario)
        0, 1: pass_run(tile);
        2: begin
          tile_knobs[tile].xheavy = 1'b1;
          check_loads[tile] = 1'b1;
          expect_run(tile, "compare", cpn_sched_pkg::ResultFail, cpn_sched_pkg::ErrNone, "check_fail", StatusFail,
                     StatusFail | StatusIdleBits | StatusNotRunBits);
          tile_knobs[tile].xheavy = 1'b0;
        end
        3: begin
          flip = $urandom_range(0, manifest.flips - 1);
          name = $sformatf("flip%0d", flip);
          check_loads[tile] = 1'b0;
          expect_run(tile, name, cpn_sched_pkg::ResultError, cpn_sched_pkg::ErrFlashData, "stream",
                     manifest.error_addr[name], '1);
        end
        4: begin
          word = $urandom_range(8, 180);
          check_loads[tile] = 1'b0;
          fork
            begin
              @(posedge sched_busy);
              repeat (2) @(posedge clk);
              wait (run_words >= word);
              sched_write(cpn_sched_pkg::RegCtrl, 32'h2);
            end
          join_none
          expect_run(tile, "compare", cpn_sched_pkg::ResultError, cpn_sched_pkg::ErrAbort, "stream", '0, '1);
        end
        5: begin
          word = $urandom_range(0, manifest.image_words["compare"] - 1);
          address = manifest.image_addr["compare"] + 32'(4 * word);
          u_flash.error_addr = address;
          u_flash.error_resp = ($urandom % 2) ? 2'b10 : 2'b11;
          address = address & ~32'(AxiDataW / 8 - 1);
          if (address < manifest.image_addr["compare"]) address = manifest.image_addr["compare"];
          check_loads[tile] = 1'b0;
          expect_run(tile, "compare", cpn_sched_pkg::ResultError,
                     u_flash.error_resp == 2'b10 ? cpn_sched_pkg::ErrAxiSlvErr : cpn_sched_pkg::ErrAxiDecErr,
                     "stream", address, '1);
          u_flash.error_addr = '1;
        end
        6: begin
          inject_at = manifest.inject_split;
          inject_mask = 32'(1) << $urandom_range(0, 31);
          inject_armed = 1'b1;
          check_loads[tile] = 1'b1;
          expect_run(tile, "split1", cpn_sched_pkg::ResultError, cpn_sched_pkg::ErrReturnMissing, "stream", '0, '1);
          inject_armed = 1'b0;
        end
        default: begin
          check_loads[tile] = 1'b0;
          expect_run(tile, "lbist", cpn_sched_pkg::ResultPass, cpn_sched_pkg::ErrNone, "end", '0, '0);
        end
      endcase
      wait_tile_idle(tile, data);
      sched_read(cpn_sched_pkg::RegHold, data);
      if (data[tile]) sched_write(cpn_sched_pkg::RegHold, 32'(1) << tile);
    end
    for (int t = 0; t < NumCores; t++) tile_running[t] = 1'b0;
  endtask

  // T6: run 1 ends in error while node 0 still holds its DATA header, and run 2 of a healthy tile
  // follows at once, reading an EPOCH that lags behind the epochs run 1 allocated
  task automatic test_t6_epoch();
    bit [31:0] count_before;
    bit [31:0] data;
    bit [31:0] result;
    bit [31:0] log_a;
    bit [31:0] log_b;
    bit [31:0] epoch;
    bit [31:0] image;
    int unsigned started;
    localparam int unsigned EmptyProgWord = 32'hF000;
    localparam int unsigned EmptyImageWord = 32'hF100;
    int unsigned drain_cycles = 500;
    void'($value$plusargs("drain=%d", drain_cycles));
    tile_running[2] = 1'b1;
    tile_running[3] = 1'b1;
    check_loads[1] = 1'b1;
    started = tests_started[1];
    tile_knobs[0].drain_min = drain_cycles;
    tile_knobs[0].drain_max = drain_cycles;

    // the compare program over its CONFIG and an empty DATA packet, so the STREAM ends while node 0 holds
    image = manifest.prog["compare"] / 4;
    for (int i = 0; i < 18; i++) u_flash.mem[EmptyProgWord + i] = u_flash.mem[image + i];
    image = u_flash.mem[image + 7] / 4;
    u_flash.mem[EmptyProgWord + 6] = {u_flash.mem[EmptyProgWord + 6][31:20], 20'd6};
    u_flash.mem[EmptyProgWord + 7] = 4 * EmptyImageWord;
    for (int i = 0; i < 5; i++) u_flash.mem[EmptyImageWord + i] = u_flash.mem[image + i];
    data = {u_flash.mem[image + 5][31:25], 17'd0, 8'h00};
    u_flash.mem[EmptyImageWord + 5] = {data[31:8], header_check(data)};
    sched_write(tile_reg(0, cpn_sched_pkg::TileProg), 4 * EmptyProgWord);
    net_read(NetEpoch, epoch);
    require(epoch[2:0] == 0 && !epoch[12], $sformatf("network EPOCH %h at the start, epoch 0 expected", epoch));
    sched_write(cpn_sched_pkg::RegReturnTimeout, 200);
    sched_write(cpn_sched_pkg::RegCtrl, 32'h8);
    sched_write(cpn_sched_pkg::RegIrqStatus, 32'hF);
    sched_read(cpn_sched_pkg::RegRunCount, count_before);

    // run 2 is requested while run 1 is busy, so it starts as soon as run 1 ends
    sched_write(cpn_sched_pkg::RegRunNow, 32'h1);
    do sched_read(cpn_sched_pkg::RegStatus, data); while (!data[0]);
    sched_write(cpn_sched_pkg::RegRunNow, 32'h2);
    wait_runs(count_before[15:0] + 2);
    wait_not_busy();
    $display("%0t: run 2 read EPOCH %h", $realtime, epoch_read);
    count_expected(cpn_sched_pkg::ResultError);
    count_expected(cpn_sched_pkg::ResultPass);

    // run 1 ends in error on its STREAM, run 2 passes and its tile is not held off
    sched_read(tile_reg(0, cpn_sched_pkg::TileResult), result);
    sched_read(cpn_sched_pkg::RegLogBase, log_a);
    sched_read(cpn_sched_pkg::RegLogBase + 12'h4, log_b);
    $display("%0t: tile 0: %s, error %0d, log %h %h", $realtime, result_name(result[2:0]), result[7:4], log_a, log_b);
    require(result[2:0] == cpn_sched_pkg::ResultError && result[7:4] == cpn_sched_pkg::ErrReturnMissing,
            $sformatf("run 1: RESULT(0) %h, expected ERROR with RETURN_MISSING", result));
    require(log_a[4:0] == 0 && log_a[10:8] == cpn_sched_pkg::ResultError &&
            log_a[15:12] == cpn_sched_pkg::ErrReturnMissing && log_a[27:16] == manifest.at("compare", "stream"),
            $sformatf("run 1: log entry %h, expected tile 0 with RETURN_MISSING at the stream", log_a));
    sched_read(tile_reg(1, cpn_sched_pkg::TileResult), result);
    $display("%0t: tile 1: %s, error %0d", $realtime, result_name(result[2:0]), result[7:4]);
    require(result[2:0] == cpn_sched_pkg::ResultPass && result[7:4] == cpn_sched_pkg::ErrNone,
            $sformatf("run 2: RESULT(1) %h, expected PASS on a healthy tile", result));
    require(tests_started[1] == started + 1, $sformatf("run 2: %0d tests of tile 1", tests_started[1] - started));
    sched_read(cpn_sched_pkg::RegHold, data);
    require(data[1:0] == 2'b01, $sformatf("HOLD %h, tile 0 alone held off expected", data));
    sched_read(cpn_sched_pkg::RegLogCount, data);
    require(data[18:16] == 1, $sformatf("LOG_COUNT %h, only run 1 logged expected", data));
    sched_write(cpn_sched_pkg::RegIrqStatus, 32'hF);

    // tile 0 drains at its own pace and passes its next run
    sched_write(cpn_sched_pkg::RegReturnTimeout, ReturnTimeout);
    tile_knobs[0].drain_min = 2;
    tile_knobs[0].drain_max = 12;
    wait_tile_idle(0, data);
    clear_hold(0);
    pass_run(0);
    pass_run(1);
  endtask

  task automatic run_test();
    power_up();
    configure();
    case (test_name)
      "periodic": test_periodic();
      "fail_logged": test_fail_logged();
      "lbist": test_lbist();
      "no_drain": test_no_drain();
      "flash_errors": test_flash_errors();
      "refusal": test_refusal();
      "stale": test_stale();
      "t1_header": test_t1(1'b0);
      "t1_boundary": test_t1(1'b1);
      "t3_reset_ack": test_t3();
      "abort": test_abort();
      "axi_errors": test_axi_errors();
      "random": test_random();
      "run_now_pending": test_run_now_pending();
      "reset_mid_run": test_reset_mid_run();
      "apb_timeout": test_apb_timeout();
      "t6_epoch": test_t6_epoch();
      default: check_fail($sformatf("unknown test %s", test_name));
    endcase
    final_counts();
    $display("%0d chain loads compared with the pattern tool's, %0d differed", loads_checked, load_mismatches);
    require(loads_checked > 0 || test_name == "lbist", "no chain load was compared");
    if (error_count == 0) begin
      $display("TEST %s PASS", test_name);
    end else begin
      $display("TEST %s FAIL %s", test_name, first_error);
      $error("test %s failed", test_name);
    end
    $finish;
  endtask

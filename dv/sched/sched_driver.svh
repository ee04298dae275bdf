  // register port driver and run helpers

  localparam logic [15:0] EpochReg = 16'h001C;

  longint unsigned last_access_waits = 0;
  bit trace = $test$plusargs("trace");
  bit compare_all = $test$plusargs("compare_all");

  task automatic reg_access(input bit write, input logic [11:0] addr, input logic [31:0] wdata,
                            output logic [31:0] data, output bit error, input bit now = 1'b0);
    int unsigned waits;
    bit near_reset;
    near_reset = since_release() < 6 || now;
    if (!now) @(negedge vif.clk);
    vif.psel = 1'b1;
    vif.penable = 1'b0;
    vif.pwrite = write;
    vif.paddr = addr;
    vif.pwdata = wdata;
    @(negedge vif.clk);
    vif.penable = 1'b1;
    waits = 1;
    #0.1;
    while (vif.pready !== 1'b1) begin
      @(negedge vif.clk);
      #0.1;
      waits++;
      if (waits > 40) begin
        mismatch($sformatf("register port: no pready for the access to %03h", addr));
        break;
      end
    end
    data = vif.prdata;
    error = vif.pslverr;
    last_access_waits = waits;
    checks++;
    if (!near_reset && waits != 2)
      mismatch($sformatf("register port: pready in access cycle %0d of the access to %03h, expected 2", waits, addr));
    if (near_reset && waits > 6) mismatch($sformatf("register port: pready in access cycle %0d after reset", waits));
    @(posedge vif.clk);
    #0.1;
    vif.psel = 1'b0;
    vif.penable = 1'b0;
    vif.pwrite = 1'b0;
  endtask

  task automatic reg_write(input logic [11:0] addr, input logic [31:0] data, input bit now = 1'b0);
    logic [31:0] read_back;
    bit error;
    bit was_busy;
    reg_access(1'b1, addr, data, read_back, error, now);
    was_busy = busy_q;
    checks++;
    if (error != !state.mapped(addr)) mismatch($sformatf("register port: write to %03h, pslverr %0d", addr, error));
    if (read_back != 0) mismatch($sformatf("register port: read data %08h on a write", read_back));
    if (trace) $display("[%0d] write %03h %08h", cycle, addr, data);
    if (!error) begin
      state_before_write = state.copy();
      last_write_cycle = cycle;
      last_write_addr = addr;
      last_write_data = data;
      state.write(addr, data);
      state_after_write = state.copy();
      if (addr == RegRunNow) run_now_since_begin |= data;
      if (addr == RegCtrl && data[CtrlAbortBit] && in_run) begin
        abort_written = 1'b1;
        abort_words = run_words.size();
        abort_cycle = cycle;
      end
    end
  endtask

  // A write that the ticks act on is kept away from a tick, because the specification gives no cycle
  // rule for the two in the same cycle and the model cannot tell the order.
  task automatic reg_write_between_ticks(input logic [11:0] addr, input logic [31:0] data);
    while (tick_counter < 8 || tick_counter + 12 > tick_period) @(negedge vif.clk);
    reg_write(addr, data);
  endtask

  task automatic reg_read(input logic [11:0] addr, output logic [31:0] data);
    bit error;
    reg_access(1'b0, addr, '0, data, error);
    checks++;
    if (error != !state.mapped(addr)) mismatch($sformatf("register port: read of %03h, pslverr %0d", addr, error));
    if (error && data != 0) mismatch($sformatf("register port: read data %08h with pslverr", data));
  endtask

  task automatic reg_expect(input logic [11:0] addr, input string name);
    logic [31:0] data;
    reg_read(addr, data);
    expect_word($sformatf("%s (%03h)", name, addr), data, state.read(addr));
  endtask

  function automatic logic [11:0] tile_reg(int unsigned tile, logic [3:0] offset);
    return RegTileBase + TileWindowBytes * tile + offset;
  endfunction

  // the registers that a run changes
  task automatic check_results(int unsigned tile);
    reg_expect(tile_reg(tile, TileResult), "RESULT");
    reg_expect(RegRunCount, "RUN_CNT");
    reg_expect(RegPassCount, "PASS_CNT");
    reg_expect(RegFailCount, "FAIL_CNT");
    reg_expect(RegNotRunCount, "NOT_RUN_CNT");
    reg_expect(RegErrorCount, "ERROR_CNT");
    reg_expect(RegLogCount, "LOG_COUNT");
    for (int n = 0; n < LogEntries; n++) begin
      reg_expect(RegLogBase + 8 * n, $sformatf("LOG_A(%0d)", n));
      reg_expect(RegLogBase + 8 * n + 4, $sformatf("LOG_B(%0d)", n));
    end
    reg_expect(RegIrqStatus, "IRQ_STATUS");
    reg_expect(RegHold, "HOLD");
    if (!vif.busy) reg_expect(RegStatus, "STATUS");
    checks++;
    if (vif.irq !== state.irq()) mismatch($sformatf("irq_o is %0d, expected %0d", vif.irq, state.irq()));
  endtask

  // the result of a run whose candidates differ, from the log
  task automatic resolve_run();
    logic [31:0] log_a;
    logic [31:0] log_b;
    logic [31:0] count;
    log_word_t entry;
    bit found;
    if (!run_unresolved) return;
    reg_read(RegLogCount, count);
    found = 1'b0;
    if (count[18:16] != 0 && count[18:16] > 3'(state.log_kept)) begin
      reg_read(RegLogBase + 8 * state.log_kept, log_a);
      reg_read(RegLogBase + 8 * state.log_kept + 4, log_b);
      entry = log_a;
      foreach (pending[k]) begin
        if (pending[k].result.result != ResultPass && entry.result == pending[k].result.result &&
            entry.error == pending[k].result.error && entry.index == pending[k].result.index &&
            log_b == pending[k].result.value && entry.tile == pending[k].result.tile) begin
          last_prediction = pending[k];
          found = 1'b1;
          break;
        end
      end
    end else begin
      foreach (pending[k]) begin
        if (pending[k].result.result == ResultPass) begin
          last_prediction = pending[k];
          found = 1'b1;
          break;
        end
      end
    end
    checks++;
    if (!found) begin
      mismatch("run: the logged result fits none of the runs that the stream allows");
      last_prediction = pending[0];
    end
    carry_epoch(last_prediction);
    state.finish(last_prediction.result);
    run_unresolved = 1'b0;
  endtask

  task automatic wait_cycles(int unsigned count);
    repeat (count) @(negedge vif.clk);
  endtask

  task automatic wait_runs_done(int unsigned count);
    while (runs_done < count) @(negedge vif.clk);
    @(negedge vif.clk);
  endtask

  // one run-now run of a tile, judged and its registers checked
  task automatic run_one(int unsigned tile, output sched_prediction prediction);
    int unsigned runs_before;
    runs_before = runs_done;
    reg_write(RegRunNow, 32'(1) << tile);
    wait_runs_done(runs_before + 1);
    resolve_run();
    prediction = last_prediction;
    wait_cycles(2);
    check_results(tile);
  endtask

  task automatic clear_after(sched_prediction prediction);
    if (prediction.result.result == ResultError) reg_write(RegHold, 32'(1) << prediction.result.tile);
    if (prediction.result.error == ErrApbTimeout) reg_write(RegStatus, 32'h2);
  endtask

  task automatic expect_result(sched_prediction prediction, result_e result, error_e error, string what);
    checks++;
    if (prediction.result.result != result || prediction.result.error != error)
      mismatch($sformatf("%s: the run ended with result %0d error %0d, the test aims at result %0d error %0d", what,
                         prediction.result.result, prediction.result.error, result, error));
  endtask

  // flash layout
  function automatic logic [31:0] prog_addr(int unsigned tile);
    return 32'h0001_0000 + tile * 32'h0000_0400 + (tile % 2) * 4;
  endfunction

  logic [31:0] next_image = 32'h0008_0004;

  function automatic logic [31:0] place(sched_image image);
    logic [31:0] addr;
    addr = next_image;
    flash.put_words(addr, image.words);
    next_image += 4 * image.words.size() + 4 * (1 + rng.below(3));
    if (next_image > 32'h000F_0000) next_image = 32'h0008_0004;
    return addr;
  endfunction

  function automatic void load_program(int unsigned tile, sched_program program_words);
    flash.put_words(state.prog[tile], program_words.words);
  endfunction

  function automatic logic [31:0] record_for(int unsigned node);
    return {5'(node), 2'b01, 1'b0, 2'b00, 14'd0, 8'd16};
  endfunction

  function automatic void random_payload(ref logic [31:0] payload[$], input int unsigned words);
    logic [63:0] value;
    payload.delete();
    for (int unsigned i = 0; i < words; i++) begin
      value = rng.next();
      payload.push_back(value[31:0]);
    end
  endfunction

  // SYNC, a CONFIG for the node and a DATA packet of the given frames
  function automatic sched_image good_image(int unsigned node, logic [3:0] epoch, int unsigned frames,
                                            int unsigned frame_words);
    sched_image image;
    logic [31:0] records[$];
    logic [31:0] payload[$];
    image = new();
    records.push_back(record_for(node));
    image.sync();
    image.config_packet(epoch, records);
    random_payload(payload, frames * frame_words);
    image.data_packet(epoch, frame_words, payload);
    return image;
  endfunction

  task automatic setup_defaults();
    reg_write(RegPrescale, 15);
    reg_write(RegGrace, 4);
    reg_write(RegReturnTimeout, 400);
    reg_write(RegPollTimeout, 300);
    reg_write(RegApbTimeout, 24);
    reg_write(RegIrqEnable, 32'hF);
    for (int t = 0; t < NumTiles; t++) reg_write(tile_reg(t, TileProg), prog_addr(t));
    net.regs[EpochReg] = 32'h0000_0013;
  endtask

  task automatic start_bench();
    vif.rst_n = 1'b0;
    wait_cycles(6);
    vif.rst_n = 1'b1;
    state.reset();
    wait_cycles(4);
  endtask

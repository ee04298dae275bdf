module tb_tap;

  timeunit 1ns;
  timeprecision 1ps;

  import tap_tb_pkg::*;
  import reg_model_pkg::*;

  localparam int unsigned NumCores = 2;
  localparam realtime ClkPeriod = 2.5;

  // rising edges of tck from a launch to a capture that must read BUSY low
  localparam int unsigned IdleEdges = 8;

  localparam int unsigned ApbLimit = 200;
  localparam int unsigned PollLimit = 64;

  typedef struct {
    bit known;
    logic [31:0] rdata;
    bit error;
    bit dropped;
  } outcome_t;

  // clocks and resets
  logic clk_i;
  logic pclk_i;
  logic tck_i;
  logic rst_ni;
  logic presetn_i;
  logic tile_ctl_rst_ni;
  logic trst_ni;
  logic bench_rst_n;
  realtime pclk_period;
  realtime tck_period;

  // stream
  logic in_ready;
  logic [31:0] out_data;
  logic out_valid;

  // apb
  logic [31:0] prdata;
  logic pready;
  logic pslverr;
  logic irq;

  // jtag
  logic tms;
  logic tdi;
  logic tdo;

  // bookkeeping
  string test_name;
  int unsigned checks;
  int unsigned failures;
  string first_failure;
  longint unsigned clk_cycles;
  longint unsigned max_cycles;
  bit tdo_watch;
  bit tdo_check;
  int unsigned edges_since_launch;
  int unsigned launches;
  bit ignored_expected;
  outcome_t last;
  tap_model tap;
  reg_model regs;

  tb_harness #(
    .NumCores    (NumCores),
    .ClkPeriod   (ClkPeriod),
    .ApbWaitLimit(ApbLimit)
  ) u_harness (
    .clk_o          (clk_i),
    .pclk_o         (pclk_i),
    .pclk_period_o  (pclk_period),
    .rst_ni         (rst_ni),
    .presetn_i      (presetn_i),
    .tile_ctl_rst_ni(tile_ctl_rst_ni),
    .trst_ni        (trst_ni),
    .bench_rst_ni   (bench_rst_n),
    .in_data_i      ('0),
    .in_valid_i     (1'b0),
    .in_ready_o     (in_ready),
    .out_data_o     (out_data),
    .out_valid_o    (out_valid),
    .prdata_o       (prdata),
    .pready_o       (pready),
    .pslverr_o      (pslverr),
    .tck_i          (tck_i),
    .tms_i          (tms),
    .tdi_i          (tdi),
    .tdo_o          (tdo),
    .irq_o          (irq)
  );

  // checks
  function automatic void note_failure(string what);
    failures++;
    if (failures == 1) first_failure = what;
    $display("%0t check failed: %s", $realtime, what);
  endfunction

  function automatic void check(bit ok, string what);
    checks++;
    if (!ok) note_failure(what);
  endfunction

  task automatic finish_test();
    if (failures == 0 && checks == 0) note_failure("no check was made");
    $display("checks %0d, failures %0d", checks, failures);
    if (failures != 0) begin
      $display("TEST %s FAIL %s", test_name, first_failure);
      $error("test %s failed", test_name);
    end else begin
      $display("TEST %s PASS", test_name);
    end
    $finish;
  endtask

  task automatic abort_test(string what);
    note_failure(what);
    finish_test();
  endtask

  // TDO may change only while TCK is low, or when trst_ni clears it.
  always @(tdo) begin
    if (tdo_watch && tck_i === 1'b1 && trst_ni === 1'b1) note_failure("tdo_o changed while tck_i was high");
  end

  // cycle watchdog
  always @(posedge clk_i) begin
    clk_cycles++;
    if (clk_cycles == max_cycles) abort_test($sformatf("watchdog: not finished after %0d clk_i cycles", max_cycles));
  end

  // jtag host
  task automatic set_tck_period(realtime period);
    tck_period = period;
  endtask

  // One TCK cycle, starting and ending low. TDO is sampled just before the
  // rising edge, as a host does, and again just before the falling edge.
  task automatic tick_body(bit tms_value, bit tdi_value, output logic tdo_sample);
    logic tdo_late;
    tms = tms_value;
    tdi = tdi_value;
    #(tck_period / 2);
    tdo_sample = tdo;
    if (tap.tdo_known && tdo_check) begin
      check(tdo_sample === tap.tdo,
            $sformatf("tdo_o %b before the rising edge in %s, expected %b", tdo_sample, tap.state.name(), tap.tdo));
    end
    tck_i = 1'b1;
    tap.rise(tms_value, tdi_value);
    edges_since_launch++;
    if (tap.launched) edges_since_launch = 0;
    #(tck_period / 2 - 1ps);
    tdo_late = tdo;
    check(tdo_late === tdo_sample || trst_ni !== 1'b1, "tdo_o changed between the rising and the falling edge");
    #1ps;
    tck_i = 1'b0;
    tap.fall();
  endtask

  task automatic clock(bit tms_value, bit tdi_value = 1'b0);
    logic unused;
    tick(tms_value, tdi_value, unused);
  endtask

  task automatic go_to(tap_state_e target);
    bit path[$];
    tms_path(tap.state, target, path);
    foreach (path[i]) clock(path[i]);
  endtask

  task automatic reset_by_tms();
    repeat (5) clock(1'b1);
  endtask

  // Shifts an instruction and leaves through Update-IR to Run-Test/Idle.
  task automatic scan_ir_body(logic [3:0] code, output logic [3:0] captured);
    go_to(ShiftIr);
    for (int i = 0; i < IrLength; i++) tick(i == IrLength - 1, code[i], captured[i]);
    go_to(UpdateIr);
    clock(1'b0);
  endtask

  task automatic load_ir(logic [3:0] code);
    logic [3:0] captured;
    scan_ir(code, captured);
    check(captured === IrCapture, $sformatf("Capture-IR gave %b", captured));
  endtask

  // Shifts a data register and leaves through Update-DR. With park set the
  // scan stops in Pause-DR instead.
  task automatic scan_dr_body(logic [63:0] data, int unsigned length, bit park, output logic [63:0] captured);
    captured = '0;
    go_to(ShiftDr);
    for (int i = 0; i < length; i++) tick(i == length - 1, data[i], captured[i]);
    if (park) begin
      go_to(PauseDr);
    end else begin
      go_to(UpdateDr);
      clock(1'b0);
    end
  endtask

  // leaves Pause-DR and launches at the rising edge that ends the call
  task automatic launch_from_pause();
    go_to(UpdateDr);
    clock(1'b0);
  endtask

  // apb master
  task automatic apb_access_body(input bit write, input logic [12:0] addr, input logic [31:0] wdata,
                                 output logic [31:0] rdata, output logic error);
    apb_master_pkg::apb_result_t result;
    u_harness.u_apb.access_now(write, addr, wdata, result);
    if (result.hung) abort_test($sformatf("apb access to 0x%03h hung", addr));
    rdata = result.rdata;
    error = result.error;
  endtask

  task automatic apb_access(input bit write, input logic [12:0] addr, input logic [31:0] wdata,
                            output logic [31:0] rdata, output logic error);
    @(posedge pclk_i);
    apb_access_now(write, addr, wdata, rdata, error);
  endtask

  task automatic apb_read(logic [12:0] addr, output logic [31:0] rdata);
    logic error;
    apb_access(1'b0, addr, '0, rdata, error);
    check(error === 1'b0, $sformatf("apb read of 0x%03h answered with an error", addr));
  endtask

  task automatic apb_expect(logic [12:0] addr);
    logic [31:0] rdata;
    apb_read(addr, rdata);
    check(rdata === regs.read(addr),
          $sformatf("apb read of 0x%03h gave 0x%08h, expected 0x%08h", addr, rdata, regs.read(addr)));
  endtask

  task automatic apb_write(logic [12:0] addr, logic [31:0] data);
    logic [31:0] rdata;
    logic error;
    apb_access(1'b1, addr, data, rdata, error);
    check(error === regs.error(1'b1, addr, data), $sformatf("apb write of 0x%03h: pslverr %b", addr, error));
    regs.write(addr, data);
  endtask

  task automatic apb_check_all();
    logic [12:0] list[$];
    regs.mapped_addresses(list);
    foreach (list[i]) apb_expect(list[i]);
  endtask

  // register access through the tap
  function automatic outcome_t predict(bit write, logic [12:0] addr, logic [31:0] wdata);
    outcome_t outcome;
    outcome.known = 1;
    outcome.error = regs.error(write, addr, wdata);
    outcome.dropped = 0;
    outcome.rdata = write || outcome.error ? '0 : regs.read(addr);
    return outcome;
  endfunction

  function automatic void check_status(logic [5:0] status, bit busy_known, string where);
    if (busy_known) check(status[StatusBusy] === 1'b0, {where, ": BUSY set"});
    check(status[StatusIgnored] === ignored_expected,
          $sformatf("%s: IGNORED %b, expected %b", where, status[StatusIgnored], ignored_expected));
    check(status[5:4] === 2'(launches), $sformatf("%s: DONE_COUNT %0d, expected %0d", where, status[5:4], launches % 4));
    if (last.known) begin
      check(status[StatusError] === last.error,
            $sformatf("%s: ERROR %b, expected %b", where, status[StatusError], last.error));
      check(status[StatusDropped] === last.dropped,
            $sformatf("%s: DROPPED %b, expected %b", where, status[StatusDropped], last.dropped));
    end
  endfunction

  task automatic ensure_instruction(logic [3:0] code);
    if (tap.instruction != code) load_ir(code);
  endtask

  task automatic read_status(output logic [5:0] status);
    logic [63:0] captured;
    ensure_instruction(InstrRegStatus);
    scan_dr('0, StatusLength, captured);
    status = captured[5:0];
  endtask

  // polls REG_STATUS until BUSY is low
  task automatic poll_idle(output logic [5:0] status);
    int unsigned polls;
    polls = 0;
    forever begin
      read_status(status);
      if (status[StatusBusy] === 1'b0) break;
      polls++;
      if (rst_ni !== 1'b1) polls = 0;
      if (polls > PollLimit) abort_test($sformatf("BUSY still set after %0d status scans", polls));
    end
  endtask

  // Waits until the last launch is final, by idle clocks where TCK is slow
  // enough for the bound to hold and by polling otherwise.
  task automatic settle_body(bit poll);
    logic [5:0] status;
    if (poll || tck_period < 4 * ClkPeriod) begin
      poll_idle(status);
      check_status(status, 1, "status poll");
    end else begin
      go_to(RunTestIdle);
      while (edges_since_launch < IdleEdges - 2) clock(1'b0);
    end
  endtask

  // checks the capture of a register access scan against the last prediction
  function automatic void check_capture(logic [45:0] captured, bit busy_known);
    check(captured[45:38] === '0, $sformatf("reserved bits of the capture 0x%02h", captured[45:38]));
    check_status(captured[37:32], busy_known, "register access capture");
    if (last.known) begin
      check(captured[31:0] === last.rdata,
            $sformatf("read data 0x%08h, expected 0x%08h", captured[31:0], last.rdata));
    end
  endfunction

  // bookkeeping of a launch that the tap takes
  function automatic void launched(bit write, logic [12:0] addr, logic [31:0] wdata);
    last = predict(write, addr, wdata);
    if (write) regs.write(addr, wdata);
    launches++;
    ignored_expected = 0;
  endfunction

  // Shifts a request and parks in Pause-DR. The scan captures the outcome
  // of the previous access.
  task automatic prepare(bit write, logic [12:0] addr, logic [31:0] wdata, output logic [45:0] captured,
                         input bit poll = 0);
    logic [63:0] raw;
    settle(poll);
    ensure_instruction(InstrRegAccess);
    scan_dr({18'h0, write, addr, wdata}, AccessLength, raw, 1);
    captured = raw[45:0];
    check_capture(captured, 1);
  endtask

  task automatic fire(bit write, logic [12:0] addr, logic [31:0] wdata);
    launch_from_pause();
    launched(write, addr, wdata);
  endtask

  task automatic launch(bit write, logic [12:0] addr, logic [31:0] wdata, output logic [45:0] captured,
                        input bit poll = 0);
    prepare(write, addr, wdata, captured, poll);
    fire(write, addr, wdata);
  endtask

  task automatic tap_write(logic [12:0] addr, logic [31:0] data, input bit poll = 0);
    logic [45:0] captured;
    launch(1'b1, addr, data, captured, poll);
    settle(poll);
  endtask

  task automatic tap_read(logic [12:0] addr, output logic [31:0] rdata, input bit poll = 0);
    logic [45:0] captured;
    launch(1'b0, addr, '0, captured, poll);
    launch(1'b0, AddrId, '0, captured, poll);
    rdata = captured[31:0];
  endtask

  // the outcome of the last launch is known only to the caller
  function automatic void forget_last();
    last.known = 0;
  endfunction

  task automatic trst_pulse(realtime length);
    trst_ni = 1'b0;
    tap.reset();
    #(length);
    trst_ni = 1'b1;
    launches = 0;
    ignored_expected = 0;
    last = '{known: 1, rdata: '0, error: 0, dropped: 0};
    clock(1'b1);
    clock(1'b1);
  endtask

  task automatic bus_reset_pulse(int unsigned cycles);
    @(posedge clk_i);
    #(ClkPeriod * ($urandom_range(80, 20) / 100.0));
    rst_ni = 1'b0;
    repeat (cycles) @(posedge clk_i);
    #(ClkPeriod * ($urandom_range(80, 20) / 100.0));
    rst_ni = 1'b1;
    regs.reset();
  endtask

  task automatic power_up();
    // Every reset is unknown at time 0 and low from 1 ps on, as it is low from
    // power-up in silicon. The fall from X is an edge, so every flop with an
    // asynchronous reset takes its reset value at once, also behind the TAP's
    // reset synchronizer and with TCK stopped.
    $assertoff(0, u_harness.u_dut);
    #1ps;
    rst_ni = 1'b0;
    presetn_i = 1'b0;
    tile_ctl_rst_ni = 1'b0;
    trst_ni = 1'b0;
    bench_rst_n = 1'b0;
    #1;
    bench_rst_n = 1'b1;
    // The TAP assertions sample on TCK, so TCK is clocked within the first 8
    // clk_i edges to give them a history from reset. +tck_idle_at_power_up
    // leaves TCK stopped instead. TDO is not compared with the model in these
    // cycles, like the assertions are off, but it must read 0 after them.
    // With TCK stopped only a four-state start gets there, because a reset
    // net drawn low in a two-state start makes no edge.
    tdo_check = 0;
    fork
      repeat (8) @(posedge clk_i);
      if (!$test$plusargs("tck_idle_at_power_up")) begin
        set_tck_period(4.0);
        repeat (4) clock(1'b1);
        set_tck_period(40.0);
      end
    join
    check(tdo === 1'b0, $sformatf("tdo_o %b under trst_ni after 8 clk_i cycles", tdo));
    $asserton(0, u_harness.u_dut);
    tdo_check = 1;
    repeat (4) @(posedge pclk_i);
    #($urandom_range(999) * 1ps);
    rst_ni = 1'b1;
    presetn_i = 1'b1;
    tile_ctl_rst_ni = 1'b1;
    tap.reset();
    trst_ni = 1'b1;
    regs.reset();
    launches = 0;
    ignored_expected = 0;
    last = '{known: 1, rdata: '0, error: 0, dropped: 0};
    clock(1'b1);
    clock(1'b1);
    tdo_watch = 1;
    repeat (12) @(posedge clk_i);
  endtask

  // The busiest tasks each run in a process of their own behind a request
  // server. Every task call is inlined in Verilator, and without this the
  // generated code is too large to compile.
  task automatic claim(request_server server);
    if (!server.claim()) abort_test($sformatf("bench: %s called again while a call is running", server.name));
  endtask

  request_server tick_server = new("tick");
  bit tick_tms;
  bit tick_tdi;
  logic tick_tdo;

  initial forever begin
    tick_server.next();
    tick_body(tick_tms, tick_tdi, tick_tdo);
    tick_server.done();
  end

  task automatic tick(bit tms_value, bit tdi_value, output logic tdo_sample);
    claim(tick_server);
    tick_tms = tms_value;
    tick_tdi = tdi_value;
    tick_server.run();
    tdo_sample = tick_tdo;
    tick_server.leave();
  endtask

  request_server ir_server = new("scan_ir");
  logic [3:0] ir_code;
  logic [3:0] ir_captured;

  initial forever begin
    ir_server.next();
    scan_ir_body(ir_code, ir_captured);
    ir_server.done();
  end

  task automatic scan_ir(logic [3:0] code, output logic [3:0] captured);
    claim(ir_server);
    ir_code = code;
    ir_server.run();
    captured = ir_captured;
    ir_server.leave();
  endtask

  request_server dr_server = new("scan_dr");
  logic [63:0] dr_data;
  int unsigned dr_length_bits;
  bit dr_park;
  logic [63:0] dr_captured;

  initial forever begin
    dr_server.next();
    scan_dr_body(dr_data, dr_length_bits, dr_park, dr_captured);
    dr_server.done();
  end

  task automatic scan_dr(logic [63:0] data, int unsigned length, output logic [63:0] captured, input bit park = 0);
    claim(dr_server);
    dr_data = data;
    dr_length_bits = length;
    dr_park = park;
    dr_server.run();
    captured = dr_captured;
    dr_server.leave();
  endtask

  request_server apb_server = new("apb_access");
  bit apb_write_bit;
  logic [12:0] apb_addr;
  logic [31:0] apb_wdata;
  logic [31:0] apb_rdata;
  logic apb_error;

  initial forever begin
    apb_server.next();
    apb_access_body(apb_write_bit, apb_addr, apb_wdata, apb_rdata, apb_error);
    apb_server.done();
  end

  task automatic apb_access_now(input bit write, input logic [12:0] addr, input logic [31:0] wdata,
                                output logic [31:0] rdata, output logic error);
    claim(apb_server);
    apb_write_bit = write;
    apb_addr = addr;
    apb_wdata = wdata;
    apb_server.run();
    rdata = apb_rdata;
    error = apb_error;
    apb_server.leave();
  endtask

  request_server settle_server = new("settle");
  bit settle_poll;

  initial forever begin
    settle_server.next();
    settle_body(settle_poll);
    settle_server.done();
  end

  task automatic settle(bit poll = 0);
    claim(settle_server);
    settle_poll = poll;
    settle_server.run();
    settle_server.leave();
  endtask

  `include "tap_tests.svh"

  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "fsm";
    if (!$value$plusargs("max_cycles=%d", max_cycles)) max_cycles = 4_000_000;
    checks = 0;
    failures = 0;
    clk_cycles = 0;
    tdo_watch = 0;
    edges_since_launch = IdleEdges;
    tck_i = 1'b0;
    tms = 1'b1;
    tdi = 1'b0;
    tck_period = 40.0;
    tap = new();
    regs = new(NumCores);
    power_up();
    case (test_name)
      "fsm": test_fsm();
      "idcode_bypass": test_idcode_bypass();
      "registers": test_registers();
      "meet": test_meet();
      "tie_order": test_tie_order();
      "trst_access": test_trst_access();
      "bus_reset_access": test_bus_reset_access();
      default: abort_test($sformatf("unknown test %s", test_name));
    endcase
    finish_test();
  end

endmodule

module tb_apb;

  timeunit 1ns;
  timeprecision 1ps;

  import apb_tb_pkg::*;
  import reg_model_pkg::*;

  localparam int unsigned NumCores = 2;
  localparam realtime ClkPeriod = 2.5;

  // an access may wait this many pclk cycles, plus every cycle spent in bus reset
  localparam int unsigned AccessLimit = 64;

  // cycles of quiet after which the crossing must be idle again
  localparam int unsigned SettleCycles = 12;

  typedef apb_master_pkg::apb_result_t result_t;

  // clocks and resets
  logic clk_i;
  logic pclk_i;
  logic rst_ni;
  logic presetn_i;
  logic tile_ctl_rst_ni;
  logic trst_ni;
  logic bench_rst_n;
  realtime pclk_period;

  // stream
  logic [31:0] in_data;
  logic in_valid;
  logic in_ready;
  logic [31:0] out_data;
  logic out_valid;

  // apb
  logic [31:0] prdata;
  logic pready;
  logic pslverr;
  logic irq;
  logic tdo;

  // bookkeeping
  string test_name;
  int unsigned checks;
  int unsigned failures;
  string first_failure;
  string scenario;
  reg_model model;
  longint unsigned timeout_ns;
  int unsigned bus_reset_low_edges;
  int unsigned bus_reset_high_edges;
  int unsigned bus_reset_last_low;
  longint unsigned stream_transfers;
  longint unsigned bus_reset_edges;
  realtime bus_reset_rise;

  tb_harness #(
    .NumCores    (NumCores),
    .ClkPeriod   (ClkPeriod),
    .ApbWaitLimit(AccessLimit)
  ) u_harness (
    .clk_o          (clk_i),
    .pclk_o         (pclk_i),
    .pclk_period_o  (pclk_period),
    .rst_ni         (rst_ni),
    .presetn_i      (presetn_i),
    .tile_ctl_rst_ni(tile_ctl_rst_ni),
    .trst_ni        (trst_ni),
    .bench_rst_ni   (bench_rst_n),
    .in_data_i      (in_data),
    .in_valid_i     (in_valid),
    .in_ready_o     (in_ready),
    .out_data_o     (out_data),
    .out_valid_o    (out_valid),
    .prdata_o       (prdata),
    .pready_o       (pready),
    .pslverr_o      (pslverr),
    .tck_i          (1'b0),
    .tms_i          (1'b0),
    .tdi_i          (1'b0),
    .tdo_o          (tdo),
    .irq_o          (irq)
  );

  always @(posedge rst_ni) bus_reset_rise = $realtime;

  // cycles in which the bus side refused an APB request that it found up after its reset
  int unsigned stale_refusals = 0;

  always @(posedge clk_i) begin
    if (u_harness.u_dut.u_apb_if.u_responder.refuse_stale === 1'b1) stale_refusals++;
  end

  // The request fields reach the bus side without a synchronizer, so they must
  // hold while the bus side issues them to the register file.
  always @(u_harness.u_dut.u_apb_if.hold_req_q) begin
    if (u_harness.u_dut.u_apb_if.u_responder.req_valid_o === 1'b1) begin
      note_failure("request fields changed while the bus side issued them");
    end
  end

  // error window of the interface section
  // The bus domain enters reset at the second clk_i edge after rst_ni falls
  // and leaves it at the second edge after rst_ni rises. Events closer than
  // Near to an edge may be taken at the next one.
  localparam realtime Near = 0.02;

  typedef enum int {
    WindowServe,
    WindowError,
    WindowEither
  } window_e;

  realtime rst_fall_at = -1.0;
  realtime rst_rise_at = -1.0;
  realtime bus_entry_at = -1.0;
  realtime bus_exit_at = -1.0;
  realtime preset_rise_at = -1.0;
  int unsigned edges_after_fall = 2;
  int unsigned edges_after_rise = 2;
  realtime clk_edges[$];
  realtime pclk_edges[$];

  always @(negedge rst_ni) begin
    rst_fall_at = $realtime;
    edges_after_fall = 0;
  end

  always @(posedge rst_ni) begin
    rst_rise_at = $realtime;
    edges_after_rise = 0;
  end

  always @(posedge presetn_i) preset_rise_at = $realtime;

  always @(posedge clk_i) begin
    clk_edges.push_back($realtime);
    if (clk_edges.size() > 4096) void'(clk_edges.pop_front());
    if (edges_after_fall < 2 && $realtime > rst_fall_at) begin
      edges_after_fall++;
      if (edges_after_fall == 2) bus_entry_at = $realtime;
    end
    if (edges_after_rise < 2 && $realtime > rst_rise_at) begin
      edges_after_rise++;
      if (edges_after_rise == 2) bus_exit_at = $realtime;
    end
  end

  always @(posedge pclk_i) begin
    pclk_edges.push_back($realtime);
    if (pclk_edges.size() > 4096) void'(pclk_edges.pop_front());
  end

  function automatic bit near_edge(realtime at, ref realtime edges[$]);
    foreach (edges[i]) if (edges[i] - at < Near && at - edges[i] < Near) return 1;
    return 0;
  endfunction

  // rising edges of pclk_i in (from, to]
  function automatic int unsigned pclk_edges_in(realtime from, realtime to);
    int unsigned count;
    count = 0;
    foreach (pclk_edges[i]) if (pclk_edges[i] > from && pclk_edges[i] <= to + Near / 2) count++;
    return count;
  endfunction

  // the nth rising edge of pclk_i after a time, or 0 if it has not come yet
  function automatic realtime pclk_edge_after(realtime at, int unsigned nth);
    int unsigned count;
    count = 0;
    foreach (pclk_edges[i]) begin
      if (pclk_edges[i] > at) count++;
      if (count == nth) return pclk_edges[i];
    end
    return 0;
  endfunction

  // Outcome that the window allows for a transfer decided at a pclk_i edge,
  // when no transfer was waiting as the bus reset began. The error window
  // ends with the third edge after the bus domain leaves reset, and an error
  // at once needs the third edge after it entered reset.
  function automatic window_e window_at(realtime decided, int unsigned shift_exit, int unsigned shift_entry);
    int unsigned after_exit;
    int unsigned after_entry;
    if (bus_entry_at < 0) return WindowServe;
    after_entry = pclk_edges_in(bus_entry_at, decided);
    if (bus_exit_at > bus_entry_at) begin
      after_exit = pclk_edges_in(bus_exit_at, decided);
      if (after_exit > 3 + shift_exit) return WindowServe;
    end
    return after_entry >= 3 + shift_entry ? WindowError : WindowEither;
  endfunction

  // the same, with every edge that an event near it may move
  function automatic window_e window_for(realtime decided);
    bit near_exit;
    bit near_entry;
    window_e verdict;
    near_exit = bus_exit_at >= 0 &&
                (near_edge(rst_rise_at, clk_edges) || pclk_edge_after(bus_exit_at, 1) - bus_exit_at < Near);
    near_entry = bus_entry_at >= 0 &&
                 (near_edge(rst_fall_at, clk_edges) || pclk_edge_after(bus_entry_at, 1) - bus_entry_at < Near);
    verdict = window_at(decided, 0, 0);
    if (window_at(decided, near_exit, near_entry) != verdict) return WindowEither;
    return verdict;
  endfunction

  // bus reset edges, for the ingress ready check
  always @(posedge clk_i) begin
    if (!rst_ni) begin
      bus_reset_edges++;
      bus_reset_low_edges++;
      bus_reset_high_edges = 0;
    end else begin
      if (bus_reset_low_edges != 0) bus_reset_last_low = bus_reset_low_edges;
      bus_reset_low_edges = 0;
      bus_reset_high_edges++;
    end
    if (in_valid && in_ready) stream_transfers++;
  end

  // checks
  function automatic void note_failure(string what);
    if (scenario != "") what = {what, " (", scenario, ")"};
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

  // A single pready pulse per access, and the apb port is idle in its own reset.
  assert property (@(posedge pclk_i) disable iff (!presetn_i) pready |=> !pready)
  else note_failure("pready high for more than one pclk cycle");

  assert property (@(posedge pclk_i) !presetn_i |-> !pready)
  else note_failure("pready high while presetn_i is low");

  assert property (@(posedge pclk_i) disable iff (!presetn_i)
                   (u_harness.u_apb.psel && u_harness.u_apb.penable && pready &&
                    (pslverr || u_harness.u_apb.write)) |-> prdata == '0)
  else note_failure("prdata not zero on a write or an error");

  // The ingress is in reset from the third clk_i edge after rst_ni falls until
  // two edges after it rises. One edge of margin is left on entry.
  assert property (@(posedge clk_i)
                   ((!rst_ni && bus_reset_low_edges >= 4) ||
                    (rst_ni && bus_reset_high_edges == 0 && bus_reset_low_edges >= 4) ||
                    (rst_ni && bus_reset_high_edges == 1 && bus_reset_last_low >= 4)) |-> !in_ready)
  else note_failure("in_ready_o high while the bus domain is in reset");

  // apb master
  task automatic apb_access_now(input bit write, input logic [12:0] addr,
                                input logic [31:0] wdata, output result_t result);
    u_harness.u_apb.access_now(write, addr, wdata, result);
    if (result.hung) begin
      abort_test($sformatf({"access to 0x%03h hung: no pready after %0d pclk cycles, ",
                            "%0.1f ns after rst_ni rose"},
                           addr, result.waits, $realtime - bus_reset_rise));
    end
  endtask

  task automatic apb_access(input bit write, input logic [12:0] addr, input logic [31:0] wdata,
                            output result_t result);
    @(posedge pclk_i);
    apb_access_now(write, addr, wdata, result);
  endtask

  // access that must be answered as the model says
  task automatic expect_access(input bit write, input logic [12:0] addr, input logic [31:0] wdata,
                               output logic [31:0] rdata);
    result_t result;
    logic error;
    apb_access(write, addr, wdata, result);
    check(!result.cut, $sformatf("access to 0x%03h cut without a reset", addr));
    error = model.error(write, addr, wdata);
    check(result.error === error,
          $sformatf("%s 0x%03h data 0x%08h: pslverr %b, expected %b", write ? "write" : "read", addr,
                    wdata, result.error, error));
    if (write) begin
      check(result.rdata === '0, $sformatf("write 0x%03h: prdata 0x%08h", addr, result.rdata));
      model.write(addr, wdata);
    end else begin
      check(result.rdata === model.read(addr),
            $sformatf("read 0x%03h: 0x%08h, expected 0x%08h", addr, result.rdata, model.read(addr)));
    end
    rdata = result.rdata;
  endtask

  task automatic write_reg(logic [12:0] addr, logic [31:0] data);
    logic [31:0] unused;
    expect_access(1'b1, addr, data, unused);
  endtask

  task automatic read_reg(logic [12:0] addr);
    logic [31:0] unused;
    expect_access(1'b0, addr, '0, unused);
  endtask

  task automatic check_all_registers();
    logic [12:0] list[$];
    model.mapped_addresses(list, 0);
    foreach (list[i]) read_reg(list[i]);
  endtask

  // Gives every register a value other than its reset value, where it can be written.
  task automatic scramble_registers();
    write_reg(AddrWidth, 32'($urandom_range(1)));
    write_reg(AddrIrqEn, 32'($urandom_range(255, 1)) & ~32'h80);
    for (int unsigned c = 0; c < NumCores; c++) begin
      logic [3:0] cycles;
      cycles = 4'($urandom_range(15));
      if (cycles == 4'd2) cycles = 4'd9;
      write_reg(core_settle_addr(c), {28'h0, cycles});
    end
  endtask

  // a value that differs from both the present and the reset value of a register
  function automatic logic [31:0] fresh_value(logic [12:0] addr);
    logic [31:0] mask;
    logic [31:0] value;
    mask = addr == AddrIrqEn ? 32'h7F : 32'hF;
    do begin
      value = $urandom & mask;
    end while (value == model.read(addr) || value == model.reset_value(addr));
    return value;
  endfunction

  task automatic settle();
    wait (rst_ni && presetn_i && tile_ctl_rst_ni);
    fork
      repeat (SettleCycles) @(posedge pclk_i);
      repeat (SettleCycles) @(posedge clk_i);
    join
  endtask

  task automatic power_up();
    rst_ni = 1'b0;
    presetn_i = 1'b0;
    tile_ctl_rst_ni = 1'b0;
    trst_ni = 1'b0;
    repeat (8) @(posedge clk_i);
    $asserton(0, u_harness.u_dut);
    repeat (4) @(posedge pclk_i);
    #($urandom_range(999) * 1ps);
    rst_ni = 1'b1;
    presetn_i = 1'b1;
    tile_ctl_rst_ni = 1'b1;
    trst_ni = 1'b1;
    model.reset();
    settle();
  endtask

  typedef enum int {
    BusReset,
    ApbReset,
    TileReset
  } reset_kind_e;

  task automatic drive_reset(reset_kind_e kind, logic value);
    case (kind)
      BusReset: rst_ni = value;
      ApbReset: presetn_i = value;
      default: tile_ctl_rst_ni = value;
    endcase
  endtask

  task automatic pulse_reset(reset_kind_e kind, realtime delay, realtime length);
    #(delay);
    drive_reset(kind, 1'b0);
    #(length);
    drive_reset(kind, 1'b1);
  endtask

  // stream source at the width in WIDTH, called at a clk_i edge
  task automatic stream_send(logic [31:0] words[$]);
    int unsigned lane_bits;
    lane_bits = model.lanes == 2'd0 ? 8 : model.lanes == 2'd1 ? 16 : 32;
    foreach (words[i]) begin
      for (int unsigned part = 0; part < 32 / lane_bits; part++) begin
        int unsigned waits;
        in_data <= (words[i] >> (part * lane_bits)) & ~(32'hFFFF_FFFF << (lane_bits - 1) << 1);
        in_valid <= 1'b1;
        waits = 0;
        forever begin
          @(posedge clk_i);
          if (in_ready) break;
          if (rst_ni) waits++;
          if (waits > 256) abort_test("ingress stalled for 256 cycles");
        end
      end
    end
    in_valid <= 1'b0;
    in_data <= '0;
  endtask

  task automatic stream_packet(logic [31:0] words[$], int unsigned gap = 48);
    @(posedge clk_i);
    stream_send(words);
    repeat (gap) @(posedge clk_i);
  endtask

  task automatic send_bad_header();
    logic [31:0] header;
    header = data_header(4'd6, 1, 0) ^ 32'h1;
    stream_packet({SyncWord, header});
    model.err[ErrHeader] = 1'b1;
  endtask

  task automatic send_stale_data();
    stream_packet({SyncWord, data_header(4'd7, 1, 0)});
    model.stale_event();
  endtask

  // measured once, to place resets over the whole access
  task automatic access_latency(output realtime latency);
    result_t result;
    apb_access(1'b0, AddrId, '0, result);
    check(!result.error && result.rdata == model.read(AddrId), "reference read of ID");
    latency = result.finish - result.start;
    $display("access latency %0.3f ns (%0d wait cycles)", latency, result.waits);
  endtask

  `include "apb_tests.svh"

  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "registers";
    if (!$value$plusargs("timeout_ns=%d", timeout_ns)) timeout_ns = 4_000_000;
    checks = 0;
    scenario = "";
    failures = 0;
    bus_reset_low_edges = 0;
    bus_reset_high_edges = 0;
    bus_reset_last_low = 0;
    stream_transfers = 0;
    bus_reset_edges = 0;
    bus_reset_rise = 0;
    in_data = '0;
    in_valid = 1'b0;
    model = new(NumCores);
    // Assertions of the design are held off until its reset synchronizers have
    // taken the power-up reset, because its state is unknown before that.
    $assertoff(0, u_harness.u_dut);
    bench_rst_n = 1'b0;
    rst_ni = 1'b0;
    presetn_i = 1'b0;
    tile_ctl_rst_ni = 1'b0;
    trst_ni = 1'b0;
    #1;
    bench_rst_n = 1'b1;
    power_up();
    case (test_name)
      "registers": test_registers();
      "bus_reset_access": test_bus_reset_access();
      "bus_reset_glitch": test_bus_reset_glitch();
      "apb_reset_access": test_apb_reset_access();
      "first_cycle": test_first_cycle();
      "long_bus_reset": test_long_bus_reset();
      "answered_read_bus_reset": test_answered_read_bus_reset();
      "short_apb_reset": test_short_apb_reset();
      default: abort_test($sformatf("unknown test %s", test_name));
    endcase
    finish_test();
  end

  initial begin
    #(timeout_ns * 1ns);
    abort_test($sformatf("watchdog: not finished after %0d ns", timeout_ns));
  end

endmodule

module tb_tile_ctl;

  timeunit 1ns;
  timeprecision 1ps;

  import cpn_pkg::*;

  localparam real HalfPeriod = 1.25;
  localparam int unsigned ResetCycles = 5;
  localparam longint unsigned FillCycles = 8;
  localparam longint unsigned HeldCycles = 8;
  localparam longint unsigned RestoreCycles = 400;
  localparam longint unsigned SyncDelay = 2;
  localparam longint unsigned AnswerDelay = 2;
  localparam longint unsigned LimitSlack = 20;

  typedef enum int {
    AckLow,
    AckHoldOcc,
    AckDrainIso,
    AckResetOcc,
    AckFollow
  } ack_mode_e;

  typedef struct {
    int unsigned settle;
    int unsigned reset;
    int unsigned iso;
    int unsigned drain;
    int unsigned occ;
  } setting_t;

  logic clk;
  logic rst_n;
  logic rst_sync_n;

  logic test_req;
  logic grant;
  logic refuse;
  logic scan_allow;
  logic capture_done;
  logic capture_err;

  logic [SettleW-1:0] settle;
  logic [TimeoutW-1:0] drain_timeout;
  logic [TimeoutW-1:0] iso_timeout;
  logic [TimeoutW-1:0] reset_timeout;
  logic [TimeoutW-1:0] occ_timeout;

  logic drain_req;
  logic drain_ack;
  logic iso_req;
  logic iso_ack;
  logic tile_rst_req;
  logic tile_rst_ack;
  logic occ_req;
  logic occ_ack;

  core_err_t err;
  tile_evt_t evt;
  tile_phase_e phase;

  string test_name;
  longint unsigned max_cycles;
  longint unsigned cycle;
  bit finished;
  int unsigned cases;

  ack_mode_e ack_mode;
  longint unsigned ack_period;
  longint unsigned ack_tick;

  initial clk = 1'b0;
  always #(HalfPeriod) clk = ~clk;

  always @(posedge clk) cycle++;

  cpn_tile_ctl u_tile_ctl (
    .clk_i          (clk),
    .rst_ni         (rst_n),
    .rst_sync_ni    (rst_sync_n),
    .test_req_i     (test_req),
    .capture_req_i  (1'b0),
    .scan_active_i  (1'b0),
    .grant_o        (grant),
    .refuse_o       (refuse),
    .scan_allow_o   (scan_allow),
    .capture_done_o (capture_done),
    .capture_err_o  (capture_err),
    .settle_i       (settle),
    .drain_timeout_i(drain_timeout),
    .iso_timeout_i  (iso_timeout),
    .reset_timeout_i(reset_timeout),
    .occ_timeout_i  (occ_timeout),
    .drain_req_o    (drain_req),
    .drain_ack_i    (drain_ack),
    .iso_req_o      (iso_req),
    .iso_ack_i      (iso_ack),
    .tile_rst_req_o (tile_rst_req),
    .tile_rst_ack_i (tile_rst_ack),
    .occ_req_o      (occ_req),
    .occ_ack_i      (occ_ack),
    .err_o          (err),
    .evt_o          (evt),
    .phase_o        (phase)
  );

  task automatic fail(string reason);
    $display("TEST %s FAIL %s", test_name, reason);
    $error("test failed");
    $finish;
  endtask

  function automatic longint unsigned request_limit(setting_t s);
    return longint'(s.settle) + 3 * longint'(s.reset) + longint'(s.iso) + longint'(s.drain) + LimitSlack;
  endfunction

  function automatic string describe(setting_t s);
    return $sformatf("S=%0d R=%0d I=%0d D=%0d OCC=%0d", s.settle, s.reset, s.iso, s.drain, s.occ);
  endfunction

  function automatic void apply(setting_t s);
    settle = SettleW'(s.settle);
    reset_timeout = TimeoutW'(s.reset);
    iso_timeout = TimeoutW'(s.iso);
    drain_timeout = TimeoutW'(s.drain);
    occ_timeout = TimeoutW'(s.occ);
  endfunction

  // two acknowledges high for period - 1 cycles each, low in different cycles
  function automatic void drive_acks();
    logic first;
    logic second;
    first = (ack_tick % ack_period) != ack_period - 1;
    second = ((ack_tick + (ack_period + 1) / 2) % ack_period) != ack_period - 1;
    ack_tick++;
    drain_ack = 1'b0;
    iso_ack = 1'b0;
    tile_rst_ack = 1'b0;
    occ_ack = 1'b0;
    case (ack_mode)
      AckHoldOcc: occ_ack = 1'b1;
      AckDrainIso: begin
        drain_ack = first;
        iso_ack = second;
      end
      AckResetOcc: begin
        tile_rst_ack = first;
        occ_ack = second;
      end
      AckFollow: begin
        drain_ack = drain_req;
        iso_ack = iso_req;
        tile_rst_ack = tile_rst_req;
        occ_ack = occ_req;
      end
      default: ;
    endcase
  endfunction

  function automatic void set_acks(ack_mode_e mode, longint unsigned high);
    ack_mode = mode;
    ack_period = high + 1;
    ack_tick = 0;
  endfunction

  // the stimulus makes no handshake wait time out, so none of these may come
  task automatic check_quiet();
    if (err.occ_timeout || err.restore_timeout || evt.stray_ack || evt.capture_refused) begin
      fail($sformatf("unexpected event in cycle %0d: err %03b evt %02b", cycle, err, evt));
    end
    if (capture_done || capture_err) fail($sformatf("capture answer without a capture request in cycle %0d", cycle));
  endtask

  // outputs are read and inputs driven at the falling edge, inside the cycle
  task automatic next_cycle();
    @(negedge clk);
    check_quiet();
    drive_acks();
  endtask

  task automatic expect_idle(string where);
    if (phase != TilePhaseIdle || grant || refuse || drain_req || iso_req || tile_rst_req || occ_req) begin
      fail($sformatf("%s: controller not idle in cycle %0d (phase %0d grant %b refuse %b requests %b%b%b%b)", where,
                     cycle, phase, grant, refuse, drain_req, iso_req, tile_rst_req, occ_req));
    end
  endtask

  task automatic reset_controller();
    rst_n = 1'b0;
    rst_sync_n = 1'b0;
    repeat (ResetCycles) next_cycle();
    rst_n = 1'b1;
    rst_sync_n = 1'b1;
  endtask

  task automatic settle_idle(longint unsigned cycles);
    repeat (cycles) next_cycle();
    expect_idle("before the request");
  endtask

  // watch a waiting request from its first wait cycle to the refusal and a few cycles beyond
  task automatic watch_refusal(longint unsigned start, longint unsigned limit, tile_phase_e first_phase, string label);
    longint unsigned offset;
    while (cycle < start + limit + AnswerDelay + HeldCycles) begin
      next_cycle();
      offset = cycle - start;
      if (err.refused && offset != limit + 1) begin
        fail($sformatf("%s: refused event in cycle %0d of the wait, L = %0d, expected in cycle L + 1", label, offset,
                       limit));
      end
      if (!err.refused && offset == limit + 1) begin
        fail($sformatf("%s: no refused event in cycle L + 1 = %0d of the wait", label, offset));
      end
      if (refuse && offset < limit + 2) begin
        fail($sformatf("%s: refuse_o high in cycle %0d of the wait, L = %0d, expected from cycle L + 2", label, offset,
                       limit));
      end
      if (!refuse && offset >= limit + 2) begin
        fail($sformatf("%s: refuse_o low in cycle %0d of the wait, L = %0d, expected high from cycle L + 2", label,
                       offset, limit));
      end
      if (grant || scan_allow || drain_req || iso_req || tile_rst_req || occ_req) begin
        fail($sformatf("%s: grant, scan allow or a tile request high in cycle %0d of the wait", label, offset));
      end
      if (phase != TilePhaseIdle && phase != first_phase) begin
        fail($sformatf("%s: phase %0d in cycle %0d of the wait", label, phase, offset));
      end
    end
  endtask

  task automatic drop_request(string label);
    longint unsigned fall;
    test_req = 1'b0;
    set_acks(AckLow, 1);
    fall = cycle;
    repeat (int'(HeldCycles)) begin
      next_cycle();
      if (err.refused) fail($sformatf("%s: second refused event in cycle %0d", label, cycle));
      if (refuse && cycle >= fall + AnswerDelay) begin
        fail($sformatf("%s: refuse_o still high %0d cycles after the request fell", label, cycle - fall));
      end
    end
  endtask

  // a request in Idle behind acknowledges that keep every handshake busy without a timeout
  task automatic idle_case(setting_t first, setting_t later, int change_at, ack_mode_e mode, int unsigned high);
    longint unsigned start;
    longint unsigned limit;
    string label;

    apply(first);
    set_acks(mode, high);
    settle_idle(FillCycles);

    // later applies from the cycle before the wait (change_at -1), from its first cycle (0) or never (1)
    next_cycle();
    if (change_at < 0) apply(later);
    next_cycle();
    start = cycle;
    test_req = 1'b1;
    if (change_at == 0) apply(later);
    limit = request_limit(change_at < 0 ? later : first);
    label = $sformatf("%s, %s", describe(first), mode.name());
    if (change_at <= 0) label = $sformatf("%s, then %s from wait cycle %0d", label, describe(later), change_at);

    watch_refusal(start, limit, TilePhaseIdle, label);
    drop_request(label);
    cases++;
    $display("limit: %s: L = %0d, refused event in wait cycle L + 1, refuse_o from L + 2, none earlier", label, limit);
  endtask

  // every synchronized acknowledge falls first in wait cycle L + margin
  task automatic drain_case(setting_t s, int margin);
    longint unsigned start;
    longint unsigned limit;
    longint unsigned clear;
    longint unsigned offset;
    bit refused;
    bit granted;
    string label;

    apply(s);
    set_acks(AckHoldOcc, 1);
    settle_idle(FillCycles);
    limit = request_limit(s);
    clear = longint'(limit) + longint'(margin);
    refused = margin > 0;
    label = $sformatf("%s, acknowledges low from wait cycle L %s %0d", describe(s), margin < 0 ? "-" : "+",
                      margin < 0 ? -margin : margin);

    next_cycle();
    start = cycle;
    test_req = 1'b1;

    while (cycle < start + clear - 1) begin
      if (cycle == start + clear - SyncDelay - 1) set_acks(AckFollow, 1);
      next_cycle();
      if (grant || drain_req || err.refused || refuse) begin
        fail($sformatf("%s: grant, drain request or refusal in cycle %0d of the wait", label, cycle - start));
      end
    end

    if (refused) begin
      watch_refusal(start, limit, TilePhaseIdle, label);
      drop_request(label);
      settle_idle(FillCycles);
    end else begin
      granted = 1'b0;
      while (!granted) begin
        next_cycle();
        offset = cycle - start;
        if (err.refused || refuse) fail($sformatf("%s: refused in cycle %0d of the wait", label, offset));
        if (offset > clear + RestoreCycles) fail($sformatf("%s: no grant by cycle %0d of the wait", label, offset));
        granted = grant;
      end
      test_req = 1'b0;
      offset = 0;
      while (phase != TilePhaseIdle || drain_req || iso_req || tile_rst_req || occ_req || offset < FillCycles) begin
        next_cycle();
        offset++;
        if (err.refused || refuse) fail($sformatf("%s: refusal after the grant", label));
        if (offset > RestoreCycles) fail($sformatf("%s: restore not finished after %0d cycles", label, offset));
      end
      set_acks(AckLow, 1);
      settle_idle(FillCycles);
    end
    cases++;
    $display("limit_drain: %s: L = %0d, %s", label, limit,
             refused ? "refused event in wait cycle L + 1, refuse_o from L + 2, no drain request" :
                       "no refusal, drain, grant and restore");
  endtask

  // a request already up when the reset ends, with acknowledges that hold the start-up check
  task automatic reset_case(setting_t in_reset, setting_t first, setting_t later, int unsigned high);
    longint unsigned released;
    longint unsigned limit;
    string label;

    apply(in_reset);
    test_req = 1'b1;
    set_acks(AckDrainIso, high);
    reset_controller();
    apply(first);
    released = cycle;
    next_cycle();
    apply(later);
    limit = request_limit(first);
    label = $sformatf("%s in reset, %s in the first cycle after it, then %s", describe(in_reset), describe(first),
                      describe(later));

    // the wait runs from the second cycle after the reset
    watch_refusal(released + 1, limit, TilePhaseRestore, label);
    drop_request(label);
    cases++;
    $display("limit_reset: %s: L = %0d, wait from the second cycle after the reset, %s", label, limit,
             "refused event in wait cycle L + 1, refuse_o from L + 2, none earlier");
  endtask

  function automatic setting_t setting(int unsigned s, int unsigned r, int unsigned i, int unsigned d,
                                       int unsigned o);
    setting_t value;
    value.settle = s;
    value.reset = r;
    value.iso = i;
    value.drain = d;
    value.occ = o;
    return value;
  endfunction

  task automatic run_limit();
    setting_t unused;
    unused = setting(0, 2, 2, 2, 2);

    // small timeouts down to the smallest
    idle_case(setting(1, 7, 2, 2, 3), unused, 1, AckResetOcc, 2);
    idle_case(setting(0, 2, 2, 2, 2), unused, 1, AckDrainIso, 1);
    idle_case(setting(2, 2, 3, 5, 700), unused, 1, AckHoldOcc, 1);

    // larger timeouts and the reset values
    idle_case(setting(15, 40, 9, 30, 5), unused, 1, AckDrainIso, 8);
    idle_case(setting(2, 1024, 1024, 4096, 256), unused, 1, AckResetOcc, 12);

    // the wait keeps the L of the cycle before it began
    idle_case(setting(3, 5, 6, 7, 1000), setting(15, 900, 900, 900, 1000), 0, AckHoldOcc, 1);
    idle_case(setting(7, 900, 900, 900, 900), setting(4, 3, 4, 2, 900), -1, AckDrainIso, 1);

    // largest timeouts the registers give
    idle_case(setting(15, 524280, 524280, 524280, 524280), unused, 1, AckResetOcc, 12);
  endtask

  task automatic run_limit_drain();
    for (int margin = -1; margin <= 1; margin++) begin
      drain_case(setting(2, 6, 5, 4, 400), margin);
      drain_case(setting(0, 4, 4, 4, 400), margin);
    end
  endtask

  task automatic run_limit_reset();
    reset_case(setting(9, 300, 300, 300, 300), setting(2, 6, 5, 7, 8), setting(15, 200, 200, 200, 200), 1);
    reset_case(setting(0, 5, 5, 5, 5), setting(5, 80, 30, 12, 9), setting(1, 5, 6, 7, 8), 1);
  endtask

  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "limit";
    if (!$value$plusargs("cycles=%d", max_cycles)) max_cycles = 4000000;
    cycle = 0;
    cases = 0;
    finished = 1'b0;
    test_req = 1'b0;
    set_acks(AckLow, 1);
    drive_acks();
    apply(setting(2, 2, 2, 2, 2));
    reset_controller();
    settle_idle(FillCycles);

    fork
      begin
        case (test_name)
          "limit": run_limit();
          "limit_drain": run_limit_drain();
          "limit_reset": run_limit_reset();
          default: fail("no such test");
        endcase
        finished = 1'b1;
      end
    join_none
    while (!finished && cycle < max_cycles) @(posedge clk);
    if (!finished) begin
      $display("TEST %s FAIL watchdog: not finished after %0d cycles", test_name, max_cycles);
      $error("watchdog");
      $finish;
    end
    $display("TEST %s PASS (%0d cases, %0d cycles)", test_name, cases, cycle);
    $finish;
  end

endmodule

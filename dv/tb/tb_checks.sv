module tb_checks
  import cpn_model_pkg::*;
#(
  parameter int unsigned NumCores = 2
) (
  input logic                               clk_i,
  input logic                               rst_ni,
  input logic                               tile_ctl_rst_ni,
  input logic                               in_valid_i,
  input logic                               in_ready_o,
  input logic [31:0]                        out_data_o,
  input logic                               out_valid_o,
  input logic                               out_ready_i,
  input logic [NumCores-1:0]                scan_en_o,
  input logic [NumCores-1:0]                shift_o,
  input logic [NumCores-1:0]                occ_req_o,
  input logic [NumCores-1:0]                occ_ack_i,
  input logic [NumCores-1:0]                drain_req_o,
  input logic [NumCores-1:0]                drain_ack_i,
  input logic [NumCores-1:0]                iso_req_o,
  input logic [NumCores-1:0]                iso_ack_i,
  input logic [NumCores-1:0]                tile_rst_req_o,
  input logic [NumCores-1:0]                tile_rst_ack_i,
  input logic [NumCores-1:0][3:0]           settle_i,
  input logic                               pclk_i,
  input logic                               presetn_i,
  input logic                               psel_i,
  input logic                               penable_i,
  input logic                               pready_o,
  input logic                               pslverr_o
);

  timeunit 1ns;
  timeprecision 1ps;

  // Checks start one edge after the third cycle of the first reset, where the
  // tile requests have fallen (the fourth edge), so power-up values are not
  // judged.
  bit armed = 1'b0;
  bit arming = 1'b0;
  int unsigned reset_cycles = 0;

  always @(posedge clk_i) begin
    if (!rst_ni) reset_cycles <= reset_cycles + 1;
    if (reset_cycles >= 3) arming <= 1'b1;
    armed <= arming;
  end

  // A reset input sampled low on three edges in a row has reached its domain by the third,
  // and the domain stays in reset until the second edge after the input rises. These flags
  // mark the cycles that are in reset for every allowed synchronizer delay.
  bit bus_in_reset = 1'b0;
  bit tile_ctl_in_reset = 1'b0;
  // A tile-control reset cuts the four-phase handshakes until its request ports
  // have fallen, a few edges after the input itself may have risen again.
  int unsigned tile_ctl_after = 0;
  bit tile_ctl_disturbed;

  always @(posedge clk_i) begin
    tile_ctl_after <= !tile_ctl_rst_ni ? 6 : (tile_ctl_after != 0 ? tile_ctl_after - 1 : 0);
  end

  assign tile_ctl_disturbed = !tile_ctl_rst_ni || tile_ctl_after != 0;
  // the tile requests fall one edge after scan enable in a tile-control reset
  bit tile_ctl_requests_down = 1'b0;
  int unsigned bus_low_edges = 0;
  int unsigned bus_high_edges = 0;
  int unsigned tile_ctl_low_edges = 0;
  int unsigned tile_ctl_high_edges = 0;

  always @(posedge clk_i) begin
    if (!rst_ni) begin
      bus_low_edges = bus_low_edges + 1;
      bus_high_edges = 0;
    end else begin
      bus_high_edges = bus_high_edges + 1;
      if (bus_high_edges > 1) bus_low_edges = 0;
    end
    bus_in_reset <= bus_low_edges >= 3;
    if (!tile_ctl_rst_ni) begin
      tile_ctl_low_edges = tile_ctl_low_edges + 1;
      tile_ctl_high_edges = 0;
    end else begin
      tile_ctl_high_edges = tile_ctl_high_edges + 1;
      if (tile_ctl_high_edges > 1) tile_ctl_low_edges = 0;
    end
    tile_ctl_in_reset <= tile_ctl_low_edges >= 3;
    tile_ctl_requests_down <= tile_ctl_low_edges >= 4;
  end

  // stream ports
  property p_ready_low_in_reset;
    @(posedge clk_i) disable iff (!armed) bus_in_reset |-> !in_ready_o;
  endproperty
  a_ready_low_in_reset : assert property (p_ready_low_in_reset)
  else check_fail("in_ready_o high while the bus domain is in reset");

  property p_out_valid_low_in_reset;
    @(posedge clk_i) disable iff (!armed) bus_in_reset |-> !out_valid_o;
  endproperty
  a_out_valid_low_in_reset : assert property (p_out_valid_low_in_reset)
  else check_fail("out_valid_o high while the bus domain is in reset");

  property p_out_hold;
    @(posedge clk_i) disable iff (!armed || !rst_ni)
    out_valid_o && !out_ready_i |=> out_valid_o && $stable(out_data_o);
  endproperty
  a_out_hold : assert property (p_out_hold)
  else check_fail("egress word changed or withdrawn before it was taken");

  // apb
  property p_apb_wait_state;
    @(posedge pclk_i) disable iff (!armed || !presetn_i)
    psel_i && penable_i && pready_o && !pslverr_o |-> $past(psel_i && penable_i);
  endproperty
  a_apb_wait_state : assert property (p_apb_wait_state)
  else check_fail("APB access completed without a wait state");

  property p_apb_ready_in_access;
    @(posedge pclk_i) disable iff (!armed || !presetn_i) pready_o |-> psel_i && penable_i;
  endproperty
  a_apb_ready_in_access : assert property (p_apb_ready_in_access)
  else check_fail("pready_o high outside an access phase");

  property p_apb_error_with_ready;
    @(posedge pclk_i) disable iff (!armed || !presetn_i) pslverr_o |-> pready_o;
  endproperty
  a_apb_error_with_ready : assert property (p_apb_error_with_ready)
  else check_fail("pslverr_o high without pready_o");

  for (genvar c = 0; c < NumCores; c++) begin : g_core
    int unsigned enable_cycles;
    int unsigned idle_cycles;

    always @(posedge clk_i) begin
      enable_cycles <= scan_en_o[c] ? enable_cycles + 1 : 0;
      idle_cycles <= scan_en_o[c] ? 0 : idle_cycles + 1;
    end

    initial begin
      enable_cycles = 0;
      idle_cycles = 0;
    end

    // resets of either domain drop scan enable and shift within three edges
    property p_scan_low_in_bus_reset;
      @(posedge clk_i) disable iff (!armed) bus_in_reset |-> !scan_en_o[c] && !shift_o[c];
    endproperty
    a_scan_low_in_bus_reset : assert property (p_scan_low_in_bus_reset)
    else check_fail($sformatf("core %0d scan enable or shift high three edges into a bus reset", c));

    property p_tile_ctl_reset_outputs;
      @(posedge clk_i) disable iff (!armed)
        (tile_ctl_in_reset |-> !scan_en_o[c] && !shift_o[c]) and
        (tile_ctl_requests_down |-> !occ_req_o[c] && !drain_req_o[c] && !iso_req_o[c] &&
         !tile_rst_req_o[c]);
    endproperty
    a_tile_ctl_reset_outputs : assert property (p_tile_ctl_reset_outputs)
    else check_fail($sformatf("core %0d request or scan enable high three edges into a tile-control reset", c));

    // Scan enable, shift and capture are gated by the permit and the isolation acknowledge.
    // While a test pulls the acknowledge low the gate acts through its synchronizer, so scan
    // enable and shift may stay up a few cycles, and a raised OCC request stays up.
    int unsigned iso_low_cycles;
    int unsigned since_drop;

    always @(posedge clk_i) begin
      iso_low_cycles <= iso_ack_i[c] ? 0 : iso_low_cycles + 1;
      since_drop <= cpn_tb_pkg::iso_ack_drop[c] ? 0 : (since_drop < 1000 ? since_drop + 1 : since_drop);
    end

    initial begin
      iso_low_cycles = 0;
      since_drop = 1000;
    end

    property p_scan_needs_isolation;
      @(posedge clk_i)
        disable iff (!armed || !tile_ctl_rst_ni || cpn_tb_pkg::iso_ack_drop[c] || since_drop < 8)
        scan_en_o[c] || shift_o[c] || occ_req_o[c] |->
        iso_req_o[c] && iso_ack_i[c] && drain_req_o[c];
    endproperty
    a_scan_needs_isolation : assert property (p_scan_needs_isolation)
    else check_fail($sformatf("core %0d scan activity without isolation", c));

    property p_scan_off_without_isolation;
      @(posedge clk_i) disable iff (!armed || !tile_ctl_rst_ni)
        (scan_en_o[c] || shift_o[c] |-> iso_req_o[c] && drain_req_o[c] && iso_low_cycles < 5) and
        ($rose(occ_req_o[c]) |-> iso_req_o[c] && drain_req_o[c] && iso_low_cycles < 3);
    endproperty
    a_scan_off_without_isolation : assert property (p_scan_off_without_isolation)
    else check_fail($sformatf("core %0d scan enable, shift or a new OCC request while the isolation acknowledge is low", c));

    property p_isolation_holds;
      @(posedge clk_i) disable iff (!armed || !tile_ctl_rst_ni)
        $fell(iso_req_o[c]) |-> !scan_en_o[c] && !$past(scan_en_o[c]);
    endproperty
    a_isolation_holds : assert property (p_isolation_holds)
    else check_fail($sformatf("core %0d isolation request dropped with scan enable high", c));

    property p_shift_after_settle;
      @(posedge clk_i) disable iff (!armed || !rst_ni)
      shift_o[c] |-> scan_en_o[c] && enable_cycles >= settle_i[c];
    endproperty
    a_shift_after_settle : assert property (p_shift_after_settle)
    else check_fail($sformatf("core %0d shift pulse before scan enable settled", c));

    property p_capture_after_settle;
      @(posedge clk_i) disable iff (!armed || !rst_ni)
      $rose(occ_req_o[c]) |-> !scan_en_o[c] && idle_cycles >= settle_i[c];
    endproperty
    a_capture_after_settle : assert property (p_capture_after_settle)
    else check_fail($sformatf("core %0d capture request before scan enable settled low", c));

    property p_no_scan_in_capture;
      @(posedge clk_i) disable iff (!armed)
        occ_req_o[c] && !occ_ack_i[c] |-> !scan_en_o[c] && !shift_o[c];
    endproperty
    a_no_scan_in_capture : assert property (p_no_scan_in_capture)
    else check_fail($sformatf("core %0d scan enable high during a capture", c));

    property p_reset_only_isolated;
      @(posedge clk_i) disable iff (!armed) tile_rst_req_o[c] |-> iso_ack_i[c];
    endproperty
    a_reset_only_isolated : assert property (p_reset_only_isolated)
    else check_fail($sformatf("core %0d tile reset requested while not isolated", c));

    property p_isolate_after_drain;
      @(posedge clk_i) disable iff (!armed) $rose(iso_req_o[c]) |-> drain_req_o[c] && drain_ack_i[c];
    endproperty
    a_isolate_after_drain : assert property (p_isolate_after_drain)
    else check_fail($sformatf("core %0d isolation requested before the drain completed", c));

    // four-phase pairs: no rise while the acknowledge is high, no fall before it arrived
    `define TB_FOUR_PHASE(name, req, ack) \
      property p_``name``_rise; \
        @(posedge clk_i) disable iff (!armed || tile_ctl_disturbed) $rose(req[c]) |-> !ack[c]; \
      endproperty \
      a_``name``_rise : assert property (p_``name``_rise) \
      else check_fail($sformatf("core %0d %s request raised with its acknowledge high", c, `"name`")); \
      property p_``name``_fall; \
        @(posedge clk_i) disable iff (!armed || tile_ctl_disturbed) $fell(req[c]) |-> $past(ack[c]); \
      endproperty \
      a_``name``_fall : assert property (p_``name``_fall) \
      else check_fail($sformatf("core %0d %s request dropped before its acknowledge", c, `"name`"));

    // The same rules against the design's own view of the acknowledge, two clk_i flops
    // behind the port: a request rises only after a cycle with it low and falls only after
    // a cycle with it high. An acknowledge that moves within a cycle of that view is not
    // judged.
    `define TB_FOUR_PHASE_SYNC(name, req, ack) \
      property p_``name``_rise_sync; \
        @(posedge clk_i) disable iff (!armed || tile_ctl_disturbed) \
          $rose(req[c]) |-> !($past(ack[c], 2) && $past(ack[c], 3) && $past(ack[c], 4)); \
      endproperty \
      a_``name``_rise_sync : assert property (p_``name``_rise_sync) \
      else check_fail($sformatf("core %0d %s request raised with its synchronized acknowledge high", c, `"name`")); \
      property p_``name``_fall_sync; \
        @(posedge clk_i) disable iff (!armed || tile_ctl_disturbed) \
          $fell(req[c]) |-> $past(ack[c], 2) || $past(ack[c], 3) || $past(ack[c], 4); \
      endproperty \
      a_``name``_fall_sync : assert property (p_``name``_fall_sync) \
      else check_fail($sformatf("core %0d %s request dropped before its synchronized acknowledge", c, `"name`"));

    `TB_FOUR_PHASE(occ, occ_req_o, occ_ack_i)
    `TB_FOUR_PHASE(drain, drain_req_o, drain_ack_i)
    `TB_FOUR_PHASE(iso, iso_req_o, iso_ack_i)
    `TB_FOUR_PHASE(tile_rst, tile_rst_req_o, tile_rst_ack_i)
    `TB_FOUR_PHASE_SYNC(occ, occ_req_o, occ_ack_i)
    `TB_FOUR_PHASE_SYNC(drain, drain_req_o, drain_ack_i)
    `TB_FOUR_PHASE_SYNC(iso, iso_req_o, iso_ack_i)
    `TB_FOUR_PHASE_SYNC(tile_rst, tile_rst_req_o, tile_rst_ack_i)
    `undef TB_FOUR_PHASE
    `undef TB_FOUR_PHASE_SYNC
  end

endmodule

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

  // checks start three cycles into the first reset, so power-up values are not judged
  bit armed = 1'b0;
  int unsigned reset_cycles = 0;

  always @(posedge clk_i) begin
    if (!rst_ni) reset_cycles <= reset_cycles + 1;
    if (reset_cycles >= 3) armed <= 1'b1;
  end

  // stream ports
  property p_ready_low_in_reset;
    @(posedge clk_i) disable iff (!armed) !rst_ni |-> !in_ready_o;
  endproperty
  a_ready_low_in_reset : assert property (p_ready_low_in_reset)
  else check_fail("in_ready_o high while the bus domain is in reset");

  property p_out_valid_low_in_reset;
    @(posedge clk_i) disable iff (!armed) !rst_ni |-> !out_valid_o;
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

    // scan enable, shift and capture are gated by the permit and the isolation acknowledge
    property p_scan_needs_isolation;
      @(posedge clk_i) disable iff (!armed || !tile_ctl_rst_ni)
        scan_en_o[c] || shift_o[c] || occ_req_o[c] |->
        iso_req_o[c] && iso_ack_i[c] && drain_req_o[c];
    endproperty
    a_scan_needs_isolation : assert property (p_scan_needs_isolation)
    else check_fail($sformatf("core %0d scan activity without isolation", c));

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
        @(posedge clk_i) disable iff (!armed || !tile_ctl_rst_ni) $rose(req[c]) |-> !ack[c]; \
      endproperty \
      a_``name``_rise : assert property (p_``name``_rise) \
      else check_fail($sformatf("core %0d %s request raised with its acknowledge high", c, `"name`")); \
      property p_``name``_fall; \
        @(posedge clk_i) disable iff (!armed || !tile_ctl_rst_ni) $fell(req[c]) |-> $past(ack[c]); \
      endproperty \
      a_``name``_fall : assert property (p_``name``_fall) \
      else check_fail($sformatf("core %0d %s request dropped before its acknowledge", c, `"name`"));

    `TB_FOUR_PHASE(occ, occ_req_o, occ_ack_i)
    `TB_FOUR_PHASE(drain, drain_req_o, drain_ack_i)
    `TB_FOUR_PHASE(iso, iso_req_o, iso_ack_i)
    `TB_FOUR_PHASE(tile_rst, tile_rst_req_o, tile_rst_ack_i)
    `undef TB_FOUR_PHASE
  end

endmodule

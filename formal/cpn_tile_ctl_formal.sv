// The tile controller and the sequencer, wired and reset as at the top level.
// The test request and the sequencer's words are free, and so is every
// acknowledge except in the steady answer task, so the isolation acknowledge
// that gates the OCC request is unconstrained. The timeouts and the settle
// time are held constant, as the top level ties them.
module cpn_tile_ctl_formal
  import cpn_pkg::*;
#(
    parameter int unsigned MaxTimeout = 5,
    parameter int unsigned CaptureSlack = 3,
    parameter int unsigned AnswerSlack = 32
) (
    input logic clk_i,
    input logic bus_rst_ni,
    input logic tile_ctl_rst_ni,

    input logic       test_req_i,
    input logic       abort_i,
    input core_word_t word_i,
    input logic       word_valid_i,
    input logic       resp_taken_i,
    input logic       lbist_i,
    input logic       lbist_compact_i,
    input logic       lbist_final_i,

    input logic [ SettleW-1:0] settle_i,
    input logic [TimeoutW-1:0] drain_timeout_i,
    input logic [TimeoutW-1:0] iso_timeout_i,
    input logic [TimeoutW-1:0] reset_timeout_i,
    input logic [TimeoutW-1:0] occ_timeout_i,

    input logic drain_ack_i,
    input logic iso_ack_i,
    input logic tile_rst_ack_i,
    input logic occ_ack_i
);

  localparam int unsigned SyncStages = 2;
  localparam int unsigned MinTimeout = SyncStages;
  localparam int unsigned FillW = $clog2(SyncStages + 1);
  localparam int unsigned Handshakes = 4;
  localparam int unsigned CountW = TimeoutW + 1;

  // resets as at the top level
  logic rst_bus_n;
  logic rst_tile_n;
  logic rst_tile_port_n;

  cpn_rst_sync #(
      .SyncAssert(1'b1)
  ) u_rst_bus (
      .clk_i (clk_i),
      .rst_ni(bus_rst_ni),
      .rst_no(rst_bus_n)
  );

  cpn_rst_sync #(
      .SyncAssert(1'b1)
  ) u_rst_tile (
      .clk_i (clk_i),
      .rst_ni(tile_ctl_rst_ni),
      .rst_no(rst_tile_n)
  );

  cpn_rst_sync #(
      .Stages    (4),
      .SyncAssert(1'b1)
  ) u_rst_tile_port (
      .clk_i (clk_i),
      .rst_ni(tile_ctl_rst_ni),
      .rst_no(rst_tile_port_n)
  );

  // sequencer
  logic scan_allow;
  logic capture_done;
  logic capture_err;
  logic capture_req;
  logic scan_active;
  logic scan_en;
  logic shift;
  logic scan_lost;

  cpn_seq u_seq (
      .clk_i          (clk_i),
      .rst_ni         (rst_bus_n),
      .rst_sync_ni    (rst_bus_n),
      .word_i         (word_i),
      .word_valid_i   (word_valid_i),
      .word_ready_o   (),
      .resp_taken_i   (resp_taken_i),
      .settle_i       (settle_i),
      .lbist_i        (lbist_i),
      .lbist_compact_i(lbist_compact_i),
      .lbist_final_i  (lbist_final_i),
      .scan_allow_i   (scan_allow),
      .capture_done_i (capture_done),
      .capture_err_i  (capture_err),
      .abort_i        (abort_i),
      .capture_req_o  (capture_req),
      .scan_active_o  (scan_active),
      .scan_lost_o    (scan_lost),
      .scan_en_o      (scan_en),
      .shift_o        (shift),
      .ring_step_o    (),
      .ring_clear_o   (),
      .mask_write_o   (),
      .mask_index_o   (),
      .mask_compare_o (),
      .mask_data_o    (),
      .mask_swap_o    (),
      .tag_valid_o    (),
      .tag_sample_o   (),
      .tag_compare_o  (),
      .expected_o     (),
      .compare_mask_o (),
      .tag_first_o    (),
      .tag_index_o    (),
      .tag_signature_o(),
      .idle_o         ()
  );

  // tile controller
  logic      grant;
  logic      refuse;
  logic      drain_req;
  logic      iso_req;
  logic      tile_rst_req;
  logic      occ_req;
  core_err_t err;

  cpn_tile_ctl u_tile (
      .clk_i          (clk_i),
      .rst_ni         (rst_tile_port_n),
      .rst_sync_ni    (rst_tile_n),
      .test_req_i     (test_req_i),
      .capture_req_i  (capture_req),
      .scan_active_i  (scan_active),
      .grant_o        (grant),
      .refuse_o       (refuse),
      .scan_allow_o   (scan_allow),
      .capture_done_o (capture_done),
      .capture_err_o  (capture_err),
      .settle_i       (settle_i),
      .drain_timeout_i(drain_timeout_i),
      .iso_timeout_i  (iso_timeout_i),
      .reset_timeout_i(reset_timeout_i),
      .occ_timeout_i  (occ_timeout_i),
      .drain_req_o    (drain_req),
      .drain_ack_i    (drain_ack_i),
      .iso_req_o      (iso_req),
      .iso_ack_i      (iso_ack_i),
      .tile_rst_req_o (tile_rst_req),
      .tile_rst_ack_i (tile_rst_ack_i),
      .occ_req_o      (occ_req),
      .occ_ack_i      (occ_ack_i),
      .err_o          (err)
  );

  // handshakes in the order drain, isolation, tile reset, OCC
  logic [Handshakes-1:0]               port_req;
  logic [Handshakes-1:0]               state_req;
  logic [Handshakes-1:0]               timeout;
  logic [Handshakes-1:0]               ack_in;
  logic [Handshakes-1:0][TimeoutW-1:0] timeout_setting;

  assign port_req = {occ_req, tile_rst_req, iso_req, drain_req};
  assign state_req = {u_tile.occ_req, u_tile.reset_req, u_tile.iso_req, u_tile.drain_req};
  assign timeout = {u_tile.occ_timeout, u_tile.reset_timeout, u_tile.iso_timeout,
                    u_tile.drain_timeout};
  assign ack_in = {occ_ack_i, tile_rst_ack_i, iso_ack_i, drain_ack_i};
  assign timeout_setting = {occ_timeout_i, reset_timeout_i, iso_timeout_i, drain_timeout_i};

  // The acks as the controller should see them, delayed by the synchronizer
  // depth and never reset.
  logic [SyncStages-1:0][Handshakes-1:0] ack_delay_q;
  logic [Handshakes-1:0]                 ack_seen;

  always @(posedge clk_i) begin
    ack_delay_q <= {ack_delay_q[SyncStages-2:0], ack_in};
  end

  assign ack_seen = ack_delay_q[SyncStages-1];

  // cycles since the end of the controller's reset, saturating
  logic [FillW-1:0] fill_q;
  logic             filled;

  always_ff @(posedge clk_i or negedge rst_tile_n) begin
    if (!rst_tile_n) begin
      fill_q <= '0;
    end else if (!filled) begin
      fill_q <= fill_q + 1'b1;
    end
  end

  assign filled = (fill_q == FillW'(SyncStages));

  // length of each wait so far, and whether it has timed out
  logic [Handshakes-1:0]             waiting;
  logic [Handshakes-1:0][CountW-1:0] wait_q;
  logic [Handshakes-1:0]             fired_q;

  for (genvar h = 0; h < Handshakes; h++) begin : g_wait
    assign waiting[h] = filled & (state_req[h] ^ ack_seen[h]);

    always_ff @(posedge clk_i or negedge rst_tile_n) begin
      if (!rst_tile_n) begin
        wait_q[h]  <= '0;
        fired_q[h] <= 1'b0;
      end else if (!waiting[h]) begin
        wait_q[h]  <= '0;
        fired_q[h] <= 1'b0;
      end else begin
        if (wait_q[h] != '1) begin
          wait_q[h] <= wait_q[h] + 1'b1;
        end
        if (timeout[h]) begin
          fired_q[h] <= 1'b1;
        end
      end
    end
  end

  // length of the current capture request
  logic [CountW-1:0] capture_wait_q;

  always_ff @(posedge clk_i or negedge rst_tile_n) begin
    if (!rst_tile_n) begin
      capture_wait_q <= '0;
    end else if (!capture_req) begin
      capture_wait_q <= '0;
    end else if (capture_wait_q != '1) begin
      capture_wait_q <= capture_wait_q + 1'b1;
    end
  end

  // Whether the controller has gone to Drain, or refused, within the current
  // test request. Drain and the refusal flag each imply the request in the
  // cycle before, so the run starts there.
  logic drain_run_q;
  logic refused_run_q;

  always_ff @(posedge clk_i or negedge rst_tile_n) begin
    if (!rst_tile_n) begin
      drain_run_q   <= 1'b0;
      refused_run_q <= 1'b0;
    end else begin
      drain_run_q   <= test_req_i & (drain_run_q | (u_tile.state_q == 4'd2));
      refused_run_q <= test_req_i & (refused_run_q | u_tile.refused_q);
    end
  end

  // cycles that the current test request has waited for a grant or refusal,
  // counted as the slice takes them, once the request has been up for a cycle
  logic              test_req_q;
  logic [CountW-1:0] answer_wait_q;
  logic [CountW-1:0] answer_bound;

  assign answer_bound = CountW'(settle_i) + CountW'(3) * CountW'(reset_timeout_i) +
                        CountW'(2) * CountW'(iso_timeout_i) +
                        CountW'(2) * CountW'(drain_timeout_i) + CountW'(AnswerSlack);

  always_ff @(posedge clk_i or negedge rst_tile_n) begin
    if (!rst_tile_n) begin
      answer_wait_q <= '0;
    end else if (!test_req_i || (test_req_q && (grant || refuse))) begin
      answer_wait_q <= '0;
    end else if (answer_wait_q != '1) begin
      answer_wait_q <= answer_wait_q + 1'b1;
    end
  end

  // previous cycles
  logic                  started_q;
  logic [Handshakes-1:0] port_req_q;
  logic [Handshakes-1:0] ack_in_q;
  logic [Handshakes-1:0] ack_seen_q;
  logic                  scan_en_q;
  logic                  shift_q;
  logic [SettleW-1:0]    settle_q;
  logic [Handshakes-1:0][TimeoutW-1:0] timeout_setting_q;

  initial started_q = 1'b0;

  always @(posedge clk_i) begin
    started_q <= 1'b1;
    test_req_q <= test_req_i;
    port_req_q <= port_req;
    ack_in_q <= ack_in;
    ack_seen_q <= ack_seen;
    scan_en_q <= scan_en;
    shift_q <= shift;
    settle_q <= settle_i;
    timeout_setting_q <= timeout_setting;
  end

  logic checked;

  assign checked = started_q;

  // Each handshake's own reset drops its port at once, so a fall under the
  // port reset is not a fall before the ack.
  logic [Handshakes-1:0] port_rise;
  logic [Handshakes-1:0] port_fall;

  assign port_rise = ~port_req_q & port_req;
  assign port_fall = port_req_q & ~port_req & {Handshakes{rst_tile_port_n}};

`ifdef FORMAL
  // environment
  always_comb begin
    if (!started_q) begin
      assume (u_rst_bus.stage_q == '0);
      assume (u_rst_tile.stage_q == '0);
      assume (u_rst_tile_port.stage_q == '0);
    end else begin
      assume (settle_i == settle_q);
      assume (timeout_setting == timeout_setting_q);
    end
    for (int h = 0; h < Handshakes; h++) begin
      assume (timeout_setting[h] >= TimeoutW'(MinTimeout));
      assume (timeout_setting[h] <= TimeoutW'(MaxTimeout));
    end
`ifdef ANSWER
`ifndef TOGGLE
    // Each far side moves its ack only toward the request it saw, or never
    // again, so an ack left high from before the reset may stay high for ever.
    if (started_q) begin
      for (int h = 0; h < Handshakes; h++) begin
        assume (ack_in[h] == ack_in_q[h] || ack_in[h] == port_req_q[h]);
      end
    end
`endif
`endif
  end

  // checks for the proof
  always_comb begin
    if (checked) begin
`ifdef ANSWER
      assert (answer_wait_q <= answer_bound);
      // the held timeouts follow the constant settings once loaded
      assert (!u_tile.limit_ready || u_tile.drain_limit_q == drain_timeout_i);
      assert (!u_tile.limit_ready || u_tile.iso_limit_q == iso_timeout_i);
      assert (!u_tile.limit_ready || u_tile.reset_limit_q == reset_timeout_i);
      assert (!u_tile.limit_ready || u_tile.occ_limit_q == occ_timeout_i);
      assert (!u_tile.limit_ready || u_tile.request_limit_q == u_tile.request_sum);
      assert (u_tile.quiesce_left_q <= reset_timeout_i);
`elsif RULES
      assert (!scan_en || iso_req);
      assert (!shift || iso_req);
      assert (!scan_en_q || iso_req);
      assert (!occ_req || iso_req);
      assert (!rst_bus_n || capture_req == (u_seq.state_q == 3'd4));
      // a grant or refusal seen a cycle into the request belongs to it
      assert (!(grant && test_req_q) || drain_run_q);
      assert (!(refuse && test_req_q) || refused_run_q);
      assert (!port_rise[3] || ack_seen_q[1]);
      for (int h = 0; h < Handshakes; h++) begin
        assert (!port_rise[h] || !ack_seen_q[h]);
        assert (!port_fall[h] || ack_seen_q[h]);
      end
`else
      for (int h = 0; h < Handshakes; h++) begin
        assert (!timeout[h] || waiting[h]);
        assert (!(waiting[h] && wait_q[h] > CountW'(timeout_setting[h])) || fired_q[h]);
      end
      assert (capture_wait_q <= {occ_timeout_i, 1'b0} + CountW'(CaptureSlack));
`endif
    end
  end
`else
  // the same rules and checks for the simulator
  logic unchecked;
  logic untimed;

  assign unchecked = (started_q !== 1'b1);
  assign untimed = ((started_q & rst_tile_n) !== 1'b1);

  TcScanEnIsolatedSva: assert property (@(posedge clk_i) disable iff (unchecked)
    scan_en || shift |-> iso_req);
  TcIsoAfterScanEnSva: assert property (@(posedge clk_i) disable iff (unchecked)
    $fell(iso_req) |-> !$past(scan_en));
  TcOccIsolatedSva: assert property (@(posedge clk_i) disable iff (unchecked)
    occ_req |-> iso_req);
  TcOccRiseIsoAckSva: assert property (@(posedge clk_i) disable iff (unchecked)
    $rose(occ_req) |-> $past(ack_seen[1]));
  TcCaptureStateSva: assert property (@(posedge clk_i) disable iff (unchecked || rst_bus_n !== 1'b1)
    capture_req == (u_seq.state_q == 3'd4));
  TcGrantOfRequestSva: assert property (@(posedge clk_i) disable iff (untimed)
    grant && test_req_q |-> drain_run_q);
  TcRefusalOfRequestSva: assert property (@(posedge clk_i) disable iff (untimed)
    refuse && test_req_q |-> refused_run_q);

  for (genvar h = 0; h < Handshakes; h++) begin : g_sva
    TcPortNoRiseOnAckSva: assert property (@(posedge clk_i) disable iff (unchecked)
      $rose(port_req[h]) |-> !$past(ack_seen[h]));
    TcPortNoFallBeforeAckSva: assert property (@(posedge clk_i) disable iff (unchecked)
      rst_tile_port_n && $fell(port_req[h]) |-> $past(ack_seen[h]));
    TcTimeoutWaitingSva: assert property (@(posedge clk_i) disable iff (untimed)
      timeout[h] |-> waiting[h]);
    TcWaitEndsSva: assert property (@(posedge clk_i) disable iff (untimed)
      waiting[h] && wait_q[h] > CountW'(timeout_setting[h]) |-> fired_q[h]);
  end

  TcCaptureAnsweredSva: assert property (@(posedge clk_i) disable iff (untimed)
    capture_wait_q <= {occ_timeout_i, 1'b0} + CountW'(CaptureSlack));
`endif

endmodule

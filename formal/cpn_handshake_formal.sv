// The acknowledge and allow are left free, so the rules below hold for any far
// side. The timeout setting is held only while a phase waits, as a register
// would.
module cpn_handshake_formal
  import cpn_pkg::*;
#(
    parameter int unsigned SyncStages = 2
) (
    input logic clk_i,
    input logic rst_ni,
    input logic port_rst_ni,

    input logic                want_i,
    input logic                allow_i,
    input logic [TimeoutW-1:0] timeout_i,
    input logic                ack_i
);

  localparam int unsigned PhaseW = TimeoutW + 1;
  localparam int unsigned FillW = $clog2(SyncStages + 1);

  logic req;
  logic req_state;
  logic ack;
  logic timeout;
  logic overdue;

  cpn_handshake #(
      .SyncStages(SyncStages)
  ) u_handshake (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .port_rst_ni(port_rst_ni),
      .want_i     (want_i),
      .allow_i    (allow_i),
      .timeout_i  (timeout_i),
      .req_o      (req),
      .ack_i      (ack_i),
      .req_q_o    (req_state),
      .ack_o      (ack),
      .timeout_o  (timeout),
      .overdue_o  (overdue)
  );

  // The far side's ack as the block should see it, delayed by the
  // synchronizer depth and never reset.
  logic [SyncStages-1:0] ack_delay_q;
  logic                  ack_seen;

  always @(posedge clk_i) begin
    ack_delay_q <= {ack_delay_q[SyncStages-2:0], ack_i};
  end

  assign ack_seen = ack_delay_q[SyncStages-1];

  // cycles since the end of reset, saturating at the synchronizer depth
  logic [FillW-1:0] fill_q;
  logic             filled;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fill_q <= '0;
    end else if (!filled) begin
      fill_q <= fill_q + 1'b1;
    end
  end

  assign filled = (fill_q == FillW'(SyncStages));

  // A wait is outstanding while the request differs from the ack the block
  // should see. The block times it while the request differs from its
  // synchronized ack, which reads high until the refill.
  logic outstanding;
  logic waiting;
  logic legal;

  assign outstanding = req_state ^ ack_seen;
  assign waiting = req_state ^ ack;
  assign legal = timeout_i >= TimeoutW'(SyncStages);

  // cycles spent in this phase before the current one, saturating
  logic [PhaseW-1:0] phase_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      phase_q <= '0;
    end else if (!waiting) begin
      phase_q <= '0;
    end else if (phase_q != '1) begin
      phase_q <= phase_q + 1'b1;
    end
  end

  // previous cycles
  logic                started_q;
  logic                live_q;
  logic                live_2q;
  logic                port_live_q;
  logic                waiting_q;
  logic                req_q;
  logic                req_state_q;
  logic                ack_q;
  logic                allow_q;
  logic [TimeoutW-1:0] timeout_setting_q;

  initial started_q = 1'b0;

  always @(posedge clk_i) begin
    started_q <= 1'b1;
    live_q <= rst_ni & port_rst_ni;
    live_2q <= live_q;
    port_live_q <= port_rst_ni;
    waiting_q <= waiting;
    req_q <= req;
    req_state_q <= req_state;
    ack_q <= ack;
    allow_q <= allow_i;
    timeout_setting_q <= timeout_i;
  end

  logic checked;
  logic held;
  logic port_rise_checked;
  logic port_held;
  logic timed;

  assign checked = rst_ni & port_rst_ni & started_q;
  assign held = checked & live_q;
  assign port_rise_checked = port_rst_ni & port_live_q & started_q;
  assign port_held = held & live_2q;
  assign timed = rst_ni & started_q;

`ifdef FORMAL
  // environment
  always_comb begin
    if (!started_q) begin
      assume (!rst_ni && !port_rst_ni);
    end
    if (started_q && waiting_q && waiting) begin
      assume (timeout_i == timeout_setting_q);
    end
  end

  // checks for the proof
  always_comb begin
`ifdef RULES
    if (held) begin
      assert (!(!req_state_q && req_state) || (!ack_q && allow_q));
      assert (!(req_state_q && !req_state) || ack_q);
      assert (!req || req_state);
    end
    if (port_rise_checked) begin
      assert (!(!req_q && req) || (!ack_q && allow_q));
    end
    if (port_held) begin
      assert (!(req_q && !req) || ack_q);
    end
`else
    if (timed) begin
      assert (!timeout || outstanding);
      assert (!timeout || filled);
      assert (!(waiting && legal) || timeout == (phase_q == PhaseW'(timeout_i)));
      assert (waiting || !timeout);
      assert (!(waiting && legal) || overdue == (phase_q > PhaseW'(timeout_i)));
      assert (waiting || !overdue);
      assert (!filled || ack == ack_seen);
      assert (filled || ack);
      assert (PhaseW'(u_handshake.fill_q) == PhaseW'(fill_q));
      assert (!waiting || u_handshake.expired_q || PhaseW'(u_handshake.wait_count_q) ==
              ((phase_q < PhaseW'(timeout_i)) ? phase_q : PhaseW'(timeout_i)));
      assert (!(waiting && u_handshake.expired_q) || phase_q > PhaseW'(timeout_i));
      assert (!waiting || u_handshake.expired_q || u_handshake.wait_count_q <= timeout_i);
    end
`endif
  end
`else
  // the same rules and checks for the simulator
  HsTimeoutHeldEnv: assume property (@(posedge clk_i) disable iff (!rst_ni)
    waiting ##1 waiting |-> $stable(timeout_i));
  HsStateNoRiseOnAckSva: assert property (@(posedge clk_i) disable iff (!(rst_ni && port_rst_ni))
    $rose(req_state) |-> !$past(ack) && $past(allow_i));
  HsStateNoFallBeforeAckSva: assert property (@(posedge clk_i) disable iff (!(rst_ni && port_rst_ni))
    $fell(req_state) |-> $past(ack));
  HsPortFromStateSva: assert property (@(posedge clk_i) disable iff (!(rst_ni && port_rst_ni))
    live_q && req |-> req_state);
  HsPortNoRiseOnAckSva: assert property (@(posedge clk_i) disable iff (!port_rst_ni)
    $rose(req) |-> !$past(ack) && $past(allow_i));
  HsPortNoFallBeforeAckSva: assert property (@(posedge clk_i) disable iff (!(rst_ni && port_rst_ni))
    live_2q && $fell(req) |-> $past(ack));
  HsNoTimeoutIdleSva: assert property (@(posedge clk_i) disable iff (!rst_ni)
    timeout |-> outstanding && filled);
  HsTimeoutOnTimeSva: assert property (@(posedge clk_i) disable iff (!rst_ni)
    waiting && legal |-> timeout == (phase_q == PhaseW'(timeout_i)));
  HsTimeoutWaitingSva: assert property (@(posedge clk_i) disable iff (!rst_ni)
    timeout |-> waiting);
  HsOverdueOnTimeSva: assert property (@(posedge clk_i) disable iff (!rst_ni)
    waiting && legal |-> overdue == (phase_q > PhaseW'(timeout_i)));
  HsOverdueWaitingSva: assert property (@(posedge clk_i) disable iff (!rst_ni)
    overdue |-> waiting);
`endif

endmodule

// Every input is free. The harness keeps its own copy of the idle
// synchronizer and judges each pick by the unit's flags of the cycle before.
module cpn_sched_pick_formal
  import cpn_pkg::WordW;
  import cpn_sched_pkg::*;
#(
  parameter int unsigned NumTiles = 2,
  parameter int unsigned Bound = NumTiles * (NumTiles - 1) + 1,
  localparam int unsigned WaitW = $clog2(Bound + 2)
) (
  input logic                              clk_i,
  input logic                              rst_ni,

  input logic [NumTiles-1:0]               tile_idle_i,
  input logic                              enable_i,
  input logic [PrescaleW-1:0]              prescale_i,
  input logic [GraceW-1:0]                 grace_i,
  input logic [NumTiles-1:0]               tile_enable_i,
  input logic [NumTiles-1:0][PeriodW-1:0]  period_i,
  input logic [NumTiles-1:0]               run_now_set_i,
  input logic [NumTiles-1:0]               hold_clear_i,
  input logic [NumTiles-1:0]               overdue_clear_i,
  input logic                              stopped_clear_i,
  input logic                              counter_clear_i,
  input logic                              pick_ready_i,
  input logic                              result_valid_i,
  input run_result_t                       result_i,

  input logic [TileIdW-1:0]                watch_i
);

  logic                tick;
  logic                pick_valid;
  logic [TileIdW-1:0]  pick_tile;
  logic [NumTiles-1:0] due;
  logic [NumTiles-1:0] overdue;
  logic [NumTiles-1:0] hold;
  logic [NumTiles-1:0] run_now;
  logic                stopped;
  logic                overdue_event;
  logic [CounterW-1:0] overdue_count;

  cpn_sched_pick #(
    .NumTiles(NumTiles)
  ) u_pick (
    .clk_i            (clk_i),
    .rst_ni           (rst_ni),
    .tile_idle_i      (tile_idle_i),
    .enable_i         (enable_i),
    .prescale_i       (prescale_i),
    .grace_i          (grace_i),
    .tile_enable_i    (tile_enable_i),
    .period_i         (period_i),
    .run_now_set_i    (run_now_set_i),
    .hold_clear_i     (hold_clear_i),
    .overdue_clear_i  (overdue_clear_i),
    .stopped_clear_i  (stopped_clear_i),
    .counter_clear_i  (counter_clear_i),
    .tick_o           (tick),
    .pick_valid_o     (pick_valid),
    .pick_tile_o      (pick_tile),
    .pick_ready_i     (pick_ready_i),
    .result_valid_i   (result_valid_i),
    .result_i         (result_i),
    .due_o            (due),
    .overdue_o        (overdue),
    .hold_o           (hold),
    .run_now_pending_o(run_now),
    .stopped_o        (stopped),
    .overdue_event_o  (overdue_event),
    .overdue_count_o  (overdue_count)
  );

  // idle after two synchronizer stages
  logic [NumTiles-1:0] idle_first_q;
  logic [NumTiles-1:0] idle_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      idle_first_q <= '0;
      idle_q <= '0;
    end else begin
      idle_first_q <= tile_idle_i;
      idle_q <= idle_first_q;
    end
  end

  // eligible tiles by the flags
  logic [NumTiles-1:0] eligible_now;
  logic [NumTiles-1:0] eligible_due;
  logic [NumTiles-1:0] grant;
  logic                take;

  assign eligible_now = idle_q & ~hold & run_now;
  assign eligible_due = idle_q & ~hold & due & {NumTiles{enable_i}};
  assign grant = u_pick.grant;
  assign take = pick_valid && pick_ready_i;

  // wait of the watched tile, in cycles with the command unit ready
  logic watched;
  logic waiting;
  logic [WaitW-1:0] wait_q;

  assign watched = (watch_i == pick_tile);
  assign waiting = due[watch_i] && idle_q[watch_i] && tile_enable_i[watch_i] && enable_i &&
                   !hold[watch_i] && !stopped && (run_now_set_i == '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wait_q <= '0;
    end else if (!waiting || (take && watched)) begin
      wait_q <= '0;
    end else if (pick_ready_i && (wait_q != '1)) begin
      wait_q <= wait_q + 1'b1;
    end
  end

  // previous cycle
  logic                started_q;
  logic                live_q;
  logic                valid_q;
  logic                ready_q;
  logic                stopped_q;
  logic [TileIdW-1:0]  tile_q;
  logic [NumTiles-1:0] eligible_now_q;
  logic [NumTiles-1:0] eligible_due_q;
  logic [TileIdW-1:0]  watch_q;

  initial started_q = 1'b0;

  always @(posedge clk_i) begin
    started_q <= 1'b1;
    live_q <= rst_ni;
    valid_q <= pick_valid;
    ready_q <= pick_ready_i;
    stopped_q <= stopped;
    tile_q <= pick_tile;
    eligible_now_q <= eligible_now;
    eligible_due_q <= eligible_due;
    watch_q <= watch_i;
  end

  logic checked;
  logic held;
  logic fresh;

  assign checked = rst_ni && started_q;
  assign held = checked && live_q;
  assign fresh = held && pick_valid && !valid_q;

`ifdef FORMAL
  // environment
  always_comb begin
    if (!started_q) begin
      assume (!rst_ni);
    end
    if (started_q) begin
      assume (watch_i == watch_q);
    end
    assume (32'(watch_i) < NumTiles);
    assume (!result_valid_i || (32'(result_i.tile) < NumTiles));
  end

  // checks for the proof
  always_comb begin
    if (checked) begin
      assert ((grant & (grant - 1'b1)) == '0);
      assert ((grant & ~(eligible_now | eligible_due)) == '0);
      assert ((eligible_now == '0) || ((grant & ~eligible_now) == '0));
      assert (!pick_valid || (32'(pick_tile) < NumTiles));
      assert (wait_q <= WaitW'(Bound));
    end
    if (fresh) begin
      assert (ready_q && !stopped_q);
      assert (eligible_now_q[pick_tile] || eligible_due_q[pick_tile]);
      assert ((eligible_now_q == '0) || eligible_now_q[pick_tile]);
    end
    if (held && valid_q && !ready_q) begin
      assert (pick_valid && pick_tile == tile_q);
    end
  end
`endif

endmodule

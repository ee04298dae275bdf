`include "cpn_assert.svh"

module cpn_sched_pick
  import cpn_pkg::WordW;
  import cpn_sched_pkg::*;
#(
    parameter int unsigned NumTiles = 16
) (
    input logic clk_i,
    input logic rst_ni,

    // tiles
    input logic [NumTiles-1:0] tile_idle_i,

    // settings
    input logic                              enable_i,
    input logic [PrescaleW-1:0]              prescale_i,
    input logic [   GraceW-1:0]              grace_i,
    input logic [ NumTiles-1:0]              tile_enable_i,
    input logic [ NumTiles-1:0][PeriodW-1:0] period_i,

    // register writes
    input logic [NumTiles-1:0] run_now_set_i,
    input logic [NumTiles-1:0] hold_clear_i,
    input logic [NumTiles-1:0] overdue_clear_i,
    input logic                stopped_clear_i,
    input logic                counter_clear_i,

    output logic tick_o,

    // pick
    output logic               pick_valid_o,
    output logic [TileIdW-1:0] pick_tile_o,
    input  logic               pick_ready_i,

    // run outcome
    input logic        result_valid_i,
    input run_result_t result_i,

    // flags
    output logic [NumTiles-1:0] due_o,
    output logic [NumTiles-1:0] overdue_o,
    output logic [NumTiles-1:0] hold_o,
    output logic [NumTiles-1:0] run_now_pending_o,
    output logic                stopped_o,
    output logic                overdue_event_o,
    output logic [CounterW-1:0] overdue_count_o
);

  localparam int unsigned PopW = $clog2(NumTiles + 1);

  // prescaler
  logic [      PrescaleW-1:0]              prescale_count_q;
  logic [      PrescaleW-1:0]              prescale_count_d;
  logic                                    tick_q;
  logic                                    tick_d;

  // tile state
  logic [       NumTiles-1:0]              idle;
  logic [       NumTiles-1:0]              tile_enable_q;
  logic [       NumTiles-1:0]              enable_rise;
  logic [       NumTiles-1:0]              advance;
  logic [       NumTiles-1:0]              taken;
  logic [       NumTiles-1:0][PeriodW-1:0] countdown_q;
  logic [       NumTiles-1:0]              countdown_zero;
  logic [       NumTiles-1:0]              due_q;
  logic [       NumTiles-1:0][ GraceW-1:0] grace_count_q;
  logic [       NumTiles-1:0]              grace_expired;
  logic [       NumTiles-1:0]              overdue_done_q;
  logic [       NumTiles-1:0]              overdue_hit;
  logic [       NumTiles-1:0]              overdue_q;
  logic [       NumTiles-1:0]              run_now_q;
  logic [       NumTiles-1:0]              hold_q;
  logic [       NumTiles-1:0]              hold_set;
  logic                                    stopped_q;

  // pick
  logic [       NumTiles-1:0]              eligible_now;
  logic [       NumTiles-1:0]              eligible_due;
  logic [       NumTiles-1:0]              grant_now;
  logic [       NumTiles-1:0]              grant_due;
  logic [       NumTiles-1:0]              grant;
  logic [        TileIdW-1:0]              grant_tile;
  logic                                    take;
  logic                                    pick_load;
  logic                                    pick_valid_q;
  logic [       NumTiles-1:0]              pick_onehot_q;
  logic [        TileIdW-1:0]              pick_tile_q;
  logic [       NumTiles-1:0]              above_pick;
  logic [       NumTiles-1:0]              above_last_q;

  // overdue count
  logic [       NumTiles-1:0]              overdue_hit_q;
  logic                                    overdue_event_q;
  logic [           PopW-1:0]              overdue_new_q;
  logic [         CounterW:0]              overdue_sum;
  logic [       CounterW-1:0]              overdue_base;
  logic [       CounterW-1:0]              overdue_count_q;

  // the index and value of a result are not used here
  /* verilator lint_off UNUSEDSIGNAL */
  logic [CmdIndexW+WordW-1:0]              result_unused;
  /* verilator lint_on UNUSEDSIGNAL */

  assign result_unused = {result_i.index, result_i.value};

  // prescaler
  // The count runs down and a new PRESCALE is loaded only at a tick, so a
  // write takes effect at the next tick. tick_q is high exactly while the
  // count is zero.
  always_comb begin
    if (tick_q) begin
      prescale_count_d = prescale_i;
      tick_d = (prescale_i == '0);
    end else begin
      prescale_count_d = prescale_count_q - PrescaleW'(1);
      tick_d = (prescale_count_q == PrescaleW'(1));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      prescale_count_q <= ResetPrescale;
      tick_q <= 1'b0;
    end else begin
      prescale_count_q <= prescale_count_d;
      tick_q <= tick_d;
    end
  end

  assign tick_o = tick_q;

  // idle inputs
  cpn_sync #(
      .Width(NumTiles)
  ) u_idle_sync (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .d_i   (tile_idle_i),
      .q_o   (idle)
  );

  // tile countdowns, due and grace
  assign take  = pick_valid_q && pick_ready_i;
  assign taken = take ? pick_onehot_q : '0;

  for (genvar t = 0; t < NumTiles; t++) begin : g_tile
    assign enable_rise[t] = tile_enable_i[t] && !tile_enable_q[t];
    assign advance[t] = tick_q && enable_i && tile_enable_i[t];
    assign countdown_zero[t] = (countdown_q[t] == '0);
    assign grace_expired[t] = (grace_count_q[t] >= grace_i);
    assign overdue_hit[t] = advance[t] && due_q[t] && !overdue_done_q[t] && grace_expired[t]
                            && !taken[t] && !enable_rise[t];
    assign hold_set[t] = result_valid_i && (result_i.result == ResultError)
                         && (result_i.tile == TileIdW'(t));

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        countdown_q[t] <= '0;
      end else if (enable_rise[t] || (taken[t] && tile_enable_i[t])) begin
        countdown_q[t] <= period_i[t];
      end else if (advance[t] && !countdown_zero[t]) begin
        countdown_q[t] <= countdown_q[t] - PeriodW'(1);
      end
    end

    // A due interval ends at the pick, and at any change of ENABLE.
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        due_q[t] <= 1'b0;
        grace_count_q[t] <= '0;
        overdue_done_q[t] <= 1'b0;
      end else if (!tile_enable_i[t] || enable_rise[t] || taken[t]) begin
        due_q[t] <= 1'b0;
        grace_count_q[t] <= '0;
        overdue_done_q[t] <= 1'b0;
      end else if (advance[t]) begin
        if (!due_q[t]) begin
          due_q[t] <= countdown_zero[t];
        end else if (grace_expired[t]) begin
          overdue_done_q[t] <= 1'b1;
        end else begin
          grace_count_q[t] <= grace_count_q[t] + GraceW'(1);
        end
      end
    end

    // sticky flags, a set wins over a clear of the same cycle
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        overdue_q[t] <= 1'b0;
        run_now_q[t] <= 1'b0;
        hold_q[t] <= 1'b0;
      end else begin
        if (overdue_hit[t]) begin
          overdue_q[t] <= 1'b1;
        end else if (overdue_clear_i[t]) begin
          overdue_q[t] <= 1'b0;
        end
        if (run_now_set_i[t]) begin
          run_now_q[t] <= 1'b1;
        end else if (taken[t]) begin
          run_now_q[t] <= 1'b0;
        end
        if (hold_set[t]) begin
          hold_q[t] <= 1'b1;
        end else if (hold_clear_i[t]) begin
          hold_q[t] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tile_enable_q <= '0;
    end else begin
      tile_enable_q <= tile_enable_i;
    end
  end

  // stop after an apb timeout
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stopped_q <= 1'b0;
    end else if (result_valid_i && (result_i.result == ResultError)
                 && (result_i.error == ErrApbTimeout)) begin
      stopped_q <= 1'b1;
    end else if (stopped_clear_i) begin
      stopped_q <= 1'b0;
    end
  end

  // eligible tiles by class
  assign eligible_now = idle & ~hold_q & run_now_q;
  assign eligible_due = idle & ~hold_q & due_q & {NumTiles{enable_i}};

  // rotating priority select, first tile after the last one picked
  function automatic logic [NumTiles-1:0] first_after(logic [NumTiles-1:0] request,
                                                      logic [NumTiles-1:0] above);
    logic [NumTiles-1:0] upper;
    logic [NumTiles-1:0] pool;
    logic [NumTiles-1:0] lower_seen;
    upper = request & above;
    pool = (|upper) ? upper : request;
    lower_seen[0] = 1'b0;
    for (int unsigned t = 1; t < NumTiles; t++) begin
      lower_seen[t] = lower_seen[t-1] | pool[t-1];
    end
    return pool & ~lower_seen;
  endfunction

  assign grant_now = first_after(eligible_now, above_last_q);
  assign grant_due = first_after(eligible_due, above_last_q);
  assign grant = (|eligible_now) ? grant_now : grant_due;

  always_comb begin
    grant_tile = '0;
    for (int unsigned t = 0; t < NumTiles; t++) begin
      grant_tile |= grant[t] ? TileIdW'(t) : '0;
    end
  end

  // A new pick is made only while the command unit is idle, and never in
  // the cycle of a take, whose flags are cleared only at its end.
  assign pick_load = pick_ready_i && !pick_valid_q && !stopped_q && (|grant);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pick_valid_q  <= 1'b0;
      pick_onehot_q <= '0;
      pick_tile_q   <= '0;
    end else if (pick_load) begin
      pick_valid_q  <= 1'b1;
      pick_onehot_q <= grant;
      pick_tile_q   <= grant_tile;
    end else if (take) begin
      pick_valid_q <= 1'b0;
    end
  end

  // last tile picked, as the mask of the tiles above it
  assign above_pick[0] = 1'b0;

  for (genvar t = 1; t < NumTiles; t++) begin : g_above
    assign above_pick[t] = |pick_onehot_q[t-1:0];
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      above_last_q <= '0;
    end else if (take) begin
      above_last_q <= above_pick;
    end
  end

  assign pick_valid_o = pick_valid_q;
  assign pick_tile_o  = pick_tile_q;

  // overdue events and their count
  // Several tiles can become overdue at one tick, so the count adds the
  // number of new events, two stages behind the flags.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      overdue_hit_q   <= '0;
      overdue_event_q <= 1'b0;
      overdue_new_q   <= '0;
    end else begin
      overdue_hit_q   <= overdue_hit;
      overdue_event_q <= |overdue_hit;
      overdue_new_q   <= $countones(overdue_hit_q);
    end
  end

  assign overdue_base = counter_clear_i ? '0 : overdue_count_q;
  assign overdue_sum  = {1'b0, overdue_base} + (CounterW + 1)'(overdue_new_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      overdue_count_q <= '0;
    end else begin
      overdue_count_q <= overdue_sum[CounterW] ? '1 : overdue_sum[CounterW-1:0];
    end
  end

  assign due_o = due_q;
  assign overdue_o = overdue_q;
  assign hold_o = hold_q;
  assign run_now_pending_o = run_now_q;
  assign stopped_o = stopped_q;
  assign overdue_event_o = overdue_event_q;
  assign overdue_count_o = overdue_count_q;

  // parameters
  if (NumTiles < 1 || NumTiles > MaxTiles) begin : g_bad_tiles
    $error("NumTiles must be 1 to %0d", MaxTiles);
  end

  // checks
`ifndef SYNTHESIS
  logic [NumTiles-1:0] running_q;
  logic [NumTiles-1:0] due_again_q;
  logic [NumTiles-1:0] due_rise;

  assign due_rise = advance & ~due_q & countdown_zero & tile_enable_q & ~taken;

  // the tile of the run in progress, and whether it became due again since
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      running_q   <= '0;
      due_again_q <= '0;
    end else if (take) begin
      running_q   <= pick_onehot_q;
      due_again_q <= '0;
    end else begin
      if (result_valid_i) begin
        running_q <= '0;
      end
      due_again_q <= due_again_q | (running_q & due_rise);
    end
  end
`endif

  `CPN_ASSERT(TickCount, tick_q == (prescale_count_q == '0), clk_i, rst_ni)
  `CPN_ASSERT(GrantOneHot, $onehot0(grant), clk_i, rst_ni)
  `CPN_ASSERT(GrantEligible, (grant & ~(eligible_now | eligible_due)) == '0, clk_i, rst_ni)
  `CPN_ASSERT(GrantRunNowFirst, (|eligible_now) |-> (grant & ~eligible_now) == '0, clk_i, rst_ni)
  `CPN_ASSERT(PickOneHot, pick_valid_q |-> $onehot(pick_onehot_q), clk_i, rst_ni)
  `CPN_ASSERT(PickTileMatches, pick_valid_q |-> pick_onehot_q == (NumTiles'(1) << pick_tile_q),
              clk_i, rst_ni)
  `CPN_ASSERT(PickOfEligible, pick_load |-> (grant & (eligible_now | eligible_due)) != '0, clk_i,
              rst_ni)
  `CPN_ASSERT(PickHeld, pick_valid_q && !pick_ready_i |=> pick_valid_q && $stable(pick_tile_q),
              clk_i, rst_ni)
  `CPN_ASSERT(PickNotStopped, pick_load |-> !stopped_q, clk_i, rst_ni)
  `CPN_ASSERT(PickClearsDue, take |=> (due_q & $past(pick_onehot_q)) == '0, clk_i, rst_ni)
  `CPN_ASSERT(NoOverdueInOwnRun, (overdue_hit & running_q & ~due_again_q) == '0, clk_i, rst_ni)
  `CPN_ASSERT(OverdueCountSaturates,
              overdue_count_q == '1 && !counter_clear_i |=> overdue_count_q == '1, clk_i, rst_ni)
  `CPN_ASSERT(ResultTile, result_valid_i |-> 32'(result_i.tile) < NumTiles, clk_i, rst_ni)
  `CPN_ASSERT_KNOWN(PickValidKnown, pick_valid_q, clk_i, rst_ni)

endmodule

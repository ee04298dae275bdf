// Interface checks of the scheduler pick, bound into every instance. A pick
// is judged by the unit's flags of the cycle before it. The wait bound is
// counted in cycles with pick_ready_i high, while the tile stays due, idle,
// enabled, not held off, the unit is not stopped and no run-now write comes.
module cpn_sched_pick_sva
  import cpn_sched_pkg::*;
#(
  parameter int unsigned NumTiles = 16,
  parameter int unsigned Bound = NumTiles * (NumTiles - 1) + 1
) (
  input logic                clk_i,
  input logic                rst_ni,
  input logic [NumTiles-1:0] tile_idle_i,
  input logic                enable_i,
  input logic [NumTiles-1:0] tile_enable_i,
  input logic [NumTiles-1:0] run_now_set_i,
  input logic                pick_valid_o,
  input logic [TileIdW-1:0]  pick_tile_o,
  input logic                pick_ready_i,
  input logic [NumTiles-1:0] due_o,
  input logic [NumTiles-1:0] hold_o,
  input logic [NumTiles-1:0] run_now_pending_o,
  input logic                stopped_o,
  input logic [NumTiles-1:0] grant
);

  logic [NumTiles-1:0] idle_first_q;
  logic [NumTiles-1:0] idle_q;
  logic [NumTiles-1:0] eligible_now;
  logic [NumTiles-1:0] eligible_due;
  logic [NumTiles-1:0] waiting;
  int unsigned         wait_q[NumTiles];
  logic                take;

  logic [NumTiles-1:0] eligible_now_q;
  logic [NumTiles-1:0] eligible_due_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      idle_first_q <= '0;
      idle_q <= '0;
      eligible_now_q <= '0;
      eligible_due_q <= '0;
    end else begin
      idle_first_q <= tile_idle_i;
      idle_q <= idle_first_q;
      eligible_now_q <= eligible_now;
      eligible_due_q <= eligible_due;
    end
  end

  assign eligible_now = idle_q & ~hold_o & run_now_pending_o;
  assign eligible_due = idle_q & ~hold_o & due_o & {NumTiles{enable_i}};
  assign take = pick_valid_o && pick_ready_i;

  for (genvar t = 0; t < NumTiles; t++) begin : g_wait
    assign waiting[t] = due_o[t] && idle_q[t] && tile_enable_i[t] && enable_i && !hold_o[t] &&
                        !stopped_o && (run_now_set_i == '0);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        wait_q[t] <= 0;
      end else if (!waiting[t] || (take && pick_tile_o == TileIdW'(t))) begin
        wait_q[t] <= 0;
      end else if (pick_ready_i) begin
        wait_q[t] <= wait_q[t] + 1;
      end
    end

    PickWaitBound: assert property (@(posedge clk_i) disable iff (!rst_ni)
      wait_q[t] <= Bound);
  end

  PickGrantOne: assert property (@(posedge clk_i) disable iff (!rst_ni)
    $onehot0(grant));
  PickGrantEligible: assert property (@(posedge clk_i) disable iff (!rst_ni)
    (grant & ~(eligible_now | eligible_due)) == '0);
  PickTileRange: assert property (@(posedge clk_i) disable iff (!rst_ni)
    pick_valid_o |-> 32'(pick_tile_o) < NumTiles);
  PickFromReadyUnstopped: assert property (@(posedge clk_i) disable iff (!rst_ni)
    !pick_valid_o ##1 pick_valid_o |-> $past(pick_ready_i) && !$past(stopped_o));
  PickOfEligible: assert property (@(posedge clk_i) disable iff (!rst_ni)
    !pick_valid_o ##1 pick_valid_o |-> ((eligible_now_q | eligible_due_q) >> pick_tile_o) & 1'b1);
  PickRunNowFirst: assert property (@(posedge clk_i) disable iff (!rst_ni)
    !pick_valid_o && (eligible_now != '0) ##1 pick_valid_o |-> (eligible_now_q >> pick_tile_o) & 1'b1);
  PickHeldUntilTaken: assert property (@(posedge clk_i) disable iff (!rst_ni)
    pick_valid_o && !pick_ready_i |=> pick_valid_o && $stable(pick_tile_o));

endmodule

// In the first cycle after reset every tile's ENABLE is low or rising, so the
// overdue-reported flags are cleared at the first edge whatever their reset
// value. The flags are shown from then on.
module cpn_sched_pick_settled
  import cpn_pkg::WordW;
  import cpn_sched_pkg::*;
#(
    parameter int unsigned NumTiles = 16
) (
    input logic clk_i,
    input logic rst_ni,

    input logic [NumTiles-1:0] tile_idle_i,

    input logic                              enable_i,
    input logic [PrescaleW-1:0]              prescale_i,
    input logic [   GraceW-1:0]              grace_i,
    input logic [ NumTiles-1:0]              tile_enable_i,
    input logic [ NumTiles-1:0][PeriodW-1:0] period_i,

    input logic [NumTiles-1:0] run_now_set_i,
    input logic [NumTiles-1:0] hold_clear_i,
    input logic [NumTiles-1:0] overdue_clear_i,
    input logic                stopped_clear_i,
    input logic                counter_clear_i,

    output logic tick_o,

    output logic               pick_valid_o,
    output logic [TileIdW-1:0] pick_tile_o,
    input  logic               pick_ready_i,

    input logic        result_valid_i,
    input run_result_t result_i,

    output logic [NumTiles-1:0] due_o,
    output logic [NumTiles-1:0] overdue_o,
    output logic [NumTiles-1:0] hold_o,
    output logic [NumTiles-1:0] run_now_pending_o,
    output logic                stopped_o,
    output logic                overdue_event_o,
    output logic [CounterW-1:0] overdue_count_o,

    output logic [NumTiles-1:0] overdue_done_o
);

  logic settled_q;

  cpn_sched_pick #(
      .NumTiles(NumTiles)
  ) u_pick (.*);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      settled_q <= 1'b0;
    end else begin
      settled_q <= 1'b1;
    end
  end

  assign overdue_done_o = {NumTiles{settled_q}} & u_pick.overdue_done_q;

endmodule

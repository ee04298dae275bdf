`include "cpn_assert.svh"

// With SyncAssert set the output asserts and releases on clock edges only, so
// a domain sharing its clock with another never changes between edges and its
// reset-to-output paths are timed like data paths.
module cpn_rst_sync #(
  parameter int unsigned Stages = 2,
  parameter bit SyncAssert = 1'b0
) (
  input  logic clk_i,
  input  logic rst_ni,
  output logic rst_no
);

  logic [Stages-1:0] stage_q;

  if (SyncAssert) begin : g_sync_assert
    // a reset synchronizer holds no control state of its own
    always_ff @(posedge clk_i) begin
      stage_q <= {stage_q[Stages-2:0], rst_ni};
    end
  end else begin : g_async_assert
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        stage_q <= '0;
      end else begin
        stage_q <= {stage_q[Stages-2:0], 1'b1};
      end
    end
  end

  assign rst_no = stage_q[Stages-1];

  initial begin
    assert (Stages >= 2)
    else $fatal(1, "cpn_rst_sync needs at least two stages");
  end

endmodule

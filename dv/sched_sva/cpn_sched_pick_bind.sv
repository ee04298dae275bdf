bind cpn_sched_pick cpn_sched_pick_sva #(
  .NumTiles(NumTiles)
) u_pick_sva (
  .clk_i            (clk_i),
  .rst_ni           (rst_ni),
  .tile_idle_i      (tile_idle_i),
  .enable_i         (enable_i),
  .tile_enable_i    (tile_enable_i),
  .run_now_set_i    (run_now_set_i),
  .pick_valid_o     (pick_valid_o),
  .pick_tile_o      (pick_tile_o),
  .pick_ready_i     (pick_ready_i),
  .due_o            (due_o),
  .hold_o           (hold_o),
  .run_now_pending_o(run_now_pending_o),
  .stopped_o        (stopped_o),
  .grant            (grant)
);

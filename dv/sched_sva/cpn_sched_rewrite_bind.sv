bind cpn_sched_rewrite cpn_sched_rewrite_sva u_rewrite_sva (
  .clk_i       (clk_i),
  .rst_ni      (rst_ni),
  .start_i     (start_i),
  .tile_i      (tile_i),
  .cmd_valid_i (cmd_valid_i),
  .cmd_i       (cmd_i),
  .cmd_ready_o (cmd_ready_o),
  .word_valid_i(word_valid_i),
  .word_i      (word_i),
  .word_ready_o(word_ready_o),
  .out_data_o  (out_data_o),
  .out_valid_o (out_valid_o),
  .out_ready_i (out_ready_i)
);

// NumCores is taken because the regression runner may pass it, and is unused
module tb_sched_dma_w32 #(
  parameter int unsigned NumCores = 1
);

  sched_dma_bench #(
    .AxiDataW(32)
  ) u_bench ();

endmodule

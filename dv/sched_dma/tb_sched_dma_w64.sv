// NumCores is taken because the regression runner may pass it, and is unused
module tb_sched_dma_w64 #(
  parameter int unsigned NumCores = 1
);

  sched_dma_bench #(
    .AxiDataW(64)
  ) u_bench ();

endmodule

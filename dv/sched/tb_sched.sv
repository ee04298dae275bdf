module tb_sched #(
  parameter int unsigned NumCores = 4
) ();

  // one bench per flash width, the one named by +axi runs
  sched_bench #(
    .NumTiles(NumCores),
    .AxiDataW(64)
  ) u_axi64 ();

  sched_bench #(
    .NumTiles(NumCores),
    .AxiDataW(32)
  ) u_axi32 ();

endmodule

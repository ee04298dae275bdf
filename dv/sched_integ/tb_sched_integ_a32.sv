module tb_sched_integ_a32 #(
  parameter int unsigned NumCores = 4
);

  tb_sched_integ #(
    .NumCores(NumCores),
    .AxiDataW(32)
  ) u_bench ();

endmodule

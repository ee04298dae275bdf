bind cpn_sched_dma cpn_sched_dma_sva #(
  .AxiDataW(AxiDataW)
) u_dma_sva (.*);

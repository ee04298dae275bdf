+incdir+rtl/include
--timescale 1ns/1ps

rtl/pkg/cpn_pkg.sv
rtl/sched/cpn_sched_pkg.sv
rtl/sched/cpn_sched_dma.sv

dv/sched_dma/sched_dma_tb_pkg.sv
dv/sched_dma/sched_dma_axi_slave.sv
dv/sched_dma/sched_dma_bench.sv
dv/sched_dma/tb_sched_dma_w32.sv
dv/sched_dma/tb_sched_dma_w64.sv

dv/sched_sva/cpn_sched_dma_sva.sv
dv/sched_sva/cpn_sched_dma_bind.sv

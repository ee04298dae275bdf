+incdir+rtl/include
--timescale 1ns/1ps

rtl/pkg/cpn_pkg.sv
rtl/sched/cpn_sched_pkg.sv
rtl/bus/cpn_crc32.sv
rtl/sched/cpn_sched_return.sv

dv/sched_dma/tb_sched_return.sv

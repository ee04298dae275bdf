+incdir+rtl/include
--timescale 1ns/1ps

rtl/pkg/cpn_pkg.sv
rtl/sched/cpn_sched_pkg.sv

rtl/common/cpn_skid.sv
rtl/bus/cpn_crc32.sv
rtl/sched/cpn_sched_rewrite.sv

dv/common/cpn_prng_pkg.sv
dv/sched_rewrite/sched_rewrite_tb_pkg.sv
dv/sched_rewrite/tb_sched_rewrite.sv

formal/cpn_sched_rewrite_formal_framer.sv
dv/sched_sva/cpn_sched_rewrite_sva.sv
dv/sched_sva/cpn_sched_rewrite_bind.sv

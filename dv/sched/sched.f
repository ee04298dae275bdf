-f rtl/sched/cpn_sched.f
+incdir+dv/sched
--timescale 1ns/1ps

dv/common/cpn_prng_pkg.sv
dv/sched/cpn_sched_model_pkg.sv
dv/sched/sched_if.sv
dv/sched/sched_env_pkg.sv
dv/sched/sched_bench.sv
dv/sched/tb_sched.sv

dv/sched_sva/cpn_sched_pick_sva.sv
dv/sched_sva/cpn_sched_pick_bind.sv

-f rtl/sched/cpn_sched.f
+incdir+dv/sched_integ

rtl/core/cpn_ring_table_pkg.sv
dv/model/cpn_model_pkg.sv
dv/sched_integ/sched_integ_pkg.sv
dv/sched_integ/sched_integ_flash.sv
dv/sched_integ/tb_sched_rate.sv

-f rtl/cpn.f
+incdir+dv/tb
+incdir+dv/sched_integ

// scheduler, beside the network's copy of the shared units
rtl/sched/cpn_sched_pkg.sv
rtl/sched/cpn_sched_regs.sv
rtl/sched/cpn_sched_pick.sv
rtl/sched/cpn_sched_apb.sv
rtl/sched/cpn_sched_dma.sv
rtl/sched/cpn_sched_rewrite.sv
rtl/sched/cpn_sched_return.sv
rtl/sched/cpn_sched_cmd.sv
rtl/sched/cpn_sched_top.sv

// network models and checks
dv/tile/tile_capture.sv
dv/model/cpn_model_pkg.sv
dv/tb/cpn_tb_pkg.sv
dv/tb/tb_tile.sv
dv/tb/tb_checks.sv

// bench
dv/sched_integ/sched_integ_pkg.sv
dv/sched_integ/sched_integ_flash.sv
dv/sched_integ/sched_integ_apb_arb.sv
dv/sched_integ/tb_sched_integ.sv
dv/sched_integ/tb_sched_integ_a32.sv

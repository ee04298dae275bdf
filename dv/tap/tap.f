-f rtl/cpn.f
+incdir+dv/tap
--timescale 1ns/1ps

dv/common/apb_master_pkg.sv
dv/common/apb_master.sv
dv/common/reg_model_pkg.sv
dv/common/tb_harness.sv
dv/tap/tap_tb_pkg.sv
dv/tap/tb_tap.sv

-f rtl/cpn.f
+incdir+dv/apb
--timescale 1ns/1ps

dv/common/apb_master_pkg.sv
dv/common/apb_master.sv
dv/common/reg_model_pkg.sv
dv/common/tb_harness.sv
dv/apb/apb_tb_pkg.sv
dv/apb/tb_apb.sv

-f rtl/cpn.f
+incdir+dv/tap
--timescale 1ns/1ps

dv/common/apb_master_pkg.sv
dv/common/apb_master.sv
dv/tap/tap_tb_pkg.sv
dv/tap/tb_tap.sv

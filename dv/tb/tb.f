-f rtl/cpn.f
+incdir+dv/tb
dv/tile/tile_capture.sv
dv/model/cpn_model_pkg.sv
dv/tb/cpn_tb_pkg.sv
dv/tb/tb_if.sv
dv/tb/tb_test_pkg.sv
dv/tb/tb_tile.sv
dv/tb/tb_checks.sv
dv/tb/tb_fault.sv
dv/checks/xdomain_edge_check.sv
dv/tb/tb_top.sv
dv/tb/tb_cover.sv

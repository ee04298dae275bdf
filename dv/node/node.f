+incdir+rtl/include
+incdir+dv/node
--timescale 1ns/1ps

rtl/pkg/cpn_pkg.sv
rtl/node/cpn_node_pkg.sv

rtl/common/cpn_sync.sv
rtl/common/cpn_rst_sync.sv
rtl/common/cpn_skid.sv
rtl/common/cpn_fifo.sv

rtl/node/cpn_node_epoch.sv
rtl/node/cpn_node_extract.sv
rtl/node/cpn_node_insert.sv
rtl/node/cpn_node.sv

dv/common/cpn_prng_pkg.sv
dv/node/node_tb_pkg.sv
dv/node/node_bench.sv
dv/node/tb_node.sv

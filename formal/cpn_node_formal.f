+incdir+rtl/include
rtl/pkg/cpn_pkg.sv
rtl/node/cpn_node_pkg.sv
rtl/common/cpn_skid.sv
rtl/common/cpn_fifo.sv
rtl/node/cpn_node_epoch.sv
rtl/node/cpn_node_extract.sv
rtl/node/cpn_node_insert.sv
rtl/node/cpn_node.sv
formal/cpn_node_formal.sv
formal/cpn_node_formal_tb.sv

+incdir+rtl/include
rtl/pkg/cpn_pkg.sv
rtl/node/cpn_node_pkg.sv
rtl/node/cpn_node_insert.sv
formal/cpn_node_insert_formal.sv
formal/cpn_node_insert_formal_tb.sv

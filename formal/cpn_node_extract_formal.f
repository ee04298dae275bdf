+incdir+rtl/include
rtl/pkg/cpn_pkg.sv
rtl/node/cpn_node_pkg.sv
rtl/node/cpn_node_extract.sv
formal/cpn_node_extract_formal.sv
formal/cpn_node_extract_formal_tb.sv

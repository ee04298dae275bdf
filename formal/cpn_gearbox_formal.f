+incdir+rtl/include
rtl/pkg/cpn_pkg.sv
rtl/bus/cpn_gearbox.sv
formal/cpn_gearbox_formal.sv
formal/cpn_gearbox_formal_tb.sv

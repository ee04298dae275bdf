+incdir+rtl/include
rtl/pkg/cpn_pkg.sv
rtl/core/cpn_owner.sv
formal/cpn_owner_formal.sv
formal/cpn_owner_formal_tb.sv

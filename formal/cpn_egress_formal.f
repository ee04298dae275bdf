+incdir+rtl/include
rtl/pkg/cpn_pkg.sv
rtl/common/cpn_skid.sv
rtl/bus/cpn_crc32.sv
rtl/bus/cpn_egress.sv
formal/cpn_egress_formal.sv
formal/cpn_egress_formal_tb.sv

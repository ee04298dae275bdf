+incdir+rtl/include
rtl/common/cpn_skid.sv
formal/cpn_skid_formal.sv
formal/cpn_skid_formal_tb.sv

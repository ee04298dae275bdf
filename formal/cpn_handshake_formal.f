+incdir+rtl/include
rtl/pkg/cpn_pkg.sv
rtl/common/cpn_sync.sv
rtl/tile/cpn_handshake.sv
formal/cpn_handshake_formal.sv
formal/cpn_handshake_formal_tb.sv

+incdir+rtl/include
rtl/pkg/cpn_pkg.sv
rtl/common/cpn_sync.sv
rtl/common/cpn_rst_sync.sv
rtl/tile/cpn_handshake.sv
rtl/tile/cpn_tile_ctl.sv
rtl/core/cpn_seq.sv
formal/cpn_tile_ctl_formal.sv
formal/cpn_tile_ctl_formal_tb.sv

+incdir+rtl/include
--timescale 1ns/1ps

rtl/pkg/cpn_pkg.sv

rtl/common/cpn_sync.sv
rtl/tile/cpn_handshake.sv
rtl/tile/cpn_tile_ctl.sv

dv/tile/tb_tile_ctl.sv

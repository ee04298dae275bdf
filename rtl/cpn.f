+incdir+rtl/include

// packages
rtl/pkg/cpn_pkg.sv
rtl/core/cpn_ring_table_pkg.sv
rtl/node/cpn_node_pkg.sv
rtl/regs/cpn_reg_pkg.sv
rtl/tap/cpn_tap_pkg.sv

// wrappers
rtl/common/cpn_sync.sv
rtl/common/cpn_rst_sync.sv
rtl/common/cpn_skid.sv
rtl/common/cpn_fifo.sv
rtl/common/cpn_cross_status.sv
rtl/common/cpn_cross_responder.sv

// bus port
rtl/bus/cpn_crc32.sv
rtl/bus/cpn_gearbox.sv
rtl/bus/cpn_framer.sv
rtl/bus/cpn_cfg_check.sv
rtl/bus/cpn_launch.sv
rtl/bus/cpn_ingress.sv
rtl/bus/cpn_egress.sv

// node
rtl/node/cpn_node_epoch.sv
rtl/node/cpn_node_extract.sv
rtl/node/cpn_node_insert.sv
rtl/node/cpn_node.sv

// core slice
rtl/core/cpn_phase_shifter.sv
rtl/core/cpn_decomp.sv
rtl/core/cpn_compactor.sv
rtl/core/cpn_seq.sv
rtl/core/cpn_misr.sv
rtl/core/cpn_diag.sv
rtl/core/cpn_owner.sv
rtl/core/cpn_lbist_ctl.sv
rtl/core/cpn_core_slice.sv

// tile control
rtl/tile/cpn_handshake.sv
rtl/tile/cpn_tile_ctl.sv

// registers
rtl/regs/cpn_apb_if.sv
rtl/regs/cpn_reg_arb.sv
rtl/regs/cpn_reg_core.sv
rtl/regs/cpn_reg_stage.sv
rtl/regs/cpn_regs.sv

// tap
rtl/tap/cpn_tap_fsm.sv
rtl/tap/cpn_tap_if.sv
rtl/tap/cpn_tap.sv

// top
rtl/top/cpn_top.sv

+incdir+rtl/include

// packages
rtl/pkg/cpn_pkg.sv
rtl/sched/cpn_sched_pkg.sv

// shared units
rtl/common/cpn_sync.sv
rtl/common/cpn_rst_sync.sv
rtl/common/cpn_skid.sv
rtl/common/cpn_fifo.sv
rtl/bus/cpn_crc32.sv

// scheduler
rtl/sched/cpn_sched_regs.sv
rtl/sched/cpn_sched_pick.sv
rtl/sched/cpn_sched_apb.sv
rtl/sched/cpn_sched_dma.sv
rtl/sched/cpn_sched_rewrite.sv
rtl/sched/cpn_sched_return.sv
rtl/sched/cpn_sched_cmd.sv
rtl/sched/cpn_sched_top.sv

`verilator_config

// A reset synchronizer shifts its stage vector on the clock while the last
// stage resets its domain, so each one is reported under that vector, and so
// is every other read of its output on a clock. The bus and TAP resets are
// read on a clock only by the assertion macros, which disable every property
// while the reset is low.
lint_off -rule SYNCASYNCNET -file "*rtl/common/cpn_rst_sync.sv" -match "*'cpn_top.u_rst_bus.stage_q'*"
lint_off -rule SYNCASYNCNET -file "*rtl/common/cpn_rst_sync.sv" -match "*'cpn_top.u_tap.u_trst_sync.stage_q'*"

// The tile port reset is read on a clock only by the assertion macros.
lint_off -rule SYNCASYNCNET -file "*rtl/common/cpn_rst_sync.sv" -match "*'cpn_top.u_rst_tile_port.stage_q'*"

// The tile-control reset is read on a clock by the assertion macros and as
// the load enable of the handshake's port request, whose flop is cleared by
// the tile port reset. Both resets assert and release on clk_i edges, so the
// enable is an ordinary timed data path.
lint_off -rule SYNCASYNCNET -file "*rtl/common/cpn_rst_sync.sv" -match "*'cpn_top.u_rst_tile.stage_q'*"

// The APB front end clears its flops on presetn_i directly, and only the
// assertion macros read it on pclk_i.
lint_off -rule SYNCASYNCNET -file "*rtl/top/cpn_top.sv" -match "*'presetn_i'*"

// The scheduler's synchronized reset is named after rready_o, which the read
// DMA drives from it. Only the assertion macros are reported, and the DMA
// flops that take a read beat are cleared by the same reset.
lint_off -rule SYNCASYNCNET -file "*rtl/sched/cpn_sched_top.sv" -match "*'rready_o'*"

// The packages hold the constants shared by every unit and by the
// testbench, and a build that leaves out a unit leaves some unused.
lint_off -rule UNUSEDPARAM -file "*rtl/*/*_pkg.sv"

// An output that the parent does not use is connected by name to nothing,
// so the instance shows that it is left open on purpose.
lint_off -rule PINCONNECTEMPTY

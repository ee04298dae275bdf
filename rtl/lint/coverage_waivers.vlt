`verilator_config

// The blocks below are bookkeeping for concurrent assertions only. They sit
// under `ifndef SYNTHESIS, are never built into the netlist, and their
// branches follow the design's own state, so they are left out of the line
// and branch figure.

// node: shift words owed by the sequencer and the stage B wait limit
coverage_off -file "*rtl/node/cpn_node.sv" -lines 260-343

// APB crossing: the edge after a reset pulse between two pclk edges
coverage_off -file "*rtl/regs/cpn_apb_if.sv" -lines 335-347

// core slice: settle counts and owed responses of the port checks
coverage_off -file "*rtl/core/cpn_core_slice.sv" -lines 378-410

// These functions only compute constant matrices for a localparam. The
// compiler evaluates them at elaboration, so their statements never run.
coverage_off -file "*rtl/bus/cpn_crc32.sv" -lines 13-24
coverage_off -file "*rtl/pkg/cpn_pkg.sv" -lines 235-245

// The default items below belong to case statements that list every value
// of their state enum. The state is reset to a listed value and only ever
// loaded with listed values, so the default can never be selected.
coverage_off -file "*rtl/core/cpn_owner.sv" -lines 52-54
coverage_off -file "*rtl/core/cpn_seq.sv" -lines 184-187
coverage_off -file "*rtl/tap/cpn_tap_fsm.sv" -lines 34-34
coverage_off -file "*rtl/tap/cpn_tap_if.sv" -lines 279-281

`verilator_config

// The assertion macros disable every property while rst_ni is low, so a
// reset that is asynchronous in the logic is also sampled by the property
// clock. The reset is not flopped as data.
lint_off -rule SYNCASYNCNET

// The packages hold the constants shared by every unit and by the
// testbench, and a build that leaves out a unit leaves some unused.
lint_off -rule UNUSEDPARAM -file "*rtl/*/*_pkg.sv"

// An output that the parent does not use is connected by name to nothing,
// so the instance shows that it is left open on purpose.
lint_off -rule PINCONNECTEMPTY

# sign-off figures for read_reports.py, one NAME VALUE line each
set signoff [open $::env(REPORTS_DIR)/signoff.txt w]

# timing at every corner
foreach corner $::env(CORNERS) {
  puts $signoff [format "setup_worst_slack_ps %s %.1f" $corner [worst_slack -corner $corner -max]]
  puts $signoff [format "setup_total_negative_ps %s %.1f" $corner \
    [total_negative_slack -corner $corner -max]]
  puts $signoff [format "hold_worst_slack_ps %s %.1f" $corner [worst_slack -corner $corner -min]]
  puts $signoff [format "hold_total_negative_ps %s %.1f" $corner \
    [total_negative_slack -corner $corner -min]]
}

# cells, with fill, decap and tap cells counted apart
set logic 0
set physical 0
foreach inst [[ord::get_db_block] getInsts] {
  set master [[$inst getMaster] getName]
  if {[regexp {^(FILLER|DECAP|TAPCELL)} $master]} {
    incr physical
  } else {
    incr logic
  }
}
puts $signoff "cells $logic"
puts $signoff "physical_cells $physical"

# A signal net with two or more pins and no wire is unrouted.
set signal_nets 0
set unrouted 0
foreach net [[ord::get_db_block] getNets] {
  if {[$net isSpecial] || [$net getSigType] in {POWER GROUND}} {
    continue
  }
  set pins [expr {[llength [$net getITerms]] + [llength [$net getBTerms]]}]
  if {$pins < 2} {
    continue
  }
  incr signal_nets
  if {[$net getWire] eq "NULL"} {
    incr unrouted
  }
}
puts $signoff "signal_nets $signal_nets"
puts $signoff "unrouted_nets $unrouted"
close $signoff

# the routed netlist without fill, decap and tap cells, for the equivalence check
write_verilog -remove_cells {TAPCELL* FILLER* DECAP*} $::env(RESULTS_DIR)/6_final_logic.v

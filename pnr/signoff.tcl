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
# Every port but the clocks must start or end a timed path at both the
# maximum and the minimum delay, which it does only with both delays set.
# The design's config names the clock ports and the ports that are untimed
# on purpose, and those are counted apart.
foreach name {SIGNOFF_CLOCK_PORTS SIGNOFF_UNTIMED_PORTS} {
  if {![info exists ::env($name)]} {
    error "signoff.tcl: $name is not set by the design's config"
  }
}
set clock_ports $::env(SIGNOFF_CLOCK_PORTS)
set untimed_ports $::env(SIGNOFF_UNTIMED_PORTS)
set ports 0
set untimed 0
set no_max 0
set no_min 0
foreach {side group} [list -from [all_inputs] -to [all_outputs]] {
  foreach port $group {
    set name [get_full_name $port]
    if {$name in $clock_ports} {
      continue
    }
    set listed 0
    foreach pattern $untimed_ports {
      if {[string match $pattern $name]} {
        set listed 1
      }
    }
    if {$listed} {
      incr untimed
      continue
    }
    incr ports
    if {[llength [find_timing_paths $side $port -path_delay max]] == 0} {
      puts "port without a timed maximum delay: $name"
      incr no_max
    }
    if {[llength [find_timing_paths $side $port -path_delay min]] == 0} {
      puts "port without a timed minimum delay: $name"
      incr no_min
    }
  }
}
puts $signoff "ports $ports"
puts $signoff "ports_untimed $untimed"
puts $signoff "ports_without_max_delay $no_max"
puts $signoff "ports_without_min_delay $no_min"
close $signoff

# the routed netlist without fill, decap and tap cells, for the equivalence check
write_verilog -remove_cells {TAPCELL* FILLER* DECAP*} $::env(RESULTS_DIR)/6_final_logic.v

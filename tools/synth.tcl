# arguments as NAME=VALUE words
set options [dict create top {} list {} sdc {} out {} param {} lib {} dont_use {} reset {} threads 1 \
  stages {}]
foreach word $argv {
  set split [string first = $word]
  if {$split < 1} {
    error "argument '$word' is not NAME=VALUE"
  }
  set key [string range $word 0 [expr {$split - 1}]]
  set value [string range $word [expr {$split + 1}] end]
  if {![dict exists $options $key]} {
    error "unknown argument '$key'"
  }
  if {$key in {param lib dont_use reset}} {
    dict lappend options $key $value
  } else {
    dict set options $key $value
  }
}
foreach key {top list sdc out lib} {
  if {[dict get $options $key] eq {}} {
    error "argument '$key' is missing"
  }
}
set out [dict get $options out]
file mkdir $out

# file list: sources, +incdir+ folders and // comments
proc read_file_list {path} {
  set sources {}
  set includes {}
  set channel [open $path r]
  while {[gets $channel line] >= 0} {
    regsub {//.*$} $line {} line
    foreach word [split [string trim $line]] {
      if {$word eq {}} {
        continue
      }
      if {[string match +incdir+* $word]} {
        foreach folder [split [string range $word 8 end] +] {
          if {$folder ne {}} {
            lappend includes $folder
          }
        }
      } elseif {[string match -* $word] || [string match +* $word]} {
        close $channel
        error "file list $path: option '$word' is not handled"
      } else {
        lappend sources $word
      }
    }
  }
  close $channel
  return [list $sources $includes]
}

lassign [read_file_list [dict get $options list]] sources includes
if {[llength $sources] == 0} {
  error "file list [dict get $options list] names no source"
}

# libraries and design
set_thread_count [dict get $options threads]
read_liberty {*}[dict get $options lib]
foreach pattern [dict get $options dont_use] {
  set_dont_use [get_lib_cells $pattern]
}

set read_args [list -top [dict get $options top]]
foreach folder $includes {
  lappend read_args -include $folder
}
foreach param [dict get $options param] {
  lappend read_args -parameter $param
}
read_rtl {*}$read_args {*}$sources
set_design_rules -same_polarity
if {[llength [dict get $options reset]] > 0} {
  set_reset_inputs [dict get $options reset]
}
link_design [dict get $options top]
read_sdc [dict get $options sdc]

# inner stages of the build, as hints for eqcheck
if {[dict get $options stages] ne {}} {
  synthesize -stages [dict get $options stages]
} else {
  synthesize
}
write_netlist $out/[dict get $options top].v

# unit of each timing endpoint, by instance path or by port name
proc unit_of {name} {
  if {[regexp {^g_core\[[0-9]+\]\.u_slice\.u_node\.} $name]} {
    return node
  }
  if {[regexp {^g_core\[[0-9]+\]\.u_slice\.} $name]} {
    return core_slice
  }
  if {[regexp {^g_core\[[0-9]+\]\.u_tile_ctl\.} $name]} {
    return tile_control
  }
  if {[regexp {^u_(ingress|egress)\.} $name]} {
    return bus_port
  }
  if {[regexp {^u_(regs|apb_if|tap)[._]} $name]} {
    return registers
  }
  if {[regexp {^(in_ready_o|out_data_o|out_valid_o)} $name]} {
    return bus_port
  }
  if {[regexp {^(scan_in_o|scan_en_o|shift_o)} $name]} {
    return core_slice
  }
  if {[regexp {^(occ_req_o|drain_req_o|iso_req_o|tile_rst_req_o)} $name]} {
    return tile_control
  }
  if {[regexp {^(prdata_o|pready_o|pslverr_o|tdo_o|irq_o)} $name]} {
    return registers
  }
  return top
}

set units {bus_port node core_slice tile_control registers top}
foreach unit $units {
  set count($unit) 0
  set failing($unit) 0
  set worst($unit) 1e30
  set worst_pin($unit) {}
  set ends($unit) {}
}

# Paths through a set or reset pin are counted at the data pin where they end,
# since the slack of a pin is that of the worst path through it.
set async_pins [dict create]
foreach pin [all_registers -async_pins] {
  dict set async_pins [get_full_name $pin] 1
}

set untimed 0
set untimed_names {}
foreach pin [concat [all_registers -data_pins] [all_outputs]] {
  if {[dict exists $async_pins [get_full_name $pin]]} {
    continue
  }
  set slack [get_property $pin slack_max]
  if {$slack >= 1e29} {
    incr untimed
    lappend untimed_names [get_full_name $pin]
    continue
  }
  set name [get_full_name $pin]
  set unit [unit_of $name]
  incr count($unit)
  if {$slack < 0} {
    incr failing($unit)
  }
  if {$slack < $worst($unit)} {
    set worst($unit) $slack
    set worst_pin($unit) $pin
  }
  lappend ends($unit) [list $slack $name]
}

# summary
set cells [get_cells *]
set area 0.0
foreach cell $cells {
  set area [expr {$area + [get_property $cell area]}]
}
set total_failing 0
foreach unit $units {
  incr total_failing $failing($unit)
}

set summary [open $out/summary.txt w]
puts $summary [format "%-28s %s" top [dict get $options top]]
puts $summary [format "%-28s %s" parameters [join [dict get $options param] " "]]
foreach clock [all_clocks] {
  puts $summary [format "%-28s %s" "period_ps [get_name $clock]" [get_property $clock period]]
}
puts $summary [format "%-28s %d" cells [llength $cells]]
puts $summary [format "%-28s %d" registers [llength [all_registers -cells]]]
puts $summary [format "%-28s %.1f" area_um2 $area]
puts $summary [format "%-28s %.1f" worst_setup_slack_ps [worst_slack -max]]
puts $summary [format "%-28s %.1f" total_negative_slack_ps [total_negative_slack -max]]
puts $summary [format "%-28s %d" failing_endpoints $total_failing]
puts $summary [format "%-28s %d" untimed_endpoints $untimed]
close $summary

# slack by unit, with the worst ends of each
set table [open $out/units.txt w]
puts $table [format "%-14s %9s %9s %12s  %s" unit endpoints failing worst_ps worst_endpoint]
foreach unit $units {
  if {$count($unit) == 0} {
    puts $table [format "%-14s %9d %9s %12s  %s" $unit 0 - - -]
    continue
  }
  puts $table [format "%-14s %9d %9d %12.1f  %s" $unit $count($unit) $failing($unit) \
    $worst($unit) [get_full_name $worst_pin($unit)]]
}
puts $table ""
foreach unit $units {
  if {$count($unit) == 0} {
    continue
  }
  puts $table "worst ends, $unit"
  foreach end [lrange [lsort -real -index 0 $ends($unit)] 0 9] {
    puts $table [format "  %10.1f  %s" {*}$end]
  }
}
puts $table ""
puts $table "untimed ends"
foreach name [lsort $untimed_names] {
  puts $table "  $name"
}
close $table

# paths of the design that the budgets name, by the registers that start or end them
set named_paths {
  {ring_ready     {*skid.spare_valid_q*} {}}
  {extract_barrel {} {*u_extract.a2_bits_q* *u_extract.store_q*}}
  {insert_barrel  {} {*u_insert.b2_bits_q* *u_node.u_out_skid.main_q* *u_node.u_out_skid.spare_q*}}
  {crc            {} {u_ingress.crc_q* u_egress.crc_q*}}
  {register_read  {} {u_regs.rsp_q*}}
  {decompressor   {} {*u_decomp.ring_q* *u_decomp.chains_q*}}
}

set register_names {}
foreach cell [all_registers -cells] {
  lappend register_names [list [get_full_name $cell] $cell]
}

proc matching_registers {patterns} {
  global register_names
  set cells {}
  foreach entry $register_names {
    lassign $entry name cell
    foreach pattern $patterns {
      if {[string match $pattern $name]} {
        lappend cells $cell
        break
      }
    }
  }
  return $cells
}

set named [open $out/named_paths.txt w]
puts $named [format "%-16s %9s %12s  %s" path registers worst_ps worst_pin]
set named_reports {}
foreach entry $named_paths {
  lassign $entry label from_patterns to_patterns
  if {[llength $from_patterns] > 0} {
    set cells [matching_registers $from_patterns]
    set direction output
  } else {
    set cells [matching_registers $to_patterns]
    set direction input
  }
  set group_worst 1e30
  set group_pin {}
  foreach cell $cells {
    foreach pin [get_pins -of_objects $cell -filter "direction == $direction"] {
      if {[dict exists $async_pins [get_full_name $pin]]} {
        continue
      }
      set slack [get_property $pin slack_max]
      if {$slack < $group_worst} {
        set group_worst $slack
        set group_pin [get_full_name $pin]
      }
    }
  }
  if {[llength $cells] == 0} {
    puts $named [format "%-16s %9d %12s  %s" $label 0 none -]
    continue
  }
  puts $named [format "%-16s %9d %12.1f  %s" $label [llength $cells] $group_worst $group_pin]
  if {$direction eq "output"} {
    lappend named_reports [list $label -from $cells]
  } else {
    lappend named_reports [list $label -to $cells]
  }
}
close $named

# reports
puts "== results"
report_results
puts ""
puts "== estimate of the layout"
report_estimate -path_count 5
puts ""
puts "== worst paths"
report_checks -path_count 10
foreach unit $units {
  if {$count($unit) == 0} {
    continue
  }
  puts ""
  puts "== worst path, $unit"
  report_checks -to $worst_pin($unit)
}
foreach entry $named_reports {
  lassign $entry label option cells
  puts ""
  puts "== worst path, $label"
  report_checks $option $cells
}

# words between the clocks, under their max-delay limit
foreach launch [all_clocks] {
  foreach capture [all_clocks] {
    if {[get_name $launch] eq [get_name $capture]} {
      continue
    }
    puts ""
    puts "== crossing paths, [get_name $launch] to [get_name $capture]"
    report_checks -from $launch -to $capture -path_count 5 -format end
    report_checks -from $launch -to $capture
  }
}
puts ""
puts "== cells"
report_cell_usage -flat

# Reset pins timed as once their nets are buffered, which synthesis assumes of
# wide nets. Recovery and removal stay cut by the first reading.
set ::env(TIME_RESET_PINS) 1
read_sdc [dict get $options sdc]

set reset_worst 1e30
set reset_timed 0
foreach pin [all_registers -async_pins] {
  set slack [get_property $pin slack_max]
  if {$slack < 1e29} {
    incr reset_timed
    if {$slack < $reset_worst} {
      set reset_worst $slack
    }
  }
}

set summary [open $out/summary.txt a]
puts $summary [format "%-28s %d" reset_pins_on_timed_paths $reset_timed]
if {$reset_timed > 0} {
  puts $summary [format "%-28s %.1f" reset_to_output_slack_ps $reset_worst]
} else {
  puts $summary [format "%-28s %s" reset_to_output_slack_ps none]
}
close $summary

puts ""
puts "== worst paths through set and reset pins"
report_checks -through [all_registers -async_pins] -path_count 5

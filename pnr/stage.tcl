source $::env(PLATFORM_DIR)/liberty_suppressions.tcl

# Paths through set and reset pins are timed once the design is placed. The
# setting is not kept in a written constraint file, so it is made here for
# every stage that loads a floorplan or a later layout. This file is sourced
# a few calls below load_design, whose first argument names the layout.
for {set level [info level]} {$level > 0} {incr level -1} {
  set call [info level $level]
  if {[lindex $call 0] eq "load_design"} {
    if {![string match 1_* [lindex $call 1]]} {
      set ::sta_preset_clear_arcs_enabled 1
      puts "stage.tcl: paths through set and reset pins timed for [lindex $call 1]"
    }
    break
  }
}

source $::env(PLATFORM_DIR)/liberty_suppressions.tcl

# Paths through set and reset pins are timed once the design is placed. The
# setting is not kept in a written constraint file, so it is made here for
# every stage that loads a floorplan or a later layout.
if {[info exists design_file] && ![string match 1_* $design_file]} {
  set ::sta_preset_clear_arcs_enabled 1
}

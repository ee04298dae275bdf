# Clocks are in ps, the time unit of the ASAP7 libraries. pclk_i and tck_i
# are timed at the fastest the interface allows, pclk_i at the clk_i
# frequency and tck_i at a quarter of it.
set bus_period 2500
set apb_period 2500
set tap_period 10000

create_clock -name clk_i -period $bus_period [get_ports clk_i]
create_clock -name pclk_i -period $apb_period [get_ports pclk_i]
create_clock -name tck_i -period $tap_period [get_ports tck_i]

# port groups
set bus_inputs [get_ports {in_data_i[*] in_valid_i out_ready_i scan_out_i[*]}]
set bus_outputs [get_ports {in_ready_o out_data_o[*] out_valid_o scan_in_o[*] scan_en_o[*] shift_o[*] occ_req_o[*] drain_req_o[*] iso_req_o[*] tile_rst_req_o[*] irq_o}]
set ack_inputs [get_ports {occ_ack_i[*] drain_ack_i[*] iso_ack_i[*] tile_rst_ack_i[*]}]
set apb_inputs [get_ports {psel_i penable_i pwrite_i paddr_i[*] pwdata_i[*]}]
set apb_outputs [get_ports {prdata_o[*] pready_o pslverr_o}]
set tap_inputs [get_ports {tms_i tdi_i}]
set tap_outputs [get_ports tdo_o]
set reset_inputs [get_ports {rst_ni tile_ctl_rst_ni presetn_i trst_ni}]

# port delays, a fifth of the period at most and a small floor for hold
set_input_delay -max [expr {0.2 * $bus_period}] -clock clk_i $bus_inputs
set_input_delay -min 50 -clock clk_i $bus_inputs
set_output_delay -max [expr {0.2 * $bus_period}] -clock clk_i $bus_outputs
set_output_delay -min 0 -clock clk_i $bus_outputs

set_input_delay -max [expr {0.2 * $bus_period}] -clock clk_i $ack_inputs
set_input_delay -min 50 -clock clk_i $ack_inputs

set_input_delay -max [expr {0.2 * $apb_period}] -clock pclk_i $apb_inputs
set_input_delay -min 200 -clock pclk_i $apb_inputs
set_output_delay -max [expr {0.2 * $apb_period}] -clock pclk_i $apb_outputs
set_output_delay -min 0 -clock pclk_i $apb_outputs

set_input_delay -max [expr {0.2 * $tap_period}] -clock tck_i $tap_inputs
set_input_delay -min 500 -clock tck_i $tap_inputs
set_output_delay -max [expr {0.2 * $tap_period}] -clock tck_i $tap_outputs
set_output_delay -min 0 -clock tck_i $tap_outputs

# port drive, and loads in fF
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y \
  [concat $bus_inputs $ack_inputs $apb_inputs $tap_inputs $reset_inputs]
set_load 2 [all_outputs]

# The acknowledges come from the tile's own controllers, asynchronous to
# clk_i, and each enters a two-flop synchronizer. Their delays above are kept
# so that every data port has one.
set_false_path -from $ack_inputs

# rst_ni and tile_ctl_rst_ni enter the data pins of reset synchronizers on
# clk_i, and trst_ni the reset pins of one on tck_i, so their paths are cut.
# presetn_i clears the APB front end directly and is released on pclk_i.
set_input_delay -max [expr {0.2 * $bus_period}] -clock clk_i [get_ports {rst_ni tile_ctl_rst_ni}]
set_input_delay -min 50 -clock clk_i [get_ports {rst_ni tile_ctl_rst_ni}]
set_input_delay -max [expr {0.2 * $apb_period}] -clock pclk_i [get_ports presetn_i]
set_input_delay -min 200 -clock pclk_i [get_ports presetn_i]
set_input_delay -max [expr {0.2 * $tap_period}] -clock tck_i [get_ports trst_ni]
set_input_delay -min 500 -clock tck_i [get_ports trst_ni]
set_false_path -from [get_ports {rst_ni tile_ctl_rst_ni trst_ni}]

# crossings between the clocks
# Each crossing is a handshake bit through a synchronizer of two flops, with
# a word beside it that is written only while the bit is low and read only
# once the bit has passed the synchronizer, at least two periods of the
# capturing clock after the word was launched. The word is held to one
# period of the capturing clock as a data path without clock latency, which
# leaves half the settling time as margin. Only the synchronizer inputs are
# cut. Hold is not checked between the clocks, whose edges have no fixed
# relation.
set clock_periods [dict create clk_i $bus_period pclk_i $apb_period tck_i $tap_period]

set reset_pin_names [dict create]
foreach pin [all_registers -async_pins] {
  dict set reset_pin_names [get_full_name $pin] 1
}
set sync_inputs {}
foreach pin [all_registers -data_pins] {
  set name [get_full_name $pin]
  if {[string match {*u_*_sync.stage_q\[0\]*} $name] && ![dict exists $reset_pin_names $name]} {
    lappend sync_inputs $pin
  }
}
if {[llength $sync_inputs] == 0} {
  error "no synchronizer input found"
}

foreach launch [dict keys $clock_periods] {
  foreach capture [dict keys $clock_periods] {
    if {$launch eq $capture} {
      continue
    }
    set_max_delay -ignore_clock_latency -from [get_clocks $launch] -to [get_clocks $capture] \
      [dict get $clock_periods $capture]
    set_false_path -hold -from [get_clocks $launch] -to [get_clocks $capture]
    set_false_path -from [get_clocks $launch] -to $sync_inputs
  }
}

# registers of one reset domain on clk_i, by their set and reset pins
proc reset_domain_pins {clock pattern outside} {
  set cleared {}
  set async_pins {}
  foreach pin [all_registers -clock $clock -async_pins] {
    set name [get_full_name $pin]
    if {[string match $pattern $name] != $outside} {
      lappend async_pins $pin
      dict set cleared [get_full_name [$pin instance]] 1
    }
  }
  set data_pins {}
  foreach pin [all_registers -clock $clock -data_pins] {
    if {[dict exists $cleared [get_full_name [$pin instance]]]} {
      lappend data_pins $pin
    }
  }
  return [list $async_pins $data_pins]
}

# Reset pins are timed only once the reset nets are buffered. Before
# placement a reset net is one unbuffered net to thousands of pins, and its
# delay says nothing about the final tree. The router flow sets
# TIME_RESET_PINS in the environment from placement on.
set time_reset_pins [expr {[info exists ::env(TIME_RESET_PINS)] && $::env(TIME_RESET_PINS)}]

if {!$time_reset_pins} {
  set_false_path -to [all_registers -async_pins]
} else {
  # Both reset domains on clk_i are cleared by synchronous-assert reset
  # synchronizers, so a path from one synchronizer through the reset pin of a
  # register of its domain into a register of the other domain is an ordinary
  # data path. Only the timing arcs through the set and reset pins show it.
  set sta_preset_clear_arcs_enabled 1

  # A path through a reset pin into a register cleared by the same
  # synchronizer is not timed. That register is still held in reset at the
  # edge that would capture the path, and a release leaves the launching
  # register unchanged.
  lassign [reset_domain_pins clk_i *u_tile_ctl.* 0] tile_async_pins tile_data_pins
  lassign [reset_domain_pins clk_i *u_tile_ctl.* 1] bus_async_pins bus_data_pins
  set_false_path -from [get_cells {u_rst_bus.stage_q*}] \
    -through $bus_async_pins -to $bus_data_pins
  set_false_path -from [get_cells {u_rst_tile.stage_q*}] \
    -through $tile_async_pins -to $tile_data_pins
}

# Times are in ps and loads in fF, the units of the ASAP7 libraries.

# clock, the network's bus clock at 400 MHz
set clk_period 2500
create_clock -name clk_i -period $clk_period [get_ports clk_i]

# port groups
set apb_inputs [get_ports {psel_i penable_i pwrite_i paddr_i[*] pwdata_i[*]}]
set axi_inputs [get_ports {arready_i rdata_i[*] rresp_i[*] rlast_i rvalid_i}]
set stream_inputs [get_ports {out_ready_i in_data_i[*] in_valid_i}]
set master_inputs [get_ports {m_prdata_i[*] m_pready_i m_pslverr_i}]
set sync_inputs [get_ports {tile_idle_i[*]}]
set reset_inputs [get_ports rst_ni]
set data_inputs [concat $apb_inputs $axi_inputs $stream_inputs $master_inputs]
set data_outputs [all_outputs]

# port delays, a fifth of the period at most and a small floor for hold
set_input_delay -max [expr {0.2 * $clk_period}] -clock clk_i $data_inputs
set_input_delay -min 50 -clock clk_i $data_inputs
set_output_delay -max [expr {0.2 * $clk_period}] -clock clk_i $data_outputs
set_output_delay -min 0 -clock clk_i $data_outputs

# port drive and load
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y \
  [concat $data_inputs $sync_inputs $reset_inputs]
set_load 2 $data_outputs

# The idle inputs come from the tiles' power and runtime logic, asynchronous
# to clk_i, and each enters a two-flop synchronizer. Their delays are kept so
# that every port has one, and their paths are cut.
set_input_delay -max [expr {0.2 * $clk_period}] -clock clk_i $sync_inputs
set_input_delay -min 50 -clock clk_i $sync_inputs
set_false_path -from $sync_inputs

# rst_ni clears the reset synchronizer at once and leaves it on a clock edge,
# so its own path is cut.
set_input_delay -max [expr {0.2 * $clk_period}] -clock clk_i $reset_inputs
set_input_delay -min 50 -clock clk_i $reset_inputs
set_false_path -from $reset_inputs

# Reset pins are timed only once the reset net is buffered. Before placement
# it is one unbuffered net to every register, and its delay says nothing
# about the final tree. The layout flow sets TIME_RESET_PINS from placement
# on.
set time_reset_pins [expr {[info exists ::env(TIME_RESET_PINS)] && $::env(TIME_RESET_PINS)}]
if {!$time_reset_pins} {
  set_false_path -to [all_registers -async_pins]
}

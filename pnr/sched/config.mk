# Layout of cpn_sched_top on ASAP7. The caller passes PNR_NETLIST (the synthesized
# netlist) and PNR_SDC (the constraints of syn/).

PNR_HOME := $(abspath $(dir $(abspath $(lastword $(MAKEFILE_LIST))))/..)/

export PLATFORM    = asap7
export DESIGN_NAME = cpn_sched_top
export DESIGN_NICKNAME = cpn_sched_top

export SYNTH_NETLIST_FILES = $(PNR_NETLIST)
export VERILOG_FILES       = $(PNR_NETLIST)
export PNR_SDC
export SDC_FILE            = $(PNR_SDC)

# sign-off at the slow and the fast corner, built at the slow one
export CORNER       = WC
export CORNERS      = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# floorplan
export CORE_UTILIZATION  = 45
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN       = 2
export PLACE_DENSITY     = 0.60

# timing repair of every failing end, with a small margin kept for hold at
# the fast corner
export TNS_END_PERCENT   = 100
export HOLD_SLACK_MARGIN = 10

# Reset pins stay untimed in the constraints while the reset nets are
# unbuffered. The floorplan hook times them for every later stage, and the
# stage hook turns on the paths through set and reset pins from the
# floorplan on. The platform sets a stage hook of its own, which stage.tcl
# sources first, so this one is an override.
export POST_FLOORPLAN_TCL    = $(PNR_HOME)time_resets.tcl
override export PLATFORM_TCL = $(PNR_HOME)stage.tcl

# sign-off figures and the netlist for the equivalence check
export POST_FINAL_REPORT_TCL = $(PNR_HOME)signoff.tcl

# Ports left out of the sign-off count of timed ports. The idle inputs and
# the reset input each enter a synchronizer and are untimed in the
# constraints. With 64-bit flash data the burst type, the beat size, the
# upper length bits and the low address bits are constants, driven by tie
# cells with no timing path.
export SIGNOFF_CLOCK_PORTS   = clk_i
export SIGNOFF_UNTIMED_PORTS = tile_idle_i* rst_ni arburst_o* arsize_o* arlen_o?[4567]? araddr_o?[012]?

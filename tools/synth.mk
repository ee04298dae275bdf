# Synthesis of the whole top with gatesyn at the ASAP7 slow corner (RVT, SS,
# NLDM), at each size in SYNTH_SIZES. The Makefile includes this file after
# setting TOP and RTL_LIST.

SYNTH_SIZES ?= 16 24
SYNTH_DIR := build/syn
SYNTH_SDC := syn/cpn_top.sdc
SYNTH_THREADS ?= $(shell nproc)
# set to keep the inner stages of the build for eqcheck
SYNTH_STAGES ?=

SYNTH_LIB_DIR = $(FLOW_HOME)/platforms/asap7/lib/NLDM
SYNTH_LIBS = \
  $(SYNTH_LIB_DIR)/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib \
  $(SYNTH_LIB_DIR)/asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz \
  $(SYNTH_LIB_DIR)/asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz \
  $(SYNTH_LIB_DIR)/asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz \
  $(SYNTH_LIB_DIR)/asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz

# the platform's own list of cells that layout does not take
SYNTH_DONT_USE = *x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*
SYNTH_RESETS = rst_ni tile_ctl_rst_ni presetn_i trst_ni
# the size parameter of the top, and the figures of summary.txt that must be
# present and not negative
SYNTH_PARAM = NumCores
SYNTH_FIGURES = worst_setup_slack_ps reset_to_output_slack_ps estimated_setup_slack_ps

# the scheduler as a block of its own, at 16 tiles
SCHED_SYNTH_SIZES ?= 16
SCHED_SYNTH_ARGS = TOP=cpn_sched_top RTL_LIST=rtl/sched/cpn_sched.f SYNTH_SDC=syn/cpn_sched_top.sdc \
  SYNTH_PARAM=NumTiles SYNTH_RESETS=rst_ni SYNTH_FIGURES="worst_setup_slack_ps estimated_setup_slack_ps"
# The scheduler has one reset domain, so no path runs through a reset pin into
# the registers of another domain, and its summary has no reset-to-output
# figure. Recovery and removal are timed by the layout.

.PHONY: synth synth-net synth-sched $(addprefix synth-,$(SYNTH_SIZES))

# Both blocks are synthesized, and the target fails if either failed.
synth:
	@status=0; \
	$(MAKE) synth-net || status=1; \
	$(MAKE) synth-sched || status=1; \
	exit $$status

synth-sched:
	$(MAKE) synth-net SYNTH_SIZES="$(SCHED_SYNTH_SIZES)" SYNTH_DIR=build/syn_sched $(SCHED_SYNTH_ARGS)

# The figures of every size are printed, then the target fails if any clock
# is missed by the timing of the mapped netlist or by the layout estimate.
synth-net: $(addprefix synth-,$(SYNTH_SIZES))
	@status=0; \
	for size in $(SYNTH_SIZES); do \
	  summary=$(SYNTH_DIR)/cores$$size/summary.txt; \
	  echo "== $$summary"; \
	  cat $$summary || { status=1; continue; }; \
	  for name in $(SYNTH_FIGURES); do \
	    value=$$(awk -v name=$$name '$$1 == name { print $$2 }' $$summary); \
	    case "$$value" in \
	      -*) status=1 ;; \
	      [0-9]*) ;; \
	      *) echo "no figure $$name in $$summary" >&2; status=1 ;; \
	    esac; \
	  done; \
	done; \
	if [ $$status -ne 0 ]; then echo "synthesis: clock missed or figures missing" >&2; fi; \
	exit $$status

$(addprefix synth-,$(SYNTH_SIZES)): synth-%:
	@test -d "$(SYNTH_LIB_DIR)" || { echo "no library folder $(SYNTH_LIB_DIR)" >&2; exit 1; }
	@mkdir -p $(SYNTH_DIR)/cores$*
	@rm -f $(SYNTH_DIR)/cores$*/summary.txt $(SYNTH_DIR)/cores$*/units.txt
	gatesyn tools/synth.tcl top=$(TOP) list=$(RTL_LIST) sdc=$(SYNTH_SDC) \
	  out=$(SYNTH_DIR)/cores$* param=$(SYNTH_PARAM)=$* threads=$(SYNTH_THREADS) \
	  $(addprefix lib=,$(SYNTH_LIBS)) $(foreach pattern,$(SYNTH_DONT_USE),'dont_use=$(pattern)') \
	  $(addprefix reset=,$(SYNTH_RESETS)) $(if $(SYNTH_STAGES),stages=$(SYNTH_DIR)/cores$*/stages) \
	  > $(SYNTH_DIR)/cores$*/report.txt 2> $(SYNTH_DIR)/cores$*/synth.log \
	  || { tail -20 $(SYNTH_DIR)/cores$*/synth.log >&2; exit 1; }
	@grep -E '^(Warning|ERROR)' $(SYNTH_DIR)/cores$*/synth.log >&2 || true
	@estimate=$$(sed -n -E 's/.*\[FLOW-040\].* (met with|missed by) ([0-9.]+) ps.*/\1 \2/p' \
	  $(SYNTH_DIR)/cores$*/synth.log | head -1); \
	case "$$estimate" in \
	  "met with "*) value=$${estimate#met with } ;; \
	  "missed by "*) value=-$${estimate#missed by } ;; \
	  *) echo "no layout estimate in $(SYNTH_DIR)/cores$*/synth.log" >&2; exit 1 ;; \
	esac; \
	printf '%-28s %s\n' estimated_setup_slack_ps "$$value" >> $(SYNTH_DIR)/cores$*/summary.txt

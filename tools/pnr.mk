# Layout of the top at PNR_CORES cores, outside CI: gatesyn, then laypnr under
# the stock OpenROAD-flow-scripts with pnr/config.mk and the constraints of
# syn/, the check of the flow's reports, eqcheck of the routed netlist against
# the RTL, and the gate-level runs in Poppy on the synthesized netlist.

PNR_CORES ?= 2
PNR_JOBS ?= 4
PNR_DIR := build/pnr
PNR_CONFIG ?= pnr/config.mk
PNR_CLOCKS ?= 'clk_i', 'pclk_i', 'tck_i'
PNR_SYNTH = $(PNR_DIR)/syn/cores$(PNR_CORES)
PNR_NETLIST = $(PNR_SYNTH)/$(TOP).v
PNR_FLOW = $(PNR_DIR)/flow
PNR_RESULTS = $(PNR_FLOW)/results/asap7/$(TOP)/base
PNR_REPORTS = $(PNR_FLOW)/reports/asap7/$(TOP)/base
PNR_EQ = $(PNR_DIR)/eq
PNR_EQ_BUDGET ?= 1800
GLS_DIR = $(PNR_DIR)/gls
GLS_TEST ?= +test=pattern_sets +patterns0=$(PATTERN_DIR)/stream6.pat +patterns1=$(PATTERN_DIR)/compare6.pat
GLS_TB_LIST ?= dv/tb/tb.f
GLS_TB_TOP ?= tb_top
GLS_TB_EXTRA ?= dv/gls/tb_fault.sv
GLS_TB_DROP ?= dv/tb/tb_fault.sv
GLS_RESET_TB ?= dv/gls/gls_reset_tb.sv
GLS_RESET_TOP ?= gls_reset_tb
GLS_INPUTS ?= $(PATTERN_DIR)/stream6.pat $(PATTERN_DIR)/compare6.pat

# the scheduler as a block of its own, at 16 tiles
SCHED_PNR_ARGS = $(SCHED_SYNTH_ARGS) PNR_CORES=16 PNR_DIR=build/pnr_sched \
  PNR_CONFIG=pnr/sched/config.mk PNR_CLOCKS="'clk_i'" GLS_TB_LIST=dv/sched/sched.f GLS_TB_TOP=tb_sched \
  GLS_TB_EXTRA= GLS_TB_DROP=none GLS_RESET_TB=dv/gls/gls_sched_reset_tb.sv \
  GLS_RESET_TOP=gls_sched_reset_tb GLS_INPUTS= GLS_TEST="+test=smoke"
pnr_empty :=
pnr_space := $(pnr_empty) $(pnr_empty)
pnr_comma := ,
GLS_MODELS = $(sort $(wildcard $(FLOW_HOME)/platforms/asap7/verilog/stdcell/*_RVT_*.v)) \
  $(FLOW_HOME)/platforms/asap7/verilog/stdcell/empty.v

.PHONY: pnr pnr-net pnr-sched pnr-synth pnr-layout pnr-report pnr-equivalence gls gls-test gls-reset

# Both blocks are laid out, and the target fails if either failed.
pnr:
	@status=0; \
	$(MAKE) pnr-net || status=1; \
	$(MAKE) pnr-sched || status=1; \
	exit $$status

pnr-sched:
	$(MAKE) pnr-net $(SCHED_PNR_ARGS)

# Every step runs, and the target fails if any of them failed.
pnr-net:
	@status=0; \
	$(MAKE) pnr-synth || status=1; \
	$(MAKE) pnr-layout || status=1; \
	$(MAKE) pnr-report || status=1; \
	$(MAKE) pnr-equivalence || status=1; \
	$(MAKE) gls || status=1; \
	if [ $$status -ne 0 ]; then echo "pnr: a step failed" >&2; fi; \
	exit $$status

pnr-synth:
	$(MAKE) synth-$(PNR_CORES) SYNTH_SIZES=$(PNR_CORES) SYNTH_DIR=$(PNR_DIR)/syn SYNTH_STAGES=1 \
	  TOP=$(TOP) RTL_LIST=$(RTL_LIST) SYNTH_SDC=$(SYNTH_SDC) SYNTH_PARAM=$(SYNTH_PARAM) \
	  SYNTH_RESETS="$(SYNTH_RESETS)"

# The flow starts from the netlist and constraints placed as its own
# synthesis results, and -o keeps make from running its synthesis again.
pnr-layout:
	@test -f $(PNR_NETLIST) || { echo "no netlist $(PNR_NETLIST)" >&2; exit 1; }
	rm -rf $(PNR_FLOW)
	mkdir -p $(PNR_RESULTS)
	cp $(PNR_NETLIST) $(PNR_RESULTS)/1_2_yosys.v
	cp $(SYNTH_SDC) $(PNR_RESULTS)/1_2_yosys.sdc
	cd $(PNR_FLOW) && env -u MAKEFLAGS -u MFLAGS -u MAKELEVEL make -f $(FLOW_HOME)/Makefile \
	  DESIGN_CONFIG=$(abspath $(PNR_CONFIG)) PNR_NETLIST=$(abspath $(PNR_NETLIST)) \
	  PNR_SDC=$(abspath $(SYNTH_SDC)) OPENROAD_EXE=$(shell command -v laypnr) \
	  NUM_CORES=$(PNR_JOBS) WORK_HOME=$(abspath $(PNR_FLOW)) \
	  -o $(abspath $(PNR_RESULTS))/1_2_yosys.v -o $(abspath $(PNR_RESULTS))/1_2_yosys.sdc \
	  finish > flow.log 2>&1 || { tail -30 flow.log >&2; exit 1; }

pnr-report:
	$(PYTHON) pnr/read_reports.py $(PNR_REPORTS)

# eqcheck wants its inputs one folder below the folder it runs in.
pnr-equivalence:
	@test -f $(PNR_RESULTS)/6_final_logic.v || { echo "no routed netlist" >&2; exit 1; }
	@test -d $(PNR_SYNTH)/stages || { echo "no stages of synthesis in $(PNR_SYNTH)" >&2; exit 1; }
	rm -rf $(PNR_EQ)
	mkdir -p $(PNR_EQ)/in
	gatesyn ref --top $(TOP) -G$(SYNTH_PARAM)=$(PNR_CORES) -f $(RTL_LIST) \
	  -o $(PNR_EQ)/in/ref.v --findings $(PNR_EQ)/in/ref.findings > $(PNR_EQ)/ref.log 2>&1
	cp $(PNR_RESULTS)/6_final_logic.v $(PNR_EQ)/in/net.v
	cp -r $(PNR_SYNTH)/stages $(PNR_EQ)/in/stages
	{ echo "input_paths:"; \
	  echo "  - ['in/ref.v', 'in/ref.v.boxes']"; \
	  echo "  - ['in/net.v', 'in/ref.v.boxes']"; \
	  echo "verilog_design1_top: '$(TOP)'"; \
	  echo "verilog_design2_top: '$(TOP)'"; \
	  echo "liberty_files: [$(subst $(pnr_space),$(pnr_comma)$(pnr_space),$(strip $(SYNTH_LIBS)))]"; \
	  echo "mode: replace"; \
	  echo "golden_x: dont_care"; \
	  echo "coarse_cells: true"; \
	  echo "clock: [$(PNR_CLOCKS)]"; \
	  echo "control_rule: off"; \
	  echo "hints: ['in/stages']"; \
	  echo "budget_wall_s: $(PNR_EQ_BUDGET)"; \
	  echo "report_json: report.json"; \
	} > $(PNR_EQ)/job.yaml
	cd "$$(realpath $(PNR_EQ))" && eqcheck --config job.yaml > eqcheck.log 2>&1; \
	status=$$?; tail -5 eqcheck.log; \
	[ $$status -eq 0 ] || echo "equivalence: eqcheck exit $$status, only 0 passes" >&2; \
	exit $$status

gls: gls-test gls-reset

$(GLS_DIR)/$(TOP)_gates.v: $(PNR_NETLIST)
	@mkdir -p $(GLS_DIR)
	sed 's/^module $(TOP)(/module $(TOP)_gates(/' $< > $@
	@grep -q '^module $(TOP)_gates(' $@ || { echo "netlist module $(TOP) not found" >&2; exit 1; }

# the top-level bench on the netlist, with its RTL-only fault helper replaced
$(GLS_DIR)/tb.f: $(GLS_TB_LIST) $(RTL_LIST) $(GLS_DIR)/$(TOP)_gates.v
	{ echo "+incdir+rtl/include"; \
	  grep '_pkg\.sv$$' $(RTL_LIST); \
	  grep -v -e '^-f $(RTL_LIST)$$' -e '^$(GLS_TB_DROP)$$' $(GLS_TB_LIST); \
	  for extra in $(GLS_TB_EXTRA); do echo $$extra; done; \
	  echo dv/gls/$(TOP).sv; \
	  for model in $(GLS_MODELS); do echo $$model; done; \
	  echo $(GLS_DIR)/$(TOP)_gates.v; \
	} > $@

$(GLS_DIR)/reset.f: $(RTL_LIST) $(GLS_DIR)/$(TOP)_gates.v
	{ echo "+incdir+rtl/include"; \
	  grep '_pkg\.sv$$' $(RTL_LIST); \
	  echo dv/gls/$(TOP).sv; \
	  echo $(GLS_RESET_TB); \
	  for model in $(GLS_MODELS); do echo $$model; done; \
	  echo $(GLS_DIR)/$(TOP)_gates.v; \
	} > $@

gls-test: $(GLS_DIR)/tb.f $(GLS_INPUTS)
	poppy sim -f $(GLS_DIR)/tb.f --top $(GLS_TB_TOP) -GNumCores=$(PNR_CORES) -nospecify --threads 2 \
	  --seed 1 $(GLS_TEST) > $(GLS_DIR)/test.log 2>&1 \
	  || { tail -20 $(GLS_DIR)/test.log >&2; exit 1; }
	grep -E '^TEST .* PASS' $(GLS_DIR)/test.log

gls-reset: $(GLS_DIR)/reset.f
	poppy sim -f $(GLS_DIR)/reset.f --top $(GLS_RESET_TOP) -nospecify --threads 2 --seed 1 \
	  > $(GLS_DIR)/reset.log 2>&1 || { tail -20 $(GLS_DIR)/reset.log >&2; exit 1; }
	grep '^reset check: ' $(GLS_DIR)/reset.log

# Layout of the top at PNR_CORES cores, outside CI: gatesyn, then laypnr under
# the stock OpenROAD-flow-scripts with pnr/config.mk and the constraints of
# syn/, the check of the flow's reports, eqcheck of the routed netlist against
# the RTL, and the gate-level runs in Poppy on the synthesized netlist.

PNR_CORES ?= 2
PNR_JOBS ?= 4
PNR_DIR := build/pnr
PNR_SYNTH = $(PNR_DIR)/syn/cores$(PNR_CORES)
PNR_NETLIST = $(PNR_SYNTH)/$(TOP).v
PNR_FLOW = $(PNR_DIR)/flow
PNR_RESULTS = $(PNR_FLOW)/results/asap7/$(TOP)/base
PNR_REPORTS = $(PNR_FLOW)/reports/asap7/$(TOP)/base
PNR_EQ = $(PNR_DIR)/eq
PNR_EQ_BUDGET ?= 1800
GLS_DIR = $(PNR_DIR)/gls
GLS_TEST ?= +test=pattern_sets +patterns0=$(PATTERN_DIR)/stream6.pat +patterns1=$(PATTERN_DIR)/compare6.pat
pnr_empty :=
pnr_space := $(pnr_empty) $(pnr_empty)
pnr_comma := ,
GLS_MODELS = $(sort $(wildcard $(FLOW_HOME)/platforms/asap7/verilog/stdcell/*_RVT_*.v)) \
  $(FLOW_HOME)/platforms/asap7/verilog/stdcell/empty.v

.PHONY: pnr pnr-synth pnr-layout pnr-report pnr-equivalence gls gls-test gls-reset

# Every step runs, and the target fails if any of them failed.
pnr:
	@status=0; \
	$(MAKE) pnr-synth || status=1; \
	$(MAKE) pnr-layout || status=1; \
	$(MAKE) pnr-report || status=1; \
	$(MAKE) pnr-equivalence || status=1; \
	$(MAKE) gls || status=1; \
	if [ $$status -ne 0 ]; then echo "pnr: a step failed" >&2; fi; \
	exit $$status

pnr-synth:
	$(MAKE) synth-$(PNR_CORES) SYNTH_SIZES=$(PNR_CORES) SYNTH_DIR=$(PNR_DIR)/syn SYNTH_STAGES=1

# The flow starts from the netlist and constraints placed as its own
# synthesis results, and -o keeps make from running its synthesis again.
pnr-layout:
	@test -f $(PNR_NETLIST) || { echo "no netlist $(PNR_NETLIST)" >&2; exit 1; }
	rm -rf $(PNR_FLOW)
	mkdir -p $(PNR_RESULTS)
	cp $(PNR_NETLIST) $(PNR_RESULTS)/1_2_yosys.v
	cp $(SYNTH_SDC) $(PNR_RESULTS)/1_2_yosys.sdc
	cd $(PNR_FLOW) && env -u MAKEFLAGS -u MFLAGS -u MAKELEVEL make -f $(FLOW_HOME)/Makefile \
	  DESIGN_CONFIG=$(abspath pnr/config.mk) PNR_NETLIST=$(abspath $(PNR_NETLIST)) \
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
	gatesyn ref --top $(TOP) -GNumCores=$(PNR_CORES) -f $(RTL_LIST) \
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
	  echo "clock: ['clk_i', 'pclk_i', 'tck_i']"; \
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
$(GLS_DIR)/tb.f: dv/tb/tb.f $(RTL_LIST) $(GLS_DIR)/$(TOP)_gates.v
	{ echo "+incdir+rtl/include"; \
	  grep '_pkg\.sv$$' $(RTL_LIST); \
	  grep -v -e '^-f $(RTL_LIST)$$' -e '^dv/tb/tb_fault.sv$$' dv/tb/tb.f; \
	  echo dv/gls/tb_fault.sv; \
	  echo dv/gls/cpn_top.sv; \
	  for model in $(GLS_MODELS); do echo $$model; done; \
	  echo $(GLS_DIR)/$(TOP)_gates.v; \
	} > $@

$(GLS_DIR)/reset.f: $(RTL_LIST) $(GLS_DIR)/$(TOP)_gates.v
	{ echo "+incdir+rtl/include"; \
	  grep '_pkg\.sv$$' $(RTL_LIST); \
	  echo dv/gls/cpn_top.sv; \
	  echo dv/gls/gls_reset_tb.sv; \
	  for model in $(GLS_MODELS); do echo $$model; done; \
	  echo $(GLS_DIR)/$(TOP)_gates.v; \
	} > $@

gls-test: $(GLS_DIR)/tb.f $(PATTERN_DIR)/stream6.pat $(PATTERN_DIR)/compare6.pat
	poppy sim -f $(GLS_DIR)/tb.f --top tb_top -GNumCores=$(PNR_CORES) -nospecify --threads 2 \
	  --seed 1 $(GLS_TEST) > $(GLS_DIR)/test.log 2>&1 \
	  || { tail -20 $(GLS_DIR)/test.log >&2; exit 1; }
	grep -E '^TEST .* PASS' $(GLS_DIR)/test.log

gls-reset: $(GLS_DIR)/reset.f
	poppy sim -f $(GLS_DIR)/reset.f --top gls_reset_tb -nospecify --threads 2 --seed 1 \
	  > $(GLS_DIR)/reset.log 2>&1 || { tail -20 $(GLS_DIR)/reset.log >&2; exit 1; }
	grep '^reset check: ' $(GLS_DIR)/reset.log

TOP := cpn_top
RTL_LIST := rtl/cpn.f
WAIVERS := rtl/lint/waivers.vlt
SIZES := 2 16 24
PYTHON ?= python3

include tools/tools.mk
include tools/synth.mk

.PHONY: lint elab test encode-rate ring-table-check mutants

# lint: Verilator and slang at every size
lint: $(addprefix lint-verilator-,$(SIZES)) $(addprefix lint-slang-,$(SIZES))

lint-verilator-%:
	verilator -Wall --lint-only $(WAIVERS) -f $(RTL_LIST) --top-module $(TOP) -GNumCores=$*

lint-slang-%:
	slang -q -Werror -f $(RTL_LIST) --top $(TOP) -GNumCores=$*

# elaboration check of synthesis at every size
elab: $(addprefix elab-,$(SIZES))

elab-%:
	$(ELAB_CMD) -GNumCores=$* -f $(RTL_LIST)

test:
	$(PYTHON) dv/regress.py dv/tests/regress.tsv

encode-rate:
	$(PYTHON) dv/pattern/cpn_pattern.py encode-rate $(ENCODE_RATE_ARGS)

ring-table-check:
	$(PYTHON) dv/pattern/ring_table.py --check

mutants:
	$(PYTHON) dv/mutants/run.py --units dv/mutants/units_ready.txt

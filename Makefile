TOP := cpn_top
RTL_LIST := rtl/cpn.f
WAIVERS := rtl/lint/waivers.vlt
SIZES := 2 16 24
SCHED_TOP := cpn_sched_top
SCHED_LIST := rtl/sched/cpn_sched.f
SCHED_SIZES := 4 16 24
PYTHON ?= python3

include tools/tools.mk
include tools/synth.mk

.PHONY: lint elab patterns test encode-rate ring-table-check mutants model payload-share formal coverage pattern-coverage stream-rate

# lint: Verilator and slang at every size, of the network and of the scheduler
lint: $(addprefix lint-verilator-,$(SIZES)) $(addprefix lint-slang-,$(SIZES)) \
  $(addprefix lint-verilator-sched-,$(SCHED_SIZES)) $(addprefix lint-slang-sched-,$(SCHED_SIZES))

lint-verilator-sched-%:
	verilator -Wall --lint-only $(WAIVERS) -f $(SCHED_LIST) --top-module $(SCHED_TOP) -GNumTiles=$*

lint-slang-sched-%:
	slang -q -Werror -f $(SCHED_LIST) --top $(SCHED_TOP) -GNumTiles=$*

lint-verilator-%:
	verilator -Wall --lint-only $(WAIVERS) -f $(RTL_LIST) --top-module $(TOP) -GNumCores=$*

lint-slang-%:
	slang -q -Werror -f $(RTL_LIST) --top $(TOP) -GNumCores=$*

# elaboration check of synthesis at every size, of the network and of the scheduler
elab: $(addprefix elab-,$(SIZES)) $(addprefix elab-sched-,$(SCHED_SIZES))

elab-sched-%: TOP = $(SCHED_TOP)
elab-sched-%:
	$(ELAB_CMD) -GNumTiles=$* -f $(SCHED_LIST)

elab-%:
	$(ELAB_CMD) -GNumCores=$* -f $(RTL_LIST)

PATTERN_DIR := build/patterns
PATTERN_SETS := $(PATTERN_DIR)/stream6.pat $(PATTERN_DIR)/compare6.pat \
  $(PATTERN_DIR)/compare_xheavy4.pat $(PATTERN_DIR)/stream_noreload4.pat \
  $(PATTERN_DIR)/lbist_cases.txt $(PATTERN_DIR)/diag6.pat $(PATTERN_DIR)/diag2.pat \
  $(PATTERN_DIR)/sched_compare3.pat $(PATTERN_DIR)/sched_flash.txt

# pattern sets that the top-level bench reads
$(PATTERN_DIR)/stream6.pat:
	@mkdir -p $(PATTERN_DIR)
	$(PYTHON) dv/pattern/cpn_pattern.py write-set --mode stream --mask-reload 1 --patterns 6 --seed 11 --out $@

$(PATTERN_DIR)/compare6.pat:
	@mkdir -p $(PATTERN_DIR)
	$(PYTHON) dv/pattern/cpn_pattern.py write-set --mode compare --mask-reload 1 --patterns 6 --seed 12 --out $@

$(PATTERN_DIR)/compare_xheavy4.pat:
	@mkdir -p $(PATTERN_DIR)
	$(PYTHON) dv/pattern/cpn_pattern.py write-set --mode compare --mask-reload 1 --patterns 4 --xheavy --seed 13 --out $@

$(PATTERN_DIR)/stream_noreload4.pat:
	@mkdir -p $(PATTERN_DIR)
	$(PYTHON) dv/pattern/cpn_pattern.py write-set --mode stream --mask-reload 0 --patterns 4 --seed 14 --out $@

# expected LBIST signatures and pattern sets with deliberately wrong expected values
$(PATTERN_DIR)/lbist_cases.txt:
	@mkdir -p $(PATTERN_DIR)
	$(PYTHON) dv/pattern/cpn_pattern.py lbist --case 5eedc0de1234:3 --case 000000000001:1 --case 800000000001:5 --case a5a5a5a5a5a5:2 --out $@

$(PATTERN_DIR)/diag6.pat:
	@mkdir -p $(PATTERN_DIR)
	$(PYTHON) dv/pattern/cpn_pattern.py write-set --mode compare --mask-reload 1 --patterns 5 --seed 21 --wrong 1:3 --wrong 2:0 --wrong 2:31 --wrong 3:7:81 --wrong 4:12 --wrong 5:30 --out $@

$(PATTERN_DIR)/diag2.pat:
	@mkdir -p $(PATTERN_DIR)
	$(PYTHON) dv/pattern/cpn_pattern.py write-set --mode compare --mask-reload 1 --patterns 3 --seed 22 --wrong 2:5 --wrong 3:19:ff --out $@

# flash contents of the field test scheduler: images, programs and their manifest
$(PATTERN_DIR)/sched_compare3.pat:
	@mkdir -p $(PATTERN_DIR)
	$(PYTHON) dv/pattern/cpn_pattern.py write-set --mode compare --mask-reload 1 --patterns 3 --seed 31 --out $@

$(PATTERN_DIR)/sched_flash.txt: $(PATTERN_DIR)/sched_compare3.pat $(PATTERN_DIR)/lbist_cases.txt dv/pattern/flash_image.py
	$(PYTHON) dv/pattern/cpn_pattern.py flash-image --set $(PATTERN_DIR)/sched_compare3.pat --lbist $(PATTERN_DIR)/lbist_cases.txt --out $@

# layout, equivalence and gate-level runs, outside CI
include tools/pnr.mk

patterns: $(PATTERN_SETS)

# REGRESS_ARGS narrows a run, for example REGRESS_ARGS="--only top_reset --jobs 2"
test: $(PATTERN_SETS)
	$(PYTHON) dv/regress.py dv/tests/regress.tsv $(REGRESS_ARGS)

# the 200-pattern payload-share runs at 16 tiles in Verilator, with the figures printed
REGRESS_BUILD = $(if $(CPN_BUILD),$(CPN_BUILD),build/regress)
MEASURE_LOGS = $(REGRESS_BUILD)/top_payload_share_200_c16.log $(REGRESS_BUILD)/top_payload_share_noreload_200_c16.log

payload-share:
	$(PYTHON) dv/regress.py dv/tests/measure.tsv $(MEASURE_ARGS)
	@grep -h -E '^payload_share(_noreload)?: ' $(MEASURE_LOGS)

# the scheduler's stream share over a 10,000-word image with 32 cycles of flash latency
stream-rate: $(PATTERN_DIR)/sched_flash.txt
	$(PYTHON) dv/regress.py dv/tests/regress.tsv --only '^sched_integ_stream_rate_c4$$'
	@grep -h '^stream_rate: ' $(REGRESS_BUILD)/sched_integ_stream_rate_c4.log

# stuck-at coverage of a 20-pattern compare set on the capture netlist
pattern-coverage:
	@mkdir -p $(PATTERN_DIR)
	$(PYTHON) dv/pattern/cpn_pattern.py write-set --mode compare --mask-reload 1 --patterns 20 --seed 1 --grade --out $(PATTERN_DIR)/compare20.pat

# line and branch coverage of the RTL and the cover points, in Verilator
coverage: $(PATTERN_SETS)
	$(PYTHON) dv/coverage.py dv/tests/coverage.tsv --out build/cov $(COVERAGE_ARGS)
	$(PYTHON) dv/coverage.py dv/tests/coverage_sched.tsv --out build/cov_sched --rtl rtl/sched/ --skip '' \
	  --file-list $(SCHED_LIST) --cover-list dv/sched/cover_points.txt $(COVERAGE_ARGS)

encode-rate:
	$(PYTHON) dv/pattern/cpn_pattern.py encode-rate $(ENCODE_RATE_ARGS)

ring-table-check:
	$(PYTHON) dv/pattern/ring_table.py --check

# MUTANT_ARGS narrows a run, for example MUTANT_ARGS="--only M006 --jobs 2"
mutants: $(PATTERN_SETS)
	$(PYTHON) dv/mutants/run.py --units dv/mutants/units_ready.txt $(MUTANT_ARGS)

# protocol models, outside CI
model:
	dv/murphi/run.sh build/model

# formal proofs, two at a time, one line each; fails on any proof not passed
formal:
	$(PYTHON) formal/run.py build/formal

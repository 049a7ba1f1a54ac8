# Legazpi-FEC build and test targets

include tools/tools.mk
-include model/model.mk
-include dv/formal/formal.mk
-include dv/coverage/coverage.mk

PYTHON ?= python3
JOBS ?= $(shell nproc)
TOP ?= lgz_fec
RTL_LIST := rtl/lgz_fec.f
BUILD := build

.PHONY: all lint test elab mutants ci accuracy synth pnr clean

all: lint test elab

# Verilator and slang on each shipped build: two decoder pipelines and one
LINT_DEC_NUMS ?= 2 1

lint:
	@mkdir -p $(BUILD)/lint
	@pass=0; fail=0; \
	for n in $(LINT_DEC_NUMS); do \
	  echo "lint: verilator -Wall on $(TOP), DEC_NUM=$$n"; \
	  if verilator --lint-only -Wall -Irtl/include dv/lint/waivers.vlt -f $(RTL_LIST) --top-module $(TOP) \
	      -GDEC_NUM=$$n > $(BUILD)/lint/verilator_dec$$n.log 2>&1; then pass=$$((pass+1)); echo "PASS  verilator DEC_NUM=$$n"; \
	  else fail=$$((fail+1)); echo "FAIL  verilator DEC_NUM=$$n"; grep -E '^%(Error|Warning)' $(BUILD)/lint/verilator_dec$$n.log | head -40; fi; \
	  echo "lint: slang on $(TOP), DEC_NUM=$$n"; \
	  if slang -I rtl/include -f $(RTL_LIST) --top $(TOP) -G DEC_NUM=$$n > $(BUILD)/lint/slang_dec$$n.log 2>&1 \
	      && grep -q 'Build succeeded: 0 errors, 0 warnings' $(BUILD)/lint/slang_dec$$n.log; then pass=$$((pass+1)); echo "PASS  slang DEC_NUM=$$n"; \
	  else fail=$$((fail+1)); echo "FAIL  slang DEC_NUM=$$n"; grep -E 'error|warning' $(BUILD)/lint/slang_dec$$n.log | head -40; fi; \
	done; \
	echo "lint: $$pass passed, $$fail failed"; test $$fail -eq 0 && test $$pass -gt 0

# Self-checking simulation tests, longest first, with compiled designs kept.
# TEST_ARGS passes runner options, such as --only NAME --seeds 24-35.
TEST_ARGS ?=

test:
	@$(PYTHON) dv/scripts/run_tests.py --jobs $(JOBS) --build $(BUILD)/tests --cache $(BUILD)/sim_cache $(TEST_ARGS)

# Whole-design read for latches, loops and drivers
elab:
	@mkdir -p $(BUILD)/elab
	@echo "elab: reading $(TOP) for latches, loops, undriven and multiply driven nets"; \
	if $(ELAB_CMD) > $(BUILD)/elab/elab.log 2>&1; then echo "PASS  elab"; echo "elab: 1 passed, 0 failed"; \
	else tail -40 $(BUILD)/elab/elab.log; echo "FAIL  elab"; echo "elab: 0 passed, 1 failed"; exit 1; fi

# Planted faults of the mutant table, each in a copy
mutants:
	@$(PYTHON) dv/mutants/run_mutants.py --build $(BUILD)/mutants --jobs $(JOBS)

# Everything that CI runs, with one count at the end
ci:
	@bash dv/scripts/ci.sh

accuracy:
	@$(MAKE) -C dv/accuracy run

# Layout of one unit (PNR_UNIT), its report and its equivalence check
pnr:
	@$(MAKE) --no-print-directory pnr-synth pnr-layout PNR_UNIT=$(PNR_UNIT)
	@$(PYTHON) syn/pnr_report.py --work build/pnr $(PNR_UNIT)
	@$(MAKE) --no-print-directory pnr-equiv PNR_UNIT=$(PNR_UNIT)

clean:
	rm -rf $(BUILD)

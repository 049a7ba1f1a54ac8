# Formal proofs

FORMAL_JOBS ?= 3

.PHONY: formal

# Prove every job and check that each planted fault is caught
formal:
	@$(PYTHON) dv/formal/run_formal.py --jobs $(FORMAL_JOBS) --build $(BUILD)/formal

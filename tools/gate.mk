# Gate-level simulation of the synthesized block

GATE_NETLIST ?= $(SYNTH_BUILD)/$(SYNTH_TOP).v
GATE_CELL_DIR ?= $(FLOW_HOME)/platforms/asap7/verilog/stdcell
GATE_CELLS ?= $(wildcard $(GATE_CELL_DIR)/asap7sc7p5t_*_RVT_*.v) $(GATE_CELL_DIR)/empty.v
GATE_TEST ?= smoke
GATE_SEED ?= 1
GATE_BUILD ?= build/gate
GATE_SIM = $(SIM_CMD) $(foreach c,$(GATE_CELLS),-v $(c)) -nospecify --seed $(GATE_SEED)

.PHONY: gate-reset gate-test

# Release reset from unknown state and check the outputs
gate-reset:
	@mkdir -p $(GATE_BUILD)
	@echo "gate: reset from unknown state on $(GATE_NETLIST)"
	@$(GATE_SIM) -f dv/gate/reset.f $(GATE_NETLIST) --top tb_lgz_fec_reset > $(GATE_BUILD)/reset.log 2>&1; \
	  status=$$?; grep -E "^(ok|FAIL|note)|TEST PASSED|rror" $(GATE_BUILD)/reset.log | head -60; \
	  test $$status -eq 0 && grep -q "TEST PASSED" $(GATE_BUILD)/reset.log

# Run one top-level test on the netlist
gate-test:
	@mkdir -p $(GATE_BUILD)
	@echo "gate: test $(GATE_TEST) on $(GATE_NETLIST)"
	@$(GATE_SIM) -f dv/gate/top.f $(GATE_NETLIST) --top tb_lgz_fec +TEST=$(GATE_TEST) > $(GATE_BUILD)/$(GATE_TEST).log 2>&1; \
	  status=$$?; tail -15 $(GATE_BUILD)/$(GATE_TEST).log; \
	  test $$status -eq 0 && grep -q "TEST PASSED" $(GATE_BUILD)/$(GATE_TEST).log

# Tool commands for the project's make targets

SIM_CMD ?= poppy sim
# Keep the simulator's own threads. With --threads 1 --repeat each test ran on
# one core, and the top-level tests took 20% longer in a two-core CI run.
SIM_ARGS ?=
# End a mutant's run at its first error, which already decides the kill
MUTANT_SIM_ARGS ?= --stop-after-errors 1
ELAB_SIM_CMD ?= poppy elab
SIM_RANDOM_INIT ?= --two-state=random:{seed} --two-state-module {module}
# Keep each compiled design in a folder, for later runs of the same sources and
# options. A design that loads C through DPI is compiled again on every run.
SIM_CACHE ?= --cache {folder}
# Read the two-pipeline and the one-pipeline build in turn
ELAB_LINT = gatesyn lint --top lgz_fec --rules chip --no-latches -Irtl/include -f rtl/lgz_fec.f
ELAB_CMD ?= { $(ELAB_LINT) -G DEC_NUM=2 && $(ELAB_LINT) -G DEC_NUM=1; }
SYNTH_CMD ?= gatesyn
EQUIV_CMD ?= eqcheck
PNR_EXE ?= /usr/local/bin/laypnr

export SIM_CMD
export SIM_ARGS
export MUTANT_SIM_ARGS
export ELAB_SIM_CMD
export SIM_RANDOM_INIT
export SIM_CACHE

# Slow-corner libraries of the PDK, unpacked outside the repository
ASAP7_LIB_DIR ?= $(FLOW_HOME)/platforms/asap7/lib/NLDM
SYNTH_BUILD ?= build/synth
SYNTH_TOP ?= lgz_fec
SYNTH_LIST ?= rtl/lgz_fec.f
SYNTH_MACROS ?= fakeram7_256x256 fakeregfile_128x64
# Gate the clock of every register enable with the library's clock gate
# instead of holding each bit through a multiplexer, whose loop needs hold
# buffers in layout. The reset is named because an enable behind the clear
# of an untimed input that is not a named reset keeps its multiplexer
# (every bank of lgz_qpp_outbuf did). Leave it empty for the ungated build.
SYNTH_GATE_CELL ?= ICGx1_ASAP7_75t_R
SYNTH_GATING ?= --clock-gating --clock-gate $(SYNTH_GATE_CELL) --reset rst_n

.PHONY: synth synth-libs synth-paths

synth-libs:
	@mkdir -p $(SYNTH_BUILD)/lib
	@for f in $(ASAP7_LIB_DIR)/asap7sc7p5t_*_RVT_SS_nldm_*.lib*; do \
	  base=$$(basename $$f .gz); \
	  case $$f in *.gz) gunzip -c $$f > $(SYNTH_BUILD)/lib/$$base ;; *) cp $$f $(SYNTH_BUILD)/lib/$$base ;; esac; \
	done
	@for m in $(SYNTH_MACROS); do cp $(ASAP7_LIB_DIR)/$$m.lib $(SYNTH_BUILD)/lib/; done

# Synthesize one top at the slow corner and report its worst slack
synth: synth-libs
	@echo "synth: $(SYNTH_TOP) at the slow corner, 400 MHz"
	$(SYNTH_CMD) --top $(SYNTH_TOP) \
	  $(foreach l,$(filter-out $(addprefix $(SYNTH_BUILD)/lib/,$(addsuffix .lib,$(SYNTH_MACROS))),$(wildcard $(SYNTH_BUILD)/lib/*.lib)),--lib $(l)) \
	  $(foreach m,$(SYNTH_MACROS),--lib $(SYNTH_BUILD)/lib/$(m).lib) \
	  --sdc syn/lgz_fec.sdc --same-polarity $(SYNTH_GATING) --threads $(JOBS) \
	  -DLGZ_MACROS -Irtl/include -f $(SYNTH_LIST) \
	  -o $(SYNTH_BUILD)/$(SYNTH_TOP).v > $(SYNTH_BUILD)/$(SYNTH_TOP).log 2>&1 \
	  || { tail -30 $(SYNTH_BUILD)/$(SYNTH_TOP).log; exit 1; }
	@grep -iE "slack|WNS|area|cells" $(SYNTH_BUILD)/$(SYNTH_TOP).log | tail -20

# Units whose paths to each other synth-paths times, by instance name
SYNTH_PATH_UNITS ?= u_portal u_sfq u_job u_csr u_dma u_enc \
  g_pipe[0].u_rdm g_pipe[0].u_dec g_pipe[1].u_rdm g_pipe[1].u_dec

# Time the worst path of each unit pair in the netlist of make synth
synth-paths: synth-libs
	@echo "synth-paths: $(SYNTH_TOP), worst path of each unit pair"
	@test -e $(SYNTH_BUILD)/$(SYNTH_TOP).v || { echo "synth-paths: run make synth first"; exit 1; }
	@$(SYNTH_CMD) tools/synth_paths.tcl $(SYNTH_BUILD) $(SYNTH_TOP) syn/lgz_fec.sdc $(JOBS) \
	  "$(SYNTH_MACROS)" "$(SYNTH_PATH_UNITS)" > $(SYNTH_BUILD)/$(SYNTH_TOP).paths.log 2>&1 \
	  || { tail -30 $(SYNTH_BUILD)/$(SYNTH_TOP).paths.log; exit 1; }
	@awk -f tools/synth_paths.awk $(SYNTH_BUILD)/$(SYNTH_TOP).paths.log > $(SYNTH_BUILD)/$(SYNTH_TOP).paths.txt; \
	  status=$$?; cat $(SYNTH_BUILD)/$(SYNTH_TOP).paths.txt; exit $$status

include tools/pnr.mk
include tools/gate.mk

HOUSE_TOOLS := gatesyn poppy laypnr eqcheck

# ELAB
# Macro models are trusted and kept as black boxes, because synthesis takes the macros from the platform.
ELAB_MACROS = $(basename $(notdir $(filter-out %/mo_model_ram_sp.sv %/mo_model_ram_2p.sv,$(MODEL_FILES))))
ELAB_FLAGS = --rules chip --no-latches $(addprefix --ours ,$(MODEL_FILES)) $(addprefix --blackbox ,$(ELAB_MACROS))

.PHONY: elab elab-link sim-prepare run-sim tool-versions

elab: check-filelist
	@mkdir -p $(BUILD)
	@$(foreach top,$(LINT_TOPS),echo "elab: gatesyn lint $(top)" && \
	  gatesyn lint --top $(top) $(ELAB_FLAGS) -f $(RTL_FILELIST) $(LINT_EXTRA_$(top)) \
	    > $(BUILD)/elab_$(top).log 2>&1 \
	  || { cat $(BUILD)/elab_$(top).log; echo "error: elaboration checks failed on $(top)"; exit 1; } && \
	  { grep -E '^(Warning|Error)' $(BUILD)/elab_$(top).log || true; } && ) true

# The link-layer engine, from its own file list
elab: elab-link

elab-link: check-link-filelist
	@mkdir -p $(BUILD)
	@$(foreach top,$(LINK_LINT_TOPS),echo "elab: gatesyn lint $(top)" && \
	  gatesyn lint --top $(top) $(ELAB_FLAGS) -f $(LINK_FILELIST) $(LINK_EXTRA_$(top)) \
	    > $(BUILD)/elab_$(top).log 2>&1 \
	  || { cat $(BUILD)/elab_$(top).log; echo "error: elaboration checks failed on $(top)"; exit 1; } && \
	  { grep -E '^(Warning|Error)' $(BUILD)/elab_$(top).log || true; } && ) true

# SECOND SIMULATOR
# A top-level run takes seconds to compile and run in Poppy, so CI runs the first
# SIM_QUICK_COUNT lines of the test list in four states and the first line again
# from a random two-state start of the engine, and every unit bench in four states.
# The tests of LONG_TESTLIST run here only, because Poppy takes them several
# times faster than Verilator.
SIM_QUICK_COUNT ?= 4
SIM_CACHE := $(BUILD)/poppy-cache
POPPY_FLAGS := --timescale 1ns/1ps --cache $(SIM_CACHE) --error-exit 1
POPPY_TOP = poppy sim -f $(TB_FILELIST) --top $(TB_TOP) $(POPPY_FLAGS) --seed {seed}
POPPY_TWO_STATE = --two-state=random:{seed} --two-state-module mo_ufshc

SIM_SUITES = $(foreach b,$(UNIT_BENCHES),--suite poppy-unit-$(b) dv/unit/$(b)/testlist 0 \
    'poppy sim -f dv/unit/$(b)/tb_$(b).f --top tb_$(b) $(POPPY_FLAGS) --seed {seed} {plusargs}') \
  --suite poppy-top $(TESTLIST) $(SIM_QUICK_COUNT) '$(POPPY_TOP) {plusargs}' \
  --suite poppy-top-random-start $(TESTLIST) 1 '$(POPPY_TOP) $(POPPY_TWO_STATE) {plusargs}' \
  --suite poppy-top-long $(LONG_TESTLIST) 0 '$(POPPY_TOP) {plusargs}'

sim-prepare:
	@mkdir -p $(SIM_CACHE)

# The link benches run in Poppy as well, in four states, from the same sources
# and test lists as their Verilator builds.
LINK_SIM_SUITES = --suite poppy-link-pair $(LINK_PAIR_LIST) 0 \
  'poppy sim $(LINK_PAIR_SOURCES) --top tb_link_pair $(POPPY_FLAGS) --seed {seed} {plusargs}'

.PHONY: link-test-sim link-run-sim

LINK_SIM_SUITES += $(foreach b,$(LINK_UNIT_BENCHES),--suite poppy-link-unit-$(b) dv/link/unit/$(b)/testlist 0 \
  'poppy sim -f $(call link_unit_filelist,$(b)) --top $(call link_unit_top,$(b)) $(POPPY_FLAGS) --seed {seed} {plusargs}')

link-test-sim: $(BUILD)/.dir sim-prepare
	@$(LINK_RUNNER) $(LINK_SIM_SUITES)

# One link pair test in Poppy: make link-run-sim TEST=name SEED=n PLUSARGS='+A=1'
link-run-sim: sim-prepare
	@[ -n "$(TEST)" ] || { echo "error: give TEST=name"; exit 1; }
	poppy sim $(LINK_PAIR_SOURCES) --top tb_link_pair $(POPPY_FLAGS) --seed $(SEED) +TEST=$(TEST) +SEED=$(SEED) $(PLUSARGS)

# One test in Poppy: make run-sim TEST=name SEED=n PLUSARGS='+A=1'
run-sim:
	@[ -n "$(TEST)" ] || { echo "error: give TEST=name"; exit 1; }
	$(subst {seed},$(SEED),$(POPPY_TOP)) +TEST=$(TEST) +SEED=$(SEED) $(PLUSARGS)

tool-versions:
	@for t in gatesyn laypnr poppy eqcheck; do $$t --version; done

# SYNTHESIS
# Slow corner standard cells first, then the macros that the RAM wrappers can pick.
ASAP7_DIR ?= $(FLOW_HOME)/platforms/asap7
ASAP7_LIB_DIR := $(ASAP7_DIR)/lib/NLDM
SYNTH_STD_LIBS = $(addprefix $(ASAP7_LIB_DIR)/, \
  asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz \
  asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz \
  asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz \
  asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib \
  asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz)
SYNTH_MACRO_LIBS = $(addprefix $(ASAP7_LIB_DIR)/,$(addsuffix .lib,$(ELAB_MACROS)))
SYNTH_DONT_USE := *x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*
SYNTH_SDC := syn/constraints.sdc
SYNTH_DIR := $(BUILD)/synth
SYNTH_THREADS ?= $(JOBS)

# $(call synth_run,TOP,FILELIST,KEPT MODULES[,REPORT CHECK OPTIONS]): one run into
# $(SYNTH_DIR)/TOP, then the report check.
define synth_run
	@for lib in $(SYNTH_STD_LIBS) $(SYNTH_MACRO_LIBS); do \
	  [ -f "$$lib" ] || { echo "error: Liberty file $$lib is missing"; exit 1; }; done
	@rm -rf $(SYNTH_DIR)/$(1) && mkdir -p $(SYNTH_DIR)/$(1)
	@echo "synth: gatesyn $(1)"
	@SYNTH_LIBS="$(SYNTH_STD_LIBS) $(SYNTH_MACRO_LIBS)" SYNTH_DONT_USE="$(SYNTH_DONT_USE)" \
	  SYNTH_KEEP="$(3)" SYNTH_THREADS=$(SYNTH_THREADS) SYNTH_STAGES=$(SYNTH_DIR)/$(1)/stages \
	  gatesyn tools/synth.tcl $(1) $(2) $(SYNTH_SDC) $(SYNTH_DIR)/$(1) > $(SYNTH_DIR)/$(1)/synth.log 2>&1 \
	  || { tail -30 $(SYNTH_DIR)/$(1)/synth.log; echo "error: synthesis of $(1) failed"; exit 1; }
	@$(PYTHON) tools/synth_summary.py $(SYNTH_DIR)/$(1) --top $(1) $(4)
endef

.PHONY: synth-unit synth-small

# Units stay whole in the full run, and a unit run keeps each of its own modules.
SYNTH_UNITS = $(addprefix mo_,$(UNITS))
SYNTH_UNIT_PARTS = $(basename $(notdir $(filter-out %_pkg.sv,$(wildcard rtl/$(UNIT)/mo_$(UNIT)*.sv))))

# One unit alone, with the shared packages and parts: make synth-unit UNIT=rx
synth-unit: check-filelist
	@[ -n "$(UNIT)" ] && [ -d rtl/$(UNIT) ] || { echo "error: give UNIT as one of: $(UNITS)"; exit 1; }
	@mkdir -p $(SYNTH_DIR)
	@printf '%s\n' rtl/pkg/mo_pkg.sv rtl/common/mo_ram_pkg.sv $(unit_packages) \
	  $(foreach m,$(COMMON),rtl/common/$(m).sv) \
	  $(filter-out %_pkg.sv,$(wildcard rtl/$(UNIT)/mo_$(UNIT)*.sv)) > $(SYNTH_DIR)/mo_$(UNIT).f
	$(call synth_run,mo_$(UNIT),$(SYNTH_DIR)/mo_$(UNIT).f,$(SYNTH_UNIT_PARTS))

# The whole engine at the small configuration, for a layout under 40,000 cells
SMALL_TOP_FILE := dv/lint/mo_ufshc_small.sv

synth-small: check-filelist
	@mkdir -p $(SYNTH_DIR)
	@{ grep -v '^//' $(RTL_FILELIST); echo $(SMALL_TOP_FILE); } > $(SYNTH_DIR)/mo_ufshc_small.f
	$(call synth_run,mo_ufshc_small,$(SYNTH_DIR)/mo_ufshc_small.f,$(SYNTH_UNITS) mo_ufshc)

# PLACE AND ROUTE
# laypnr stands in for openroad under the stock flow, which takes the netlist of
# make synth (or synth-unit) through SYNTH_NETLIST_FILES in syn/config.mk.
PNR_TOP ?= mo_ufshc
PNR_DIR = $(BUILD)/pnr/$(PNR_TOP)
PNR_FLOW = $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile \
  DESIGN_CONFIG=$(CURDIR)/syn/config.mk DESIGN_NAME=$(PNR_TOP) \
  SYNTH_NETLIST_FILES=$(abspath $(SYNTH_DIR)/$(PNR_TOP)/netlist.v) \
  WORK_HOME=$(abspath $(PNR_DIR)) OPENROAD_EXE=$$(command -v laypnr) NUM_CORES=$(JOBS)

.PHONY: layout pnr pnr-unit pnr-table equiv equiv-routed equiv-units gate-test

# make layout PNR_TOP=mo_tx, after make synth-unit UNIT=tx
# The flow's own folders are cleared first, so no report of an earlier run is read.
layout:
	@[ -n "$(FLOW_HOME)" ] && [ -f "$(FLOW_HOME)/Makefile" ] || { echo "error: FLOW_HOME does not hold the flow"; exit 1; }
	@[ -f $(SYNTH_DIR)/$(PNR_TOP)/netlist.v ] || { echo "error: no netlist for $(PNR_TOP); run synthesis first"; exit 1; }
	@rm -rf $(addprefix $(PNR_DIR)/,logs objects reports results layout_seconds.txt) && mkdir -p $(PNR_DIR)
	@echo "layout: laypnr $(PNR_TOP)"
	@start=$$(date +%s); rc=0; $(PNR_FLOW) finish > $(PNR_DIR)/flow.log 2>&1 || rc=$$?; \
	  echo $$(( $$(date +%s) - start )) > $(PNR_DIR)/layout_seconds.txt; \
	  [ $$rc -eq 0 ] || { tail -40 $(PNR_DIR)/flow.log; echo "error: place and route of $(PNR_TOP) failed"; exit 1; }
	@$(PYTHON) tools/pnr_summary.py $(PNR_DIR)/logs/asap7/$(PNR_TOP)/base

# EQUIVALENCE
# eqcheck proves a netlist against a reference that gatesyn writes from the RTL,
# guided by the stages that every synthesis run leaves beside its netlist. The
# whole design takes EQUIV_TOP=mo_ufshc, a unit its own name after synth-unit.
EQUIV_TOP ?= mo_ufshc
EQUIV_BUDGET ?= 1800
EQUIV_THREADS ?= 4
EQUIV_MEMORY ?= 8
EQUIV_DIR = $(BUILD)/equiv
equiv_sources = $(if $(filter mo_ufshc,$(1)),$(RTL_FILELIST),$(SYNTH_DIR)/$(1).f)
EQUIV_FLAGS = $(addprefix --lib ,$(SYNTH_STD_LIBS) $(SYNTH_MACRO_LIBS)) $(addprefix --macro ,$(ELAB_MACROS)) \
  --budget $(EQUIV_BUDGET) --threads $(EQUIV_THREADS) --memory $(EQUIV_MEMORY)
# Cells without logic that the layout adds
EQUIV_PHYSICAL_CELLS := TAPCELL_ASAP7_75t_R FILLERxp5_ASAP7_75t_R FILLER_ASAP7_75t_R \
  DECAPx1_ASAP7_75t_R DECAPx2_ASAP7_75t_R DECAPx4_ASAP7_75t_R DECAPx6_ASAP7_75t_R DECAPx10_ASAP7_75t_R

# make equiv after make synth, or make equiv EQUIV_TOP=mo_rx after make synth-unit UNIT=rx
equiv:
	@echo "equiv: eqcheck $(EQUIV_TOP)"
	@$(PYTHON) tools/equiv.py --top $(EQUIV_TOP) --sources $(call equiv_sources,$(EQUIV_TOP)) \
	  --netlist $(SYNTH_DIR)/$(EQUIV_TOP)/netlist.v --stages $(SYNTH_DIR)/$(EQUIV_TOP)/stages \
	  --workdir $(EQUIV_DIR)/$(EQUIV_TOP) $(EQUIV_FLAGS)

# make equiv-routed PNR_TOP=mo_rx after make layout PNR_TOP=mo_rx
equiv-routed:
	@echo "equiv: eqcheck routed $(PNR_TOP)"
	@$(PYTHON) tools/equiv.py --top $(PNR_TOP) --sources $(call equiv_sources,$(PNR_TOP)) \
	  --netlist $(PNR_DIR)/results/asap7/$(PNR_TOP)/base/6_final.v --stages $(SYNTH_DIR)/$(PNR_TOP)/stages \
	  --workdir $(EQUIV_DIR)/$(PNR_TOP)_routed $(EQUIV_FLAGS) $(addprefix --ignore-cell ,$(EQUIV_PHYSICAL_CELLS))

# The whole design did not finish inside the memory that a shared machine can
# spare, so each unit is synthesized alone and checked against its own RTL.
EQUIV_UNITS ?= $(UNITS)
EQUIV_LOG = $(BUILD)/equiv_units.txt

equiv-units:
	@mkdir -p $(BUILD)
	@: > $(EQUIV_LOG)
	@for unit in $(EQUIV_UNITS); do \
	  start=$$(date +%s); \
	  if $(MAKE) --no-print-directory synth-unit UNIT=$$unit && \
	    $(MAKE) --no-print-directory equiv EQUIV_TOP=mo_$$unit; then result=passed; else result=FAILED; fi; \
	  echo "mo_$$unit equiv $$result $$(( $$(date +%s) - start )) s" | tee -a $(EQUIV_LOG); \
	done
	@cat $(EQUIV_LOG)
	@! grep -q FAILED $(EQUIV_LOG)

# UNITS LAID OUT ALONE
# The whole engine is far over 40,000 cells, so make pnr lays out every unit
# alone from syn/config.mk and syn/constraints.sdc. Each unit goes through its
# own synthesis, layout and the check of its routed netlist. Every unit runs
# even if an earlier one fails, and the target fails if any did.
PNR_UNITS ?= $(UNITS)
PNR_STEPS_DIR = $(BUILD)/pnr/steps

# make pnr-unit UNIT=rx
# Old results of the unit go first, so the table never shows a stale figure. A
# layout that fails its checks still has its routed netlist checked, where the
# flow wrote one.
pnr-unit:
	@[ -n "$(UNIT)" ] && [ -d rtl/$(UNIT) ] || { echo "error: give UNIT as one of: $(UNITS)"; exit 1; }
	@rm -rf $(BUILD)/pnr/mo_$(UNIT) $(EQUIV_DIR)/mo_$(UNIT)_routed && mkdir -p $(PNR_STEPS_DIR)
	@log=$(PNR_STEPS_DIR)/mo_$(UNIT).txt; : > $$log; failed=0; \
	for step in "synth-unit UNIT=$(UNIT)" "layout PNR_TOP=mo_$(UNIT)" "equiv-routed PNR_TOP=mo_$(UNIT)"; do \
	  start=$$(date +%s); \
	  if $(MAKE) --no-print-directory $$step; then result=passed; else result=FAILED; failed=1; fi; \
	  echo "mo_$(UNIT) $${step%% *} $$result $$(( $$(date +%s) - start )) s" | tee -a $$log; \
	  [ $$result = passed ] || { [ "$${step%% *}" = layout ] && \
	    [ -f $(BUILD)/pnr/mo_$(UNIT)/results/asap7/mo_$(UNIT)/base/6_final.v ]; } || break; \
	done; \
	exit $$failed

pnr:
	@failed=0; \
	for unit in $(PNR_UNITS); do $(MAKE) --no-print-directory pnr-unit UNIT=$$unit || failed=1; done; \
	$(MAKE) --no-print-directory pnr-table || failed=1; \
	exit $$failed

# The table of every unit in PNR_UNITS from the reports as they stand, for
# units laid out by separate pnr-unit calls
pnr-table:
	@mkdir -p $(BUILD)/pnr
	@$(PYTHON) tools/pnr_summary.py --table --build $(BUILD) $(addprefix mo_,$(PNR_UNITS)) \
	  | tee $(BUILD)/pnr/table.md

# GATE-LEVEL TEST
# The top-level testbench runs the synthesized netlist of make synth through a
# wrapper of the same name and ports as the engine. The ASAP7 cell models and
# the macro models are read where they lie, without timing checks or delays, and
# every register starts unknown. Files that bind checks to RTL internals stay out.
GATE_DIR = $(BUILD)/gate
GATE_TEST ?= tur
GATE_SEED ?= 1
GATE_CELL_MODELS = $(sort $(wildcard $(ASAP7_DIR)/verilog/stdcell/asap7sc7p5t_*_RVT_*.v)) \
  $(ASAP7_DIR)/verilog/stdcell/empty.v
GATE_SIM = poppy sim -f $(GATE_DIR)/gate.f --top $(TB_TOP) --timescale 1ns/1ps -nospecify \
  --error-exit 1 --seed $(GATE_SEED) +TEST=$(GATE_TEST) +SEED=$(GATE_SEED)

gate-test:
	@[ -f $(SYNTH_DIR)/mo_ufshc/netlist.v ] || { echo "error: no netlist of mo_ufshc; run make synth first"; exit 1; }
	@for f in $(GATE_CELL_MODELS); do [ -f "$$f" ] || { echo "error: cell model $$f is missing"; exit 1; }; done
	@rm -rf $(GATE_DIR) && mkdir -p $(GATE_DIR)
	@sed 's/^module mo_ufshc(/module mo_ufshc_gates(/' $(SYNTH_DIR)/mo_ufshc/netlist.v > $(GATE_DIR)/netlist.v
	@grep -q '^module mo_ufshc_gates(' $(GATE_DIR)/netlist.v || { echo "error: no mo_ufshc module in the netlist"; exit 1; }
	@{ echo rtl/pkg/mo_pkg.sv; \
	  grep -v -x -e '-f $(RTL_FILELIST)' $(TB_FILELIST) | while read -r line; do \
	    case "$$line" in *.sv) ! grep -qE '^\s*bind\s' "$$line" || continue;; esac; echo "$$line"; done; \
	  echo dv/gate/mo_ufshc.sv; echo $(GATE_DIR)/netlist.v; printf '%s\n' $(GATE_CELL_MODELS); } > $(GATE_DIR)/gate.f
	@echo "gate-test: poppy $(GATE_TEST) seed $(GATE_SEED) on the netlist"
	@start=$$(date +%s); rc=0; $(GATE_SIM) > $(GATE_DIR)/sim.log 2>&1 || rc=$$?; \
	  echo "gate-test: simulator exit $$rc after $$(( $$(date +%s) - start )) s"; \
	  grep -E '^gate: |^TEST PASSED|^cycles ' $(GATE_DIR)/sim.log || true; \
	  [ $$rc -eq 0 ] || { tail -30 $(GATE_DIR)/sim.log; echo "error: gate-level run failed"; exit 1; }; \
	  grep -q '^TEST PASSED $(GATE_TEST)$$' $(GATE_DIR)/sim.log || { echo "error: no TEST PASSED line"; exit 1; }; \
	  grep -q '^gate: control outputs checked on [1-9][0-9]* cycles after reset, unknown on 0$$' \
	    $(GATE_DIR)/sim.log || { echo "error: control outputs unknown or unchecked"; exit 1; }

# MUTANTS
# Each mutant is a different design, so its run gets no shared cache.
MUTANT_SIM_FLAGS := --timescale 1ns/1ps --error-exit 1
MUTANT_TOP_SIM = poppy sim -f $(TB_FILELIST) --top $(TB_TOP) $(MUTANT_SIM_FLAGS) --seed {seed} {plusargs}
MUTANT_UNIT_SIM = poppy sim -f dv/unit/{bench}/tb_{bench}.f --top tb_{bench} $(MUTANT_SIM_FLAGS) --seed {seed} {plusargs}
MUTANT_LINK_SIM_pair = poppy sim $(LINK_PAIR_SOURCES) --top tb_link_pair $(MUTANT_SIM_FLAGS) --seed {seed} {plusargs}
MUTANT_LINK_SIM_peer = poppy sim -I$(LINK_TB_DIR) $(MODEL_FILES) $(link_rtl_sources) $(LINK_TB_DIR)/tb_link_pkg.sv \
  $(LINK_TB_DIR)/tb_link_peer.sv --top tb_link_peer $(MUTANT_SIM_FLAGS) --seed {seed} {plusargs}
MUTANT_LINK_SIM_sender = poppy sim -f dv/link/unit/sender/tb_link_sender.f --top tb_link_sender \
  $(MUTANT_SIM_FLAGS) --seed {seed} {plusargs}
MUTANT_LINK_SIM_framer = poppy sim -f dv/link/unit/framer/tb_link_framer.f --top tb_link_framer \
  $(MUTANT_SIM_FLAGS) --seed {seed} {plusargs}
MUTANT_LINK_SIM_receiver = poppy sim -f dv/link/unit/receiver/tb_receiver.f --top tb_receiver \
  $(MUTANT_SIM_FLAGS) --seed {seed} {plusargs}
MUTANT_LINK_SIM_receiver-odd = poppy sim -f dv/link/unit/receiver/tb_receiver.f --top tb_receiver \
  -DLINK_ODD_BUFFER $(MUTANT_SIM_FLAGS) --seed {seed} {plusargs}

# LINK PEER BENCH IN THE SECOND SIMULATOR
# dv/link/peer.mk adds this suite to the link tests when it is defined.
LINK_PEER_SIM_SUITE = --suite poppy-link-peer $(LINK_PEER_LIST) 0 \
  'poppy sim -I$(LINK_TB_DIR) $(MODEL_FILES) $(link_rtl_sources) $(LINK_TB_DIR)/tb_link_pkg.sv \
  $(LINK_TB_DIR)/tb_link_peer.sv $(LINK_FV_CHECKS) --top tb_link_peer $(POPPY_FLAGS) --seed {seed} {plusargs}'

link-build-peer: sim-prepare

# ENGINE OVER THE LINK
# The link test list of the engine's bench in Poppy: make link-ufshc-sim
LINK_UFSHC_POPPY = poppy sim $(LINK_UFSHC_SOURCES) --top $(TB_TOP) $(POPPY_FLAGS) --seed {seed} {plusargs}

.PHONY: link-ufshc-sim

link-ufshc-sim: sim-prepare
	@[ -f $(LINK_RTL_DIR)/mo_link.sv ] || { echo "error: no link sources in $(LINK_RTL_DIR)"; exit 1; }
	@$(PYTHON) dv/scripts/run_tests.py --jobs $(JOBS) --timeout $(TEST_TIMEOUT) --logdir $(BUILD)/logs \
	  --known $(LINK_UFSHC_KNOWN) $(if $(ONLY),--only $(ONLY)) --first 'poppy-link-ufshc/rw_random' \
	  --suite poppy-link-ufshc $(LINK_UFSHC_TESTLIST) 0 '$(LINK_UFSHC_POPPY)'

# LINK ENGINE: LAYOUT AND GATE-LEVEL TEST
# The link top is small enough to be laid out whole, from the netlist of make
# synth-link, and its routed netlist is checked against the RTL. Every step
# runs even if an earlier one fails, where it has something to work on.
.PHONY: pnr-link gate-test-link

pnr-link:
	@rm -rf $(BUILD)/pnr/mo_link $(EQUIV_DIR)/mo_link_routed && mkdir -p $(PNR_STEPS_DIR)
	@log=$(PNR_STEPS_DIR)/mo_link.txt; : > $$log; failed=0; \
	for step in "synth-link" "layout PNR_TOP=mo_link" "equiv-routed PNR_TOP=mo_link"; do \
	  start=$$(date +%s); \
	  if $(MAKE) --no-print-directory $$step; then result=passed; else result=FAILED; failed=1; fi; \
	  echo "mo_link $${step%% *} $$result $$(( $$(date +%s) - start )) s" | tee -a $$log; \
	  [ $$result = passed ] || { [ "$${step%% *}" = layout ] && \
	    [ -f $(BUILD)/pnr/mo_link/results/asap7/mo_link/base/6_final.v ]; } || break; \
	done; \
	exit $$failed

# The pair bench runs two copies of the netlist of make synth-link in place of
# the RTL, with every register unknown at the start.
LINK_GATE_DIR = $(BUILD)/gate-link
LINK_GATE_TEST ?= pair_random
LINK_GATE_SEED ?= 1
LINK_GATE_SIM = poppy sim -f $(LINK_GATE_DIR)/gate.f --top tb_link_pair --timescale 1ns/1ps -nospecify \
  --error-exit 1 --seed $(LINK_GATE_SEED) +TEST=$(LINK_GATE_TEST) +SEED=$(LINK_GATE_SEED)

gate-test-link:
	@[ -f $(SYNTH_DIR)/mo_link/netlist.v ] || { echo "error: no netlist of mo_link; run make synth-link first"; exit 1; }
	@for f in $(GATE_CELL_MODELS); do [ -f "$$f" ] || { echo "error: cell model $$f is missing"; exit 1; }; done
	@rm -rf $(LINK_GATE_DIR) && mkdir -p $(LINK_GATE_DIR)
	@sed 's/^module mo_link(/module mo_link_gates(/' $(SYNTH_DIR)/mo_link/netlist.v > $(LINK_GATE_DIR)/netlist.v
	@grep -q '^module mo_link_gates(' $(LINK_GATE_DIR)/netlist.v || { echo "error: no mo_link module in the netlist"; exit 1; }
	@printf '%s\n' $(MODEL_FILES) rtl/link/mo_link_pkg.sv $(LINK_TB_COMMON) $(LINK_TB_DIR)/tb_link_pair.sv \
	  dv/gate/mo_link.sv $(LINK_GATE_DIR)/netlist.v $(GATE_CELL_MODELS) > $(LINK_GATE_DIR)/gate.f
	@echo "gate-test-link: poppy $(LINK_GATE_TEST) seed $(LINK_GATE_SEED) on the netlist"
	@start=$$(date +%s); rc=0; $(LINK_GATE_SIM) > $(LINK_GATE_DIR)/sim.log 2>&1 || rc=$$?; \
	  echo "gate-test-link: simulator exit $$rc after $$(( $$(date +%s) - start )) s"; \
	  grep -E '^gate: |^TEST PASSED' $(LINK_GATE_DIR)/sim.log || true; \
	  [ $$rc -eq 0 ] || { tail -30 $(LINK_GATE_DIR)/sim.log; echo "error: gate-level run failed"; exit 1; }; \
	  grep -q '^TEST PASSED $(LINK_GATE_TEST)$$' $(LINK_GATE_DIR)/sim.log || { echo "error: no TEST PASSED line"; exit 1; }; \
	  [ $$(grep -c '^gate: .*control outputs checked on [1-9][0-9]* cycles after reset, unknown on 0$$' \
	    $(LINK_GATE_DIR)/sim.log) -eq 2 ] || { echo "error: link control outputs unknown or unchecked"; exit 1; }

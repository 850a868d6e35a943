HOUSE_TOOLS := gatesyn poppy laypnr eqcheck

# ELAB
# Macro models are trusted and kept as black boxes, because synthesis takes the macros from the platform.
ELAB_MACROS = $(basename $(notdir $(filter-out %/mo_model_ram_sp.sv %/mo_model_ram_2p.sv,$(MODEL_FILES))))
ELAB_FLAGS = --rules chip --no-latches $(addprefix --ours ,$(MODEL_FILES)) $(addprefix --blackbox ,$(ELAB_MACROS))

.PHONY: elab sim-prepare run-sim tool-versions

elab: check-filelist
	@mkdir -p $(BUILD)
	@$(foreach top,$(LINT_TOPS),echo "elab: gatesyn lint $(top)" && \
	  gatesyn lint --top $(top) $(ELAB_FLAGS) -f $(RTL_FILELIST) $(LINT_EXTRA_$(top)) \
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

# $(call synth_run,TOP,FILELIST,KEPT MODULES): one run into $(SYNTH_DIR)/TOP, then the report check.
define synth_run
	@for lib in $(SYNTH_STD_LIBS) $(SYNTH_MACRO_LIBS); do \
	  [ -f "$$lib" ] || { echo "error: Liberty file $$lib is missing"; exit 1; }; done
	@rm -rf $(SYNTH_DIR)/$(1) && mkdir -p $(SYNTH_DIR)/$(1)
	@echo "synth: gatesyn $(1)"
	@SYNTH_LIBS="$(SYNTH_STD_LIBS) $(SYNTH_MACRO_LIBS)" SYNTH_DONT_USE="$(SYNTH_DONT_USE)" \
	  SYNTH_KEEP="$(3)" SYNTH_THREADS=$(SYNTH_THREADS) \
	  gatesyn tools/synth.tcl $(1) $(2) $(SYNTH_SDC) $(SYNTH_DIR)/$(1) > $(SYNTH_DIR)/$(1)/synth.log 2>&1 \
	  || { tail -30 $(SYNTH_DIR)/$(1)/synth.log; echo "error: synthesis of $(1) failed"; exit 1; }
	@$(PYTHON) tools/synth_summary.py $(SYNTH_DIR)/$(1) --top $(1)
endef

.PHONY: synth-unit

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

# PLACE AND ROUTE
# laypnr stands in for openroad under the stock flow, which takes the netlist of
# make synth (or synth-unit) through SYNTH_NETLIST_FILES in syn/config.mk.
PNR_TOP ?= mo_ufshc
PNR_DIR = $(BUILD)/pnr/$(PNR_TOP)
PNR_FLOW = $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile \
  DESIGN_CONFIG=$(CURDIR)/syn/config.mk DESIGN_NAME=$(PNR_TOP) \
  SYNTH_NETLIST_FILES=$(CURDIR)/$(SYNTH_DIR)/$(PNR_TOP)/netlist.v \
  WORK_HOME=$(CURDIR)/$(PNR_DIR) OPENROAD_EXE=$$(command -v laypnr) NUM_CORES=$(JOBS)

.PHONY: pnr

# make pnr PNR_TOP=mo_tx, after make synth-unit UNIT=tx
pnr:
	@[ -n "$(FLOW_HOME)" ] && [ -f "$(FLOW_HOME)/Makefile" ] || { echo "error: FLOW_HOME does not hold the flow"; exit 1; }
	@[ -f $(SYNTH_DIR)/$(PNR_TOP)/netlist.v ] || { echo "error: no netlist for $(PNR_TOP); run synthesis first"; exit 1; }
	@mkdir -p $(PNR_DIR)
	@echo "pnr: laypnr $(PNR_TOP)"
	@$(PNR_FLOW) finish > $(PNR_DIR)/flow.log 2>&1 \
	  || { tail -40 $(PNR_DIR)/flow.log; echo "error: place and route of $(PNR_TOP) failed"; exit 1; }
	@$(PYTHON) tools/pnr_summary.py $(PNR_DIR)/logs/asap7/$(PNR_TOP)/base

# MUTANTS
# Each mutant is a different design, so its run gets no shared cache.
MUTANT_SIM_FLAGS := --timescale 1ns/1ps --error-exit 1
MUTANT_TOP_SIM = poppy sim -f $(TB_FILELIST) --top $(TB_TOP) $(MUTANT_SIM_FLAGS) --seed {seed} {plusargs}
MUTANT_UNIT_SIM = poppy sim -f dv/unit/{bench}/tb_{bench}.f --top tb_{bench} $(MUTANT_SIM_FLAGS) --seed {seed} {plusargs}

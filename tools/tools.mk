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
SIM_QUICK_COUNT ?= 4
SIM_CACHE := $(BUILD)/poppy-cache
POPPY_FLAGS := --timescale 1ns/1ps --cache $(SIM_CACHE) --error-exit 1
POPPY_TOP = poppy sim -f $(TB_FILELIST) --top $(TB_TOP) $(POPPY_FLAGS) --seed {seed}
POPPY_TWO_STATE = --two-state=random:{seed} --two-state-module mo_ufshc

SIM_SUITES = $(foreach b,$(UNIT_BENCHES),--suite poppy-unit-$(b) dv/unit/$(b)/testlist 0 \
    'poppy sim -f dv/unit/$(b)/tb_$(b).f --top tb_$(b) $(POPPY_FLAGS) --seed {seed} {plusargs}') \
  --suite poppy-top $(TESTLIST) $(SIM_QUICK_COUNT) '$(POPPY_TOP) {plusargs}' \
  --suite poppy-top-random-start $(TESTLIST) 1 '$(POPPY_TOP) $(POPPY_TWO_STATE) {plusargs}'

sim-prepare:
	@mkdir -p $(SIM_CACHE)

# One test in Poppy: make run-sim TEST=name SEED=n PLUSARGS='+A=1'
run-sim:
	@[ -n "$(TEST)" ] || { echo "error: give TEST=name"; exit 1; }
	$(subst {seed},$(SEED),$(POPPY_TOP)) +TEST=$(TEST) +SEED=$(SEED) $(PLUSARGS)

tool-versions:
	@for t in gatesyn laypnr poppy eqcheck; do $$t --version; done

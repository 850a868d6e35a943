SHELL := bash
.SHELLFLAGS := -eu -o pipefail -c
.DEFAULT_GOAL := ci

BUILD ?= build
JOBS ?= $(shell nproc)
PYTHON ?= python3

# FILE LISTS
UNITS := regs cpl sqf tag tx rx dma rtt tm
COMMON := mo_fifo mo_skid mo_rr_arb mo_ram_sp_macro mo_ram_tp_macro mo_ram_sp mo_ram_2p

RTL_FILELIST := rtl/mo_ufshc.f
MODEL_FILELIST := rtl/models.f
TB_FILELIST := dv/tb.f

# Packages come first because units may import each other's.
unit_sources = $(sort $(wildcard $(foreach u,$(UNITS),rtl/$(u)/mo_$(u)*.sv)))
unit_packages = $(filter %_pkg.sv,$(unit_sources))
rtl_sources = rtl/pkg/mo_pkg.sv rtl/common/mo_ram_pkg.sv $(unit_packages) \
  $(foreach m,$(COMMON),rtl/common/$(m).sv) \
  $(filter-out %_pkg.sv,$(unit_sources)) rtl/mo_ufshc.sv

MODEL_FILES = $(shell cat $(MODEL_FILELIST))

# LINT
LINT_TOPS := mo_ufshc mo_ufshc_small
LINT_EXTRA_mo_ufshc :=
LINT_EXTRA_mo_ufshc_small := dv/lint/mo_ufshc_small.sv
VERILATOR_LINT_FLAGS := --lint-only -Wall dv/lint/verilator.vlt
# A cast that sizes a value for one configuration is the same type at another,
# so useless-cast warnings are off.
SLANG_FLAGS := -Wextra -Werror -Wno-useless-cast --error-limit 0 -q

# TESTBENCHES
TB_TOP := tb_top
# Test builds leave lint warnings to make lint, which runs on the design alone.
TB_VFLAGS := --binary --timing --assert --timescale 1ns/1ps -Wno-lint -Wno-style \
  --x-assign unique --x-initial unique
TB_RUN_FLAGS := +verilator+rand+reset+2 +verilator+seed+{seed}
UNIT_BENCHES := $(notdir $(patsubst %/,%,$(dir $(wildcard dv/unit/*/testlist))))

TEST_TIMEOUT ?= 900
TESTLIST := dv/tests/testlist
KNOWN_ISSUES := dv/tests/known_issues
ONLY ?=
RUNNER := $(PYTHON) dv/scripts/run_tests.py --jobs $(JOBS) --timeout $(TEST_TIMEOUT) \
  --logdir $(BUILD)/logs --known $(KNOWN_ISSUES) $(if $(ONLY),--only $(ONLY))

# The house tools add their own steps and suites.
include tools/tools.mk

.PHONY: ci lint lint-verilator lint-slang check-filelist filelist elab test test-build \
  test-build-units run model synth check-tools clean

ci: lint elab test

# FILE LIST CHECK
filelist:
	@printf '%s\n' $(rtl_sources) > $(RTL_FILELIST)
	@echo "wrote $(RTL_FILELIST)"

check-filelist:
	@mkdir -p $(BUILD)
	@printf '%s\n' $(rtl_sources) > $(BUILD)/mo_ufshc.f.expected
	@if ! diff -u $(RTL_FILELIST) $(BUILD)/mo_ufshc.f.expected; then \
	  echo "error: $(RTL_FILELIST) differs from the sources in rtl/; run 'make filelist'"; exit 1; fi
	@for f in $$(cat $(RTL_FILELIST) $(MODEL_FILELIST)); do \
	  [ -f "$$f" ] || { echo "error: $$f is named in a file list but missing"; exit 1; }; done
	@for u in $(UNITS); do \
	  ls rtl/$$u/mo_$$u*.sv >/dev/null 2>&1 || { echo "error: unit $$u has no sources in rtl/$$u"; exit 1; }; done

# LINT
lint: check-filelist lint-verilator lint-slang

lint-verilator: check-filelist
	@$(foreach top,$(LINT_TOPS),echo "lint: verilator $(top)" && \
	  verilator $(VERILATOR_LINT_FLAGS) --top-module $(top) \
	    -f $(RTL_FILELIST) -f $(MODEL_FILELIST) $(LINT_EXTRA_$(top)) && ) true

lint-slang: check-filelist
	@$(foreach top,$(LINT_TOPS),echo "lint: slang $(top)" && \
	  slang $(SLANG_FLAGS) --top $(top) -f $(RTL_FILELIST) -f $(MODEL_FILELIST) $(LINT_EXTRA_$(top)) && ) true

# TEST
test-build-units:
	@for bench in $(UNIT_BENCHES); do \
	  echo "build: unit bench $$bench"; mkdir -p $(BUILD)/unit; \
	  verilator $(TB_VFLAGS) --top-module tb_$$bench -f dv/unit/$$bench/tb_$$bench.f \
	    --Mdir $(BUILD)/unit/$$bench -j $(JOBS) -o tb_$$bench > $(BUILD)/unit_$$bench.build.log 2>&1 \
	    || { tail -40 $(BUILD)/unit_$$bench.build.log; echo "error: unit bench $$bench does not build"; exit 1; }; \
	done

test-build:
	@[ -f $(TB_FILELIST) ] || { echo "error: $(TB_FILELIST) is missing, so the top-level testbench cannot be built"; exit 1; }
	@[ -f $(TESTLIST) ] || { echo "error: $(TESTLIST) is missing"; exit 1; }
	@mkdir -p $(BUILD)
	@echo "build: $(TB_TOP)"
	@verilator $(TB_VFLAGS) --top-module $(TB_TOP) -f $(TB_FILELIST) \
	  --Mdir $(BUILD)/tb -j $(JOBS) -o $(TB_TOP) > $(BUILD)/tb.build.log 2>&1 \
	  || { tail -40 $(BUILD)/tb.build.log; echo "error: $(TB_TOP) does not build"; exit 1; }

unit_suites = $(foreach b,$(UNIT_BENCHES),--suite unit-$(b) dv/unit/$(b)/testlist 0 \
  '$(BUILD)/unit/$(b)/tb_$(b) $(TB_RUN_FLAGS) {plusargs}')
top_suite = --suite top $(TESTLIST) 0 '$(BUILD)/tb/$(TB_TOP) $(TB_RUN_FLAGS) {plusargs}'

# Every bench builds before any test runs, so a build failure stops the target.
test: $(BUILD)/.dir
	@$(MAKE) --no-print-directory test-build-units
	@$(MAKE) --no-print-directory test-build
	@$(MAKE) --no-print-directory sim-prepare
	@$(RUNNER) $(unit_suites) $(top_suite) $(SIM_SUITES)

# One test in the top-level testbench: make run TEST=name SEED=n PLUSARGS='+A=1'
SEED ?= 1
PLUSARGS ?=
run: test-build
	@[ -n "$(TEST)" ] || { echo "error: give TEST=name"; exit 1; }
	$(BUILD)/tb/$(TB_TOP) $(subst {seed},$(SEED),$(TB_RUN_FLAGS)) +TEST=$(TEST) +SEED=$(SEED) $(PLUSARGS)

$(BUILD)/.dir:
	@mkdir -p $(BUILD) && touch $@

# SYNTHESIS
synth: check-filelist
	$(call synth_run,mo_ufshc,$(RTL_FILELIST),$(SYNTH_UNITS))

# MODELS
model:
	$(MAKE) -C dv/model

# TOOLS
OPEN_TOOLS := make python3 verilator slang verible-verilog-format g++ perl
check-tools:
	@missing=""; for t in $(OPEN_TOOLS) $(HOUSE_TOOLS); do \
	  command -v $$t >/dev/null 2>&1 || missing="$$missing $$t"; done; \
	if [ -n "$$missing" ]; then echo "error: not on PATH:$$missing"; exit 1; fi; \
	echo "tools: all found"

clean:
	rm -rf $(BUILD)

# LINK-LAYER TESTBENCHES
# LINK_RTL_DIR may point to another copy of the link RTL, so that the benches
# can run against units that are not yet on this branch.
LINK_RTL_DIR ?= rtl/link
LINK_TB_DIR := dv/link/tb
LINK_BUILD := $(BUILD)/link
LINK_PAIR_LIST := dv/link/tests/testlist_pair
LINK_KNOWN_ISSUES := dv/link/tests/known_issues
LINK_RUNNER = $(subst --known $(KNOWN_ISSUES),--known $(LINK_KNOWN_ISSUES),$(RUNNER))

link_rtl_units = $(sort $(wildcard $(LINK_RTL_DIR)/mo_link_*.sv))
link_rtl_sources = rtl/common/mo_ram_pkg.sv $(LINK_RTL_DIR)/mo_link_pkg.sv \
  $(filter-out %/mo_link_pkg.sv,$(filter %_pkg.sv,$(link_rtl_units))) \
  $(foreach m,$(COMMON),rtl/common/$(m).sv) \
  $(filter-out %_pkg.sv,$(link_rtl_units)) $(LINK_RTL_DIR)/mo_link.sv
LINK_TB_COMMON = $(addprefix $(LINK_TB_DIR)/,tb_link_pkg.sv tb_link_model_pkg.sv tb_link_channel.sv)
# The checks of the three link proofs are bound into every link instance of the benches.
LINK_FV_CHECKS := $(addprefix dv/formal/,mo_link_fv_order_check.sv mo_link_fv_credit_check.sv \
  mo_link_fv_replay_check.sv mo_link_fv_props.sv)
LINK_PAIR_SOURCES = $(MODEL_FILES) $(link_rtl_sources) $(LINK_TB_COMMON) $(LINK_TB_DIR)/tb_link_pair.sv \
  $(LINK_FV_CHECKS)

# Other link benches add their builds and suites here.
LINK_BUILDS := link-build-pair
LINK_SUITES = --suite link-pair $(LINK_PAIR_LIST) 0 '$(LINK_BUILD)/pair/tb_link_pair $(TB_RUN_FLAGS) {plusargs}'
LINK_FIRST := --first 'link-pair/perf_errors' --first 'link-pair/pair_sizes' --first 'link-pair/pair_stalls'

.PHONY: link-test link-build link-build-pair link-run

link-build-pair: $(BUILD)/.dir
	$(call tb_build,tb_link_pair,$(LINK_PAIR_SOURCES),$(LINK_BUILD)/pair,$(LINK_BUILD)/pair.build.log,the link pair bench)

link-build:
	@$(MAKE) --no-print-directory $(sub_jobs) $(LINK_BUILDS)

# The second simulator's suites, when the tools include gives them, run in the same call.
link-test: link-build $(BUILD)/.dir sim-prepare
	@$(LINK_RUNNER) $(LINK_FIRST) $(LINK_SUITES) $(LINK_SIM_SUITES)

# One test of the pair bench: make link-run TEST=name SEED=n PLUSARGS='+A=1'
link-run: link-build-pair
	@[ -n "$(TEST)" ] || { echo "error: give TEST=name"; exit 1; }
	$(LINK_BUILD)/pair/tb_link_pair $(subst {seed},$(SEED),$(TB_RUN_FLAGS)) +TEST=$(TEST) +SEED=$(SEED) $(PLUSARGS)
include dv/link/peer.mk

# UNIT BENCHES
# The framer, the sender and the receiver path have benches of their own, each
# with its file list and test list in dv/link/unit.
LINK_UNIT_BENCHES := framer sender receiver
link_unit_top = $(if $(filter framer,$(1)),tb_link_framer,$(if $(filter sender,$(1)),tb_link_sender,tb_receiver))
link_unit_filelist = dv/link/unit/$(1)/$(call link_unit_top,$(1)).f
LINK_UNIT_BUILDS := $(addprefix link-build-unit-,$(LINK_UNIT_BENCHES))

.PHONY: $(LINK_UNIT_BUILDS)

$(LINK_UNIT_BUILDS): link-build-unit-%: $(BUILD)/.dir
	$(call tb_build,$(call link_unit_top,$*),-f $(call link_unit_filelist,$*),$(LINK_BUILD)/unit/$*,$(LINK_BUILD)/unit_$*.build.log,the link $* bench)

LINK_BUILDS += $(LINK_UNIT_BUILDS)
LINK_SUITES += $(foreach b,$(LINK_UNIT_BENCHES),--suite link-unit-$(b) dv/link/unit/$(b)/testlist 0 \
  '$(LINK_BUILD)/unit/$(b)/$(call link_unit_top,$(b)) $(TB_RUN_FLAGS) {plusargs}')
include dv/link/coverage.mk

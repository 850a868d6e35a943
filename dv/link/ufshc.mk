# ENGINE OVER THE LINK
# The engine's top-level testbench built with TB_OVER_LINK, which places two
# link ends and their channels between the engine and the device model. The
# tests are the engine's own, with the same checks.
LINK_UFSHC_TESTLIST := dv/link/tests/testlist_ufshc
LINK_UFSHC_KNOWN := dv/link/tests/known_issues_ufshc
LINK_UFSHC_DIR = $(BUILD)/link_ufshc
# Another copy of the link's sources can be given, for example LINK_RTL_DIR=build/link_rtl.
LINK_RTL_DIR ?= rtl/link
LINK_UFSHC_RTL = $(LINK_RTL_DIR)/mo_link_pkg.sv \
  $(filter-out %_pkg.sv,$(sort $(wildcard $(LINK_RTL_DIR)/mo_link*.sv)))
LINK_UFSHC_SOURCES = -f $(TB_FILELIST) $(LINK_UFSHC_RTL) -f dv/link/ufshc/tb_link_bridge.f +define+TB_OVER_LINK

.PHONY: link-ufshc-build link-ufshc-test link-ufshc-run

link-ufshc-build:
	@[ -f $(LINK_RTL_DIR)/mo_link.sv ] || { echo "error: no link sources in $(LINK_RTL_DIR)"; exit 1; }
	$(call tb_build,$(TB_TOP),$(LINK_UFSHC_SOURCES),$(LINK_UFSHC_DIR),$(BUILD)/link_ufshc.build.log,$(TB_TOP) over the link)

link-ufshc-test: $(BUILD)/.dir
	@$(MAKE) --no-print-directory $(sub_jobs) link-ufshc-build
	@$(PYTHON) dv/scripts/run_tests.py --jobs $(JOBS) --timeout $(TEST_TIMEOUT) --logdir $(BUILD)/logs \
	  --known $(LINK_UFSHC_KNOWN) $(if $(ONLY),--only $(ONLY)) --first 'link-ufshc/rw_random' \
	  --suite link-ufshc $(LINK_UFSHC_TESTLIST) 0 '$(LINK_UFSHC_DIR)/$(TB_TOP) $(TB_RUN_FLAGS) {plusargs}'

# One test: make link-ufshc-run TEST=read_96k SEED=1 PLUSARGS=+LINK_ERRORS
link-ufshc-run: link-ufshc-build
	@[ -n "$(TEST)" ] || { echo "error: give TEST=name"; exit 1; }
	$(LINK_UFSHC_DIR)/$(TB_TOP) $(subst {seed},$(SEED),$(TB_RUN_FLAGS)) +TEST=$(TEST) +SEED=$(SEED) $(PLUSARGS)

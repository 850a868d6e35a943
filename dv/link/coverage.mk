# LINK COVERAGE
# The pair, scripted-peer, framer, sender and receiver benches are built again
# with line and user coverage, their test lists run, and the points of rtl/link
# are scored on their own against dv/coverage/link_exclusions.tsv and
# link_points.tsv. The engine-over-link bench is left out to keep the run
# short, because it builds the whole engine testbench.
LINK_COV_DIR = $(COV_DIR)/link
LINK_COV_VFLAGS = $(COV_VFLAGS) dv/coverage/link_coverage.vlt
LINK_COV_POINTS := dv/coverage/mo_link_cov_points.sv
LINK_COV_FIRST = $(subst link-pair/,cov-link-pair/,$(LINK_FIRST))
LINK_COV_RUN = dv/coverage/run_one.sh --variant $(abspath $(LINK_COV_DIR))/data
LINK_COV_UNITS := framer sender receiver
LINK_UNIT_TOP_framer := tb_link_framer
LINK_UNIT_TOP_sender := tb_link_sender
LINK_UNIT_TOP_receiver := tb_receiver

LINK_COV_BUILDS := $(addprefix coverage-link-build-,pair peer $(LINK_COV_UNITS))
link_cov_unit_suites = $(foreach b,$(LINK_COV_UNITS),--suite cov-link-$(b) dv/link/unit/$(b)/testlist 0 \
  '$(LINK_COV_RUN) $(LINK_COV_DIR)/$(b)/$(LINK_UNIT_TOP_$(b)) $(TB_RUN_FLAGS) {plusargs}')
LINK_COV_SUITES = --suite cov-link-pair $(LINK_PAIR_LIST) 0 \
    '$(LINK_COV_RUN) $(LINK_COV_DIR)/pair/tb_link_pair $(TB_RUN_FLAGS) {plusargs}' \
  --suite cov-link-peer $(LINK_PEER_LIST) 0 \
    '$(LINK_COV_RUN) $(LINK_COV_DIR)/peer/tb_link_peer $(TB_RUN_FLAGS) {plusargs}' \
  $(link_cov_unit_suites)

.PHONY: coverage-link coverage-link-build coverage-link-report $(LINK_COV_BUILDS)

coverage: coverage-link

coverage-link-build:
	@$(MAKE) --no-print-directory $(sub_jobs) $(LINK_COV_BUILDS)

coverage-link-build-pair: $(BUILD)/.dir
	$(call tb_build,tb_link_pair,$(LINK_PAIR_SOURCES) $(LINK_COV_POINTS),$(LINK_COV_DIR)/pair,$(LINK_COV_DIR)/pair.build.log,the link pair bench with coverage,$(LINK_COV_VFLAGS))

coverage-link-build-peer: $(BUILD)/.dir
	$(call tb_build,tb_link_peer,$(LINK_PEER_SOURCES) $(LINK_COV_POINTS),$(LINK_COV_DIR)/peer,$(LINK_COV_DIR)/peer.build.log,the link peer bench with coverage,$(LINK_COV_VFLAGS))

$(addprefix coverage-link-build-,$(LINK_COV_UNITS)): coverage-link-build-%: $(BUILD)/.dir
	$(call tb_build,$(LINK_UNIT_TOP_$*),-f dv/link/unit/$*/$(LINK_UNIT_TOP_$*).f $(LINK_COV_POINTS),$(LINK_COV_DIR)/$*,$(LINK_COV_DIR)/$*.build.log,the link $* bench with coverage,$(LINK_COV_VFLAGS))

# As for the engine, the report runs whatever the test result.
coverage-link: coverage-link-build
	@rm -rf $(LINK_COV_DIR)/data $(LINK_COV_DIR)/logs
	@status=0; $(LINK_RUNNER) --logdir $(LINK_COV_DIR)/logs $(LINK_COV_FIRST) $(LINK_COV_SUITES) || status=1; \
	$(MAKE) --no-print-directory coverage-link-report || status=1; exit $$status

coverage-link-report:
	@ls $(LINK_COV_DIR)/data/*.dat >/dev/null 2>&1 || { echo "error: no coverage data in $(LINK_COV_DIR)/data"; exit 1; }
	@verilator_coverage --write $(LINK_COV_DIR)/merged.dat $(LINK_COV_DIR)/data/*.dat
	@verilator_coverage --annotate $(LINK_COV_DIR)/annotated --annotate-min 1 $(LINK_COV_DIR)/merged.dat > /dev/null
	@$(PYTHON) dv/coverage/report.py $(LINK_COV_DIR)/merged.dat --files 'rtl/link/*' \
	  --exclusions dv/coverage/link_exclusions.tsv --points dv/coverage/link_points.tsv \
	  --known dv/coverage/link_known_misses --min $(COV_MIN) --out $(LINK_COV_DIR)/report.txt

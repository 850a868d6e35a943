# SCRIPTED-PEER BENCH
# One block against a peer scripted in the testbench.
LINK_FILELIST ?= rtl/link/mo_link.f
LINK_PEER_DIR = $(BUILD)/link/peer
LINK_PEER_TESTLIST := dv/link/tests/testlist_peer
LINK_PEER_SOURCES = -Idv/link/tb -f $(LINK_FILELIST) $(MODEL_FILES) dv/link/tb/tb_link_pkg.sv \
  dv/link/tb/tb_link_peer.sv
LINK_PEER_SUITE = --suite link-peer $(LINK_PEER_TESTLIST) 0 \
  '$(LINK_PEER_DIR)/tb_link_peer $(TB_RUN_FLAGS) {plusargs}'

.PHONY: link-peer-build link-peer-test link-peer-run

link-peer-build:
	@[ -f $(LINK_FILELIST) ] || { echo "error: $(LINK_FILELIST) is missing"; exit 1; }
	$(call tb_build,tb_link_peer,$(LINK_PEER_SOURCES),$(LINK_PEER_DIR),$(BUILD)/link_peer.build.log,link peer bench)

link-peer-test: $(BUILD)/.dir
	@$(MAKE) --no-print-directory $(sub_jobs) link-peer-build
	@$(RUNNER) $(LINK_PEER_SUITE)

# One test: make link-peer-run TEST=name SEED=n PLUSARGS='+KIND=1'
link-peer-run: link-peer-build
	$(LINK_PEER_DIR)/tb_link_peer $(subst {seed},$(SEED),$(TB_RUN_FLAGS)) +TEST=$(TEST) +SEED=$(SEED) $(PLUSARGS)

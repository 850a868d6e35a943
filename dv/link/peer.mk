# SCRIPTED-PEER BENCH
# One block against a peer scripted in the testbench. This file is included at
# the end of dv/link/link.mk and takes its sources and build folder from there.
LINK_PEER_LIST := dv/link/tests/testlist_peer
# The bench is compiled without optimization. Each test is one process of many
# inlined waits, and with optimization on one such file was still compiling
# after seven minutes. Unoptimized, the build takes about two minutes and the
# longest test runs in a few seconds.
LINK_PEER_SOURCES = -CFLAGS -O0 -I$(LINK_TB_DIR) $(MODEL_FILES) $(link_rtl_sources) \
  $(LINK_TB_DIR)/tb_link_pkg.sv $(LINK_TB_DIR)/tb_link_peer.sv $(LINK_FV_CHECKS)

LINK_BUILDS += link-build-peer
LINK_SUITES += --suite link-peer $(LINK_PEER_LIST) 0 \
  '$(LINK_BUILD)/peer/tb_link_peer $(TB_RUN_FLAGS) {plusargs}'
LINK_SIM_SUITES += $(LINK_PEER_SIM_SUITE)

.PHONY: link-build-peer link-peer-run

link-build-peer: $(BUILD)/.dir
	$(call tb_build,tb_link_peer,$(LINK_PEER_SOURCES),$(LINK_BUILD)/peer,$(LINK_BUILD)/peer.build.log,the link peer bench)

# One test of the peer bench: make link-peer-run TEST=name SEED=n PLUSARGS='+KIND=1'
link-peer-run: link-build-peer
	@[ -n "$(TEST)" ] || { echo "error: give TEST=name"; exit 1; }
	$(LINK_BUILD)/peer/tb_link_peer $(subst {seed},$(SEED),$(TB_RUN_FLAGS)) +TEST=$(TEST) +SEED=$(SEED) $(PLUSARGS)

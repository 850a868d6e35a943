RUMUR      ?= rumur
CC         ?= gcc
CFLAGS     ?= -O2 -mcx16
BUILD      ?= /tmp/mo-model
TIME_LIMIT ?= 300

SRC := $(abspath $(dir $(lastword $(MAKEFILE_LIST))))
MODELS := $(SRC)/tag_protocol.m $(SRC)/recovery_pipeline.m $(SRC)/link_protocol.m

# RUNS
# Each run is a copy of one model with some constants edited, so the .m
# files always hold the rules the engine follows.
tag_software_model    := tag_protocol
tag_software_edits    :=
tag_escalation_model  := tag_protocol
tag_escalation_edits  := SOFTWARE_TM=false ESCALATION=true
tag_descriptors_model := tag_protocol
tag_descriptors_edits := SOFTWARE_TM=false SQ_FRONT_END=true READS=true \
                         STRAY=true WriteUnits=2 CHECK_LIVENESS=true
pipe_receive_model    := recovery_pipeline
pipe_receive_edits    := RECOVERY=false
pipe_recovery_model   := recovery_pipeline
pipe_recovery_edits   := Segments=1

link_traffic_model    := link_protocol
link_traffic_edits    := ResetBudget=0
link_reset_model      := link_protocol
link_reset_edits      := NumPackets=1
link_two_way_model    := link_protocol
link_two_way_edits    := Senders=2 NumPackets=1 PacketFrames=1 Window=2 \
                         ResetBudget=0
link_resets_model     := link_protocol
link_resets_edits     := NumPackets=1 ResetBudget=2
link_bringup_model    := link_protocol
link_bringup_edits    := NumPackets=1 REFRESH=false CHECK_DRAIN=false
link_reset_short_quiet_model := link_protocol
link_reset_short_quiet_edits := NumPackets=1 FIX_QUIET_TIME=false

RUNS := tag_software tag_escalation tag_descriptors pipe_receive pipe_recovery \
        link_traffic link_reset link_resets link_two_way link_bringup \
        link_reset_short_quiet

# COUNTEREXAMPLES (directed test, run, rule switched back)
CEX := \
  tm_reject_names_slot:tag_software:FIX_TM_REJECT=false \
  tm_software_timeout:tag_software:FIX_TM_TIMEOUT=false \
  tm_stale_answer_after_timeout:tag_software:FIX_TM_SEQUENCE=false \
  tm_abort_targets_query_tag:tag_software:FIX_SCSI_SCOPE=false \
  tm_abort_unsent_command:tag_software:FIX_RETIRE_HOLD=false \
  tm_abort_answered_unsent_command:tag_software:FIX_TX_DROP_ANSWERED=false \
  esc_step_after_answer:tag_escalation:FIX_ESC_STEP=false \
  rx_answer_wrong_kind:tag_descriptors:FIX_ANSWER_KIND=false \
  sq_head_out_of_order_fetch:tag_descriptors:FIX_SQ_HEAD=false \
  dout_grant_after_check_condition:tag_descriptors:FIX_GRANT_DISCARD=false \
  rx_back_to_back_rtt:pipe_receive:FIX_FORWARD=false \
  cpl_single_pick_long_write:pipe_receive:FIX_RETIRING=false \
  dout_early_answer_discards_grant:pipe_receive:FIX_ANSWER_DISCARD=false \
  tm_failed_abort_after_lost_traffic:pipe_recovery:FIX_LOST_EXPIRES=false \
  esc_two_tags_expire_together:pipe_recovery:FIX_STICKY_EXPIRED=false \
  tm_lu_reset_command_on_wire:pipe_recovery:SENT_AT=0 \
  tm_lu_reset_command_offered:pipe_recovery:SENT_AT=1 \
  tm_walk_join_mid_pass:pipe_recovery:FIX_JOIN_WALK=false \
  link_restart_stale_pairing:link_reset_short_quiet:FIX_PHASE_ECHO=false \
  link_reset_phase_repeats:link_resets:FIX_QUIET_TIME=false \
  link_peer_restart_unseen:link_reset:FIX_DOWN_ON_INIT=false \
  link_bringup_lost_init:link_bringup:FIX_AFC_ON_UP=false \
  link_first_credit_from_init:link_traffic:FIX_WAIT_FOR_AFC=false \
  link_down_partial_packet:link_traffic:FIX_RX_FLUSH=false \
  link_down_tail_after_cut:link_traffic:FIX_FIRST_FLAG=false \
  link_afc_at_session_start:link_traffic:FIX_AFC_RANGE=false \
  link_nac_names_next_frame:link_traffic:FIX_NAC_RANGE=false \
  link_credit_overrun:link_traffic:FIX_CREDIT_CHECK=false

.PHONY: model counterexamples check-tools clean

model: check-tools $(addprefix $(BUILD)/,$(addsuffix .pass,$(RUNS)))
	@echo "model: all runs passed"
	@cat $(addprefix $(BUILD)/,$(addsuffix .summary,$(RUNS)))

counterexamples: check-tools $(foreach c,$(CEX),$(BUILD)/cex/$(word 1,$(subst :, ,$(c))).fail)
	@echo "counterexamples: every switched-back rule failed as expected"

check-tools:
	@command -v $(RUMUR) >/dev/null 2>&1 || \
	  { echo "error: $(RUMUR) not found on PATH (Debian package rumur)"; exit 1; }
	@command -v $(CC) >/dev/null 2>&1 || \
	  { echo "error: $(CC) not found on PATH"; exit 1; }

# Write a copy of a model with constants replaced: NAME=VALUE becomes
# "  NAME: VALUE;" in the const block.
define edit_model
	mkdir -p $(dir $(2))
	cp $(SRC)/$(1).m $(2)
	for e in $(3); do \
	  name=$${e%%=*}; value=$${e#*=}; \
	  grep -q "^  $$name: " $(2) || { echo "error: no constant $$name in $(1).m"; exit 1; }; \
	  sed -i "s/^  $$name: [^;]*;/  $$name: $$value;/" $(2); \
	done
endef

# Generate, compile and run one model copy; $(2) is the output stem.
define build_and_run
	$(RUMUR) --quiet --deadlock-detection stuttering --output $(2).c $(1)
	$(CC) $(CFLAGS) -o $(2) $(2).c -lpthread
	start=$$(date +%s); \
	timeout $(TIME_LIMIT) $(2) > $(2).log 2>&1; status=$$?; \
	echo $$(( $$(date +%s) - start )) > $(2).seconds; \
	echo $$status > $(2).status
endef

$(BUILD)/%.pass: $(MODELS) $(SRC)/Makefile
	$(call edit_model,$($*_model),$(BUILD)/$*.m,$($*_edits))
	$(call build_and_run,$(BUILD)/$*.m,$(BUILD)/$*)
	@status=$$(cat $(BUILD)/$*.status); \
	if [ $$status -eq 124 ]; then \
	  echo "error: $* ran past $(TIME_LIMIT) s"; exit 1; fi; \
	if [ $$status -ne 0 ] || ! grep -q "No error found" $(BUILD)/$*.log; then \
	  grep -A3 "error trace for" $(BUILD)/$*.log; \
	  echo "error: $* failed, see $(BUILD)/$*.log"; exit 1; fi
	@printf "%-18s %12s states %6s s\n" $* \
	  "$$(grep -o '[0-9]* states' $(BUILD)/$*.log | tail -1 | cut -d' ' -f1)" \
	  "$$(cat $(BUILD)/$*.seconds)" > $(BUILD)/$*.summary
	@touch $@

# A counterexample run passes only if the verifier reports an error or a
# violated liveness property, and keeps the trace as the directed test's
# stimulus.
$(BUILD)/cex/%.fail: $(MODELS) $(SRC)/Makefile
	$(eval entry := $(filter $*:%,$(CEX)))
	$(eval run := $(word 2,$(subst :, ,$(entry))))
	$(eval edit := $(word 3,$(subst :, ,$(entry))))
	$(call edit_model,$($(run)_model),$(BUILD)/cex/$*.m,$($(run)_edits) $(edit))
	$(call build_and_run,$(BUILD)/cex/$*.m,$(BUILD)/cex/$*)
	@if ! grep -q "error trace for\|liveness property .* violated" $(BUILD)/cex/$*.log; then \
	  echo "error: $* found no counterexample"; exit 1; fi
	@if grep -A2 "error trace for" $(BUILD)/cex/$*.log | grep -q "undefined\|overflow"; then \
	  echo "error: $* stopped on a model fault, not a property"; exit 1; fi
	@if grep -q "error trace for" $(BUILD)/cex/$*.log; then \
	  sed -n '/error trace for/,/End of the error trace/p' $(BUILD)/cex/$*.log \
	    > $(BUILD)/cex/$*.trace; \
	  line=3; \
	else \
	  sed -n '/liveness property .* violated/,/^=====/p' $(BUILD)/cex/$*.log \
	    > $(BUILD)/cex/$*.trace; \
	  line=1; \
	fi; \
	echo "$*: $$(sed -n "$${line}p" $(BUILD)/cex/$*.trace | sed 's/^[[:space:]]*//')"
	@touch $@

clean:
	rm -rf $(BUILD)

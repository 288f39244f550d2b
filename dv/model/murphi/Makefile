# Murphi models of the link protocol, the map swap and the binaural link and mailbox

BUILD ?= build
SRC := $(abspath $(dir $(lastword $(MAKEFILE_LIST))))
CFLAGS := -std=c11 -O2 -mcx16
LIMIT := 300

MODELS := link_protocol map_swap binaural_lock binaural_mail

# The binaural models share the machine with other jobs, so their verifiers get two threads
RUMUR_FLAGS_binaural_lock := --threads 2
RUMUR_FLAGS_binaural_mail := --threads 2

# Link protocol at the RTL's sizes: 16 sequence numbers, 4 valid frames to lock
FULL_EDIT := s/SeqMod: 4;/SeqMod: 16;/; s/GoodNeeded: 2;/GoodNeeded: 4;/

# Rejected alternatives: each copy must fail with the quoted message
CE_NAMES := reset_no_quiet fail_no_relock untimed_retry stim_at_implant poison_to_done
CE_MODEL_reset_no_quiet := link_protocol
CE_EDIT_reset_no_quiet := s/ResetQuiet: true/ResetQuiet: false/
CE_TEXT_reset_no_quiet := new command swallowed as a repeat
CE_MODEL_fail_no_relock := link_protocol
CE_EDIT_fail_no_relock := s/FailRelock: true/FailRelock: false/
CE_TEXT_fail_no_relock := new command swallowed as a repeat
CE_MODEL_untimed_retry := link_protocol
CE_EDIT_untimed_retry := s/TimedRetry: true/TimedRetry: false/
CE_TEXT_untimed_retry := new command swallowed as a repeat
CE_MODEL_stim_at_implant := link_protocol
CE_EDIT_stim_at_implant := s/CheckAtImplant: false/CheckAtImplant: true/
CE_TEXT_stim_at_implant := stimulation taken while the supervisor is not locked
CE_MODEL_poison_to_done := map_swap
CE_EDIT_poison_to_done := s/PoisonToBoundary: true/PoisonToBoundary: false/
CE_TEXT_poison_to_done := list from a faulty pass plays

# Deliberate test faults in copies of the binaural models: each copy must stop with the
# quoted message, which shows that the check can fail
BIN_CE_NAMES := bin_equal_roles bin_jump_not_late bin_disable_not_late bin_only_at_s \
  bin_swap_early bin_learn_from_frame bin_no_realign bin_number_at_write bin_no_hold \
  bin_no_number_check bin_unnumbered bin_byte_counts_itself bin_count_not_advanced
CE_NAMES += $(BIN_CE_NAMES)
CE_MODEL_bin_equal_roles := binaural_lock
CE_EDIT_bin_equal_roles := s/RoleCheck: true/RoleCheck: false/; s/FarLeader: true/FarLeader: false/
CE_TEXT_bin_equal_roles := lock with equal roles
CE_MODEL_bin_jump_not_late := binaural_lock
CE_EDIT_bin_jump_not_late := s/JumpLate: true/JumpLate: false/
CE_TEXT_bin_jump_not_late := timed commit swapped after a count jump without a late event
CE_MODEL_bin_disable_not_late := binaural_lock
CE_EDIT_bin_disable_not_late := s/DisableLate: true/DisableLate: false/
CE_TEXT_bin_disable_not_late := timed commit waits for a shared count that is no longer valid
CE_MODEL_bin_only_at_s := binaural_lock
CE_EDIT_bin_only_at_s := s/AtOrAfter: true/AtOrAfter: false/
CE_TEXT_bin_only_at_s := timed commit missed its first compute tick at or after S
CE_MODEL_bin_swap_early := binaural_lock
CE_EDIT_bin_swap_early := s/SwapEarly: false/SwapEarly: true/
CE_TEXT_bin_swap_early := timed commit swapped before S
CE_MODEL_bin_learn_from_frame := binaural_lock
CE_EDIT_bin_learn_from_frame := s/LearnAligned: true/LearnAligned: false/
CE_TEXT_bin_learn_from_frame := follower's shared count off the leader's by more than a slot
CE_MODEL_bin_no_realign := binaural_lock
CE_EDIT_bin_no_realign := s/Realign: true/Realign: false/
CE_TEXT_bin_no_realign := complementary roles lock
CE_MODEL_bin_number_at_write := binaural_mail
CE_EDIT_bin_number_at_write := s/NumberAtStart: true/NumberAtStart: false/
CE_TEXT_bin_number_at_write := messages neither delivered nor counted, or counted twice
CE_MODEL_bin_no_hold := binaural_mail
CE_EDIT_bin_no_hold := s/HoldMail: true/HoldMail: false/
CE_TEXT_bin_no_hold := messages neither delivered nor counted, or counted twice
CE_MODEL_bin_no_number_check := binaural_mail
CE_EDIT_bin_no_number_check := s/NumCheck: true/NumCheck: false/
CE_TEXT_bin_no_number_check := bytes of two messages spliced
CE_MODEL_bin_unnumbered := binaural_mail
CE_EDIT_bin_unnumbered := s/if NumberAtStart then tx_num := NextNum(tx_num); endif;//
CE_TEXT_bin_unnumbered := mailbox byte with number 0
CE_MODEL_bin_byte_counts_itself := binaural_mail
CE_EDIT_bin_byte_counts_itself := s/Span(rx_expect, f.num))/Span(rx_expect, NextNum(f.num)))/
CE_TEXT_bin_byte_counts_itself := byte of a message that was already delivered or counted
CE_MODEL_bin_count_not_advanced := binaural_mail
CE_EDIT_bin_count_not_advanced := s/CountStep: 1;/CountStep: 0;/
CE_TEXT_bin_count_not_advanced := messages are delivered

# Reached transitions: each copy stops where a status frame with the implant's locked bit
# clear drops a relocking or a locked supervisor
REACH_NAMES := unlocked_relocking unlocked_locked
CE_MODEL_unlocked_relocking := link_protocol
CE_EDIT_unlocked_relocking := /m.kind = MStatus & !m.locked then/{n;s/EnterLost();/error "relocking link dropped by the locked bit";/}
CE_TEXT_unlocked_relocking := relocking link dropped by the locked bit
CE_MODEL_unlocked_locked := link_protocol
CE_EDIT_unlocked_locked := /^      if !m.locked then/{n;s/EnterLost();/error "locked link dropped by the locked bit";/}
CE_TEXT_unlocked_locked := locked link dropped by the locked bit

# Findings: each copy drops one assumption of the binaural runs and must stop with the
# counterexample that the assumption keeps out
FINDING_NAMES := bin_stale_lock bin_reset_in_window bin_unseen_reset
CE_MODEL_bin_stale_lock := binaural_lock
CE_EDIT_bin_stale_lock := s/ \& !side\[s\]\.stale)/)/
CE_TEXT_bin_stale_lock := follower's shared count off the leader's by more than a slot
CE_MODEL_bin_reset_in_window := binaural_lock
CE_EDIT_bin_reset_in_window := s/ResetUnaligns: true/ResetUnaligns: false/
CE_TEXT_bin_reset_in_window := follower keeps a stale shared count while it hears the reset leader
CE_MODEL_bin_unseen_reset := binaural_mail
CE_EDIT_bin_unseen_reset := s/ResetSeen: true/ResetSeen: false/
CE_TEXT_bin_unseen_reset := bytes of two messages spliced

.PHONY: run models full counterexamples reached findings clean

run: models full counterexamples reached findings

models: $(addprefix $(BUILD)/,$(addsuffix .pass,$(MODELS)))

full: $(BUILD)/link_protocol_full.pass

counterexamples: $(addprefix $(BUILD)/ce_,$(addsuffix .pass,$(CE_NAMES)))

reached: $(addprefix $(BUILD)/ce_,$(addsuffix .pass,$(REACH_NAMES)))

findings: $(addprefix $(BUILD)/ce_,$(addsuffix .pass,$(FINDING_NAMES)))

$(BUILD):
	mkdir -p $@

$(BUILD)/%.pass: $(SRC)/%.m | $(BUILD)
	rumur $(RUMUR_FLAGS_$*) --output $(BUILD)/$*.c $<
	$(CC) $(CFLAGS) -o $(BUILD)/$* $(BUILD)/$*.c -lpthread
	timeout $(LIMIT) $(BUILD)/$* > $(BUILD)/$*.log 2>&1 || { tail -40 $(BUILD)/$*.log; exit 1; }
	grep -q "No error found" $(BUILD)/$*.log
	grep -A3 "^State Space Explored" $(BUILD)/$*.log | tail -n +2 | tee $@

$(BUILD)/link_protocol_full.m: $(SRC)/link_protocol.m | $(BUILD)
	sed '$(FULL_EDIT)' $< > $@
	! cmp -s $< $@

$(BUILD)/link_protocol_full.pass: $(BUILD)/link_protocol_full.m
	rumur --output $(BUILD)/link_protocol_full.c $<
	$(CC) $(CFLAGS) -o $(BUILD)/link_protocol_full $(BUILD)/link_protocol_full.c -lpthread
	timeout $(LIMIT) $(BUILD)/link_protocol_full > $(BUILD)/link_protocol_full.log 2>&1 || { tail -40 $(BUILD)/link_protocol_full.log; exit 1; }
	grep -q "No error found" $(BUILD)/link_protocol_full.log
	grep -A3 "^State Space Explored" $(BUILD)/link_protocol_full.log | tail -n +2 | tee $@

# A copy with one switch flipped; the verifier must stop with the expected message
$(BUILD)/ce_%.pass: | $(BUILD)
	sed '$(CE_EDIT_$*)' $(SRC)/$(CE_MODEL_$*).m > $(BUILD)/ce_$*.m
	! cmp -s $(SRC)/$(CE_MODEL_$*).m $(BUILD)/ce_$*.m
	rumur $(RUMUR_FLAGS_$(CE_MODEL_$*)) --output $(BUILD)/ce_$*.c $(BUILD)/ce_$*.m
	$(CC) $(CFLAGS) -o $(BUILD)/ce_$* $(BUILD)/ce_$*.c -lpthread
	! timeout $(LIMIT) $(BUILD)/ce_$* > $(BUILD)/ce_$*.log 2>&1
	grep -q "$(CE_TEXT_$*)" $(BUILD)/ce_$*.log
	grep -c "^Rule" $(BUILD)/ce_$*.log | sed 's/^/trace steps: /' | tee $@

clean:
	rm -rf $(BUILD)

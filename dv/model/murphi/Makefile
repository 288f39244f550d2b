# Murphi models of the link protocol, the map swap and the binaural link

BUILD ?= build
SRC := $(abspath $(dir $(lastword $(MAKEFILE_LIST))))
CFLAGS := -std=c11 -O2 -mcx16
LIMIT := 300

MODELS := link_protocol map_swap binaural_link

# Link protocol at the RTL's sizes: 16 sequence numbers, 4 valid frames to lock
FULL_EDIT := s/SeqMod: 4;/SeqMod: 16;/; s/GoodNeeded: 2;/GoodNeeded: 4;/

# Binaural link, second run: the timed commit with the mailbox off and a longer count
BIN_COMMIT_EDIT := s/^  CountMod: 4;/  CountMod: 8;/; s/^  CheckMail: true;/  CheckMail: false;/; s/^  CheckCommit: false;/  CheckCommit: true;/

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

# Reached transitions: each copy stops where a status frame with the implant's locked bit
# clear drops a relocking or a locked supervisor
REACH_NAMES := unlocked_relocking unlocked_locked
CE_MODEL_unlocked_relocking := link_protocol
CE_EDIT_unlocked_relocking := /m.kind = MStatus & !m.locked then/{n;s/EnterLost();/error "relocking link dropped by the locked bit";/}
CE_TEXT_unlocked_relocking := relocking link dropped by the locked bit
CE_MODEL_unlocked_locked := link_protocol
CE_EDIT_unlocked_locked := /^      if !m.locked then/{n;s/EnterLost();/error "locked link dropped by the locked bit";/}
CE_TEXT_unlocked_locked := locked link dropped by the locked bit

.PHONY: run models full counterexamples reached clean

run: models full counterexamples reached

models: $(addprefix $(BUILD)/,$(addsuffix .pass,$(MODELS)))

full: $(BUILD)/link_protocol_full.pass $(BUILD)/binaural_commit.pass

counterexamples: $(addprefix $(BUILD)/ce_,$(addsuffix .pass,$(CE_NAMES)))

reached: $(addprefix $(BUILD)/ce_,$(addsuffix .pass,$(REACH_NAMES)))

$(BUILD):
	mkdir -p $@

$(BUILD)/%.pass: $(SRC)/%.m | $(BUILD)
	rumur --output $(BUILD)/$*.c $<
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

$(BUILD)/binaural_commit.m: $(SRC)/binaural_link.m | $(BUILD)
	sed '$(BIN_COMMIT_EDIT)' $< > $@
	! cmp -s $< $@

$(BUILD)/binaural_commit.pass: $(BUILD)/binaural_commit.m
	rumur --output $(BUILD)/binaural_commit.c $<
	$(CC) $(CFLAGS) -o $(BUILD)/binaural_commit $(BUILD)/binaural_commit.c -lpthread
	timeout $(LIMIT) $(BUILD)/binaural_commit > $(BUILD)/binaural_commit.log 2>&1 || { tail -40 $(BUILD)/binaural_commit.log; exit 1; }
	grep -q "No error found" $(BUILD)/binaural_commit.log
	grep -A3 "^State Space Explored" $(BUILD)/binaural_commit.log | tail -n +2 | tee $@

# A copy with one switch flipped; the verifier must stop with the expected message
$(BUILD)/ce_%.pass: | $(BUILD)
	sed '$(CE_EDIT_$*)' $(SRC)/$(CE_MODEL_$*).m > $(BUILD)/ce_$*.m
	! cmp -s $(SRC)/$(CE_MODEL_$*).m $(BUILD)/ce_$*.m
	rumur --output $(BUILD)/ce_$*.c $(BUILD)/ce_$*.m
	$(CC) $(CFLAGS) -o $(BUILD)/ce_$* $(BUILD)/ce_$*.c -lpthread
	! timeout $(LIMIT) $(BUILD)/ce_$* > $(BUILD)/ce_$*.log 2>&1
	grep -q "$(CE_TEXT_$*)" $(BUILD)/ce_$*.log
	grep -c "^Rule" $(BUILD)/ce_$*.log | sed 's/^/trace steps: /' | tee $@

clean:
	rm -rf $(BUILD)

# Formal proofs with SymbiYosys, run as make run BUILD=DIR

BUILD ?= ../../build/formal
OUT := $(abspath $(BUILD))

# Every proof as directory:task
PROOFS := \
  fifo:prove \
  fifo:cover \
  event_log:prove \
  event_log:cover \
  map_swap:order_alternate \
  map_swap:order_free \
  map_swap:banks \
  map_swap:cover \
  scheduler:prove \
  scheduler:cover \
  mac_reads:prove \
  mac_reads:cover \
  handover:prove \
  handover:cover \
  slot_bound:prove \
  slot_bound:cover \
  slot_bound:requests \
  slot_bound:requests_cover \
  mailbox:prove \
  mailbox:cover \
  ac_clamp:prove \
  ac_clamp:cover \
  rcv_mute:prove \
  rcv_mute:cover \
  rcv_mute:sdm_prove \
  rcv_mute:sdm_cover

TARGETS := $(addprefix proof-,$(subst :,.,$(PROOFS)))

.PHONY: run clean $(TARGETS)

run: $(TARGETS)
	@echo "Formal results:"
	@cat $(foreach p,$(subst :,.,$(PROOFS)),$(OUT)/$(p).result)
	@! grep -qv ' PASS ' $(foreach p,$(subst :,.,$(PROOFS)),$(OUT)/$(p).result)

# A proof passes only on a PASS status from sby. Anything else, a missing status line
# included, is written to the result file as it is, and run fails on it.
$(TARGETS): proof-%:
	@mkdir -p $(OUT)
	@dir=$(word 1,$(subst ., ,$*)); task=$(word 2,$(subst ., ,$*)); \
	start=$$(date +%s); \
	(cd $$dir && sby -f -d $(OUT)/$* $$dir.sby $$task) > $(OUT)/$*.log 2>&1; \
	rc=$$?; end=$$(date +%s); \
	if [ $$rc -eq 0 ] && grep -q 'DONE (PASS, rc=0)' $(OUT)/$*.log; then status=PASS; \
	else status=$$(grep -o 'DONE ([A-Z]*' $(OUT)/$*.log | tail -1 | cut -c7-); status=$${status:-ERROR}; fi; \
	echo "$$dir $$task $$status $$((end - start)) s" > $(OUT)/$*.result; \
	echo "$$dir $$task: $$status ($$((end - start)) s)"

clean:
	rm -rf $(OUT)

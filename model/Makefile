# ============================================================================
# Makefile : build and check the Murphi coherence models
# ============================================================================

BUILD        ?= ../build/model
THREADS      ?= 2
LIMIT        ?= 300
RUMUR        ?= rumur
MODEL_CC     ?= cc
RUMUR_FLAGS  := --deadlock-detection stuttering --pack-state off
MODEL_CFLAGS := -O2 -mcx16

# ============================================================================
# Counterexamples: model.rule set false, and the error it must report
# ============================================================================

# Counterexamples run on one thread, because the first error found on more
# threads depends on their timing.

COUNTEREXAMPLES := \
  message.KEEP_WRITER_PRESENCE \
  message.RELEASE_AFTER_TAKE \
  message.CLEAN_UNIQUE_KEEPS_COPY \
  message.HOLD_UNTIL_ACK \
  pipeline.VICTIM_AHEAD_OF_IDLE \
  pipeline.VICTIM_BEHIND_STARTED \
  pipeline.ADMIT_IN_LINE_ORDER \
  pipeline.HOLD_OVER_LINE_LIMIT

EXPECT_message.KEEP_WRITER_PRESENCE    := presence bits cover every copy
EXPECT_message.RELEASE_AFTER_TAKE      := read returned an old value
EXPECT_message.CLEAN_UNIQUE_KEEPS_COPY := dataless CleanUnique reply to a cluster without a copy
EXPECT_message.HOLD_UNTIL_ACK          := presence bits cover every copy
EXPECT_pipeline.VICTIM_AHEAD_OF_IDLE   := lookup missed while a holder still has the line
EXPECT_pipeline.VICTIM_BEHIND_STARTED  := one active tracker per line
EXPECT_pipeline.ADMIT_IN_LINE_ORDER    := passed an older one of its line
EXPECT_pipeline.HOLD_OVER_LINE_LIMIT   := a port has one request in a line queue

# ============================================================================
# Run one verifier: $(1) binary, $(2) expected error, or empty to pass
# ============================================================================

# Rumur exits 0 when it finds nothing and 1 on an error or a deadlock, so a
# timeout (124) or any other status is a failure too.
define run_check
	@echo "-- $(notdir $(1))"
	@status=0; timeout $(LIMIT) $(1) > $(1).log 2>&1 || status=$$?; \
	summary=$$(grep -E 'states, .* rules fired' $(1).log || true); \
	if [ $$status -eq 124 ]; then \
	  echo "FAIL $(notdir $(1)): longer than $(LIMIT) s"; exit 1; \
	elif [ -z "$(2)" ]; then \
	  if [ $$status -ne 0 ] || ! grep -q 'No error found' $(1).log; then \
	    grep -A2 'error trace for' $(1).log || true; echo "FAIL $(notdir $(1)), see $(1).log"; exit 1; \
	  fi; \
	  echo "PASS $(notdir $(1)): $$summary"; \
	elif [ "$(2)" = any ]; then \
	  grep -A2 'error trace for' $(1).log || true; echo "DONE $(notdir $(1)) status $$status: $$summary"; \
	else \
	  if [ $$status -ne 1 ] || ! grep -qF '$(2)' $(1).log; then \
	    echo "FAIL $(notdir $(1)): expected '$(2)', see $(1).log"; exit 1; \
	  fi; \
	  echo "PASS $(notdir $(1)) finds '$(2)': $$summary"; \
	fi
endef

# ============================================================================
# Targets
# ============================================================================

.PHONY: all message pipeline counterexamples relaxed clean
.DELETE_ON_ERROR:
.SECONDARY:

all: message pipeline counterexamples

message: $(BUILD)/sal_message
	$(call run_check,$<,)

pipeline: $(BUILD)/sal_pipeline
	$(call run_check,$<,)

counterexamples: $(addprefix check-,$(COUNTEREXAMPLES))

check-%: $(BUILD)/cex_%
	$(call run_check,$<,$(EXPECT_$*))

# One model with one rule set false, reported without a verdict:
# make relaxed MODEL=pipeline RULE=START_AFTER_PREDECESSOR
relaxed: $(BUILD)/cex_$(MODEL).$(RULE)
	$(call run_check,$<,any)

# ============================================================================
# Build
# ============================================================================

$(BUILD):
	mkdir -p $@

$(BUILD)/sal_%.c: sal_%.m | $(BUILD)
	$(RUMUR) $(RUMUR_FLAGS) --threads $(THREADS) --output $@ $<

$(BUILD)/cex_%.m: sal_message.m sal_pipeline.m | $(BUILD)
	@model=$(word 1,$(subst ., ,$*)); rule=$(word 2,$(subst ., ,$*)); \
	sed "s/^\(  $$rule *: *\)true;/\1false;/" sal_$$model.m > $@; \
	grep -q "^  $$rule *: *false;" $@ || { echo "no rule $$rule in sal_$$model.m"; exit 1; }

$(BUILD)/cex_%.c: $(BUILD)/cex_%.m
	$(RUMUR) $(RUMUR_FLAGS) --threads 1 --output $@ $<

$(BUILD)/sal_%: $(BUILD)/sal_%.c
	$(MODEL_CC) $(MODEL_CFLAGS) -o $@ $< -lpthread

$(BUILD)/cex_%: $(BUILD)/cex_%.c
	$(MODEL_CC) $(MODEL_CFLAGS) -o $@ $< -lpthread

clean:
	rm -rf $(BUILD)

ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/../..)
MODEL_DIR := $(ROOT)/dv/model
BUILD := $(ROOT)/build/model

RUMUR ?= rumur
CC ?= cc
THREADS ?= 2
TIME_LIMIT ?= 300

MODELS := recovery pipeline
RUMUR_FLAGS = --deadlock-detection stuttering --threads $(THREADS)

.PHONY: model counterexample clean $(MODELS)

model: $(MODELS)

# the verifier exits 0 only when it explored every state and found no error
$(MODELS): %: $(MODEL_DIR)/%.m
	@mkdir -p $(BUILD)
	$(RUMUR) $(RUMUR_FLAGS) --output $(BUILD)/$@.c $<
	$(CC) -O2 -mcx16 -o $(BUILD)/$@ $(BUILD)/$@.c -lpthread
	@status=0; \
	timeout $(TIME_LIMIT) $(BUILD)/$@ > $(BUILD)/$@.log 2>&1 || status=$$?; \
	grep -E '^\s*(cover|[0-9]+ states)' $(BUILD)/$@.log | sed 's/^\s*/$@: /'; \
	if [ $$status -eq 124 ]; then \
	  echo "$@: FAILED, not finished within $(TIME_LIMIT) s"; exit 1; \
	elif [ $$status -ne 0 ] || ! grep -q 'No error found' $(BUILD)/$@.log; then \
	  grep -A3 'error trace for' $(BUILD)/$@.log | sed 's/^\s*/$@: /'; \
	  echo "$@: FAILED, see $(BUILD)/$@.log"; exit 1; \
	fi; \
	echo "$@: PASSED"

# a copy with one rule turned off must still violate the named property
define record
counterexample: counterexample-$(2)
.PHONY: counterexample-$(2)
counterexample-$(2): $(MODEL_DIR)/$(1).m
	@mkdir -p $(BUILD)
	sed 's/^  $(2): true;/  $(2): false;/' $$< > $(BUILD)/$(1)-$(2).m
	@grep -q '^  $(2): false;' $(BUILD)/$(1)-$(2).m
	$(RUMUR) --deadlock-detection stuttering --threads 1 --output $(BUILD)/$(1)-$(2).c $(BUILD)/$(1)-$(2).m
	$(CC) -O2 -mcx16 -o $(BUILD)/$(1)-$(2) $(BUILD)/$(1)-$(2).c -lpthread
	@timeout $(TIME_LIMIT) $(BUILD)/$(1)-$(2) > $(BUILD)/$(1)-$(2).log 2>&1; \
	if grep -q '$(3)' $(BUILD)/$(1)-$(2).log; then \
	  echo "$(1) without $(2): counterexample found, $(3)"; \
	else \
	  echo "$(1) without $(2): FAILED, expected a trace violating '$(3)'"; exit 1; \
	fi
endef

$(eval $(call record,recovery,ProvisionalRule,a corrupted session never becomes current))
$(eval $(call record,recovery,HoldRule,intact message of a closed session was neither delivered nor named))
$(eval $(call record,recovery,RangeRule,snapshot although every response came inside the timeout))
$(eval $(call record,recovery,LagRule,intact message of a closed session was neither delivered nor named))
$(eval $(call record,pipeline,ForwardHistory,position sent twice on the lane output))
$(eval $(call record,pipeline,ReportOnOutput,flag cleared with an item in the output register))
$(eval $(call record,pipeline,ClearAtTail,flag cleared with items on the drain list))

clean:
	rm -rf $(BUILD)

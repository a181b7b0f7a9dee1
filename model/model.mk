# Murphi protocol models, run with rumur outside CI

MODEL_DIR := build/model
MODEL_NAMES := messages pipeline gather writes
# Wall-clock limit of one model run. The pipeline and gather models take
# about 100 s on an idle machine and over 250 s beside layout runs.
MODEL_TIMEOUT ?= 1200
MODEL_RUMUR_FLAGS := --quiet --pack-state off --set-capacity 6000000000 --colour off --threads 2

.PHONY: model

# The write model ends its run in a final state instead of starting over, so
# only a state with no enabled rule is a deadlock.
$(MODEL_DIR)/writes.c: MODEL_RUMUR_FLAGS += --deadlock-detection stuck

$(MODEL_DIR)/%.c: model/%.m
	@mkdir -p $(MODEL_DIR)
	rumur $(MODEL_RUMUR_FLAGS) --output $@ $<

$(MODEL_DIR)/%: $(MODEL_DIR)/%.c
	cc -O2 -mcx16 -o $@ $< -lpthread

# A violation, a time-out or a missing completion line fails the target.
model: $(addprefix $(MODEL_DIR)/,$(MODEL_NAMES))
	@for m in $(MODEL_NAMES); do \
	  echo "model $$m"; \
	  timeout $(MODEL_TIMEOUT) $(MODEL_DIR)/$$m > $(MODEL_DIR)/$$m.log 2>&1; rc=$$?; \
	  grep -A2 'State Space Explored' $(MODEL_DIR)/$$m.log | tail -1; \
	  if [ $$rc -ne 0 ] || ! grep -q 'No error found' $(MODEL_DIR)/$$m.log; then \
	    echo "model $$m FAILED (exit $$rc), see $(MODEL_DIR)/$$m.log"; exit 1; \
	  fi; \
	done

# Murphi models of the slice's ordering and replay rules and of the home
# node's coherence messages and filter pipeline

BUILD ?= ../build/model
RUMUR ?= rumur
CC ?= cc
LIMIT ?= 300
THREADS ?= 2
RUMUR_FLAGS ?= --threads $(THREADS) --deadlock-detection stuck --pack-state off
MODELS := slc_pipeline slc_messages hn_pipeline hn_messages

.PHONY: all $(MODELS)

all: $(MODELS)

# A model that finds an error, or runs past the limit, fails the target
$(MODELS):
	@mkdir -p $(BUILD)
	$(RUMUR) $(RUMUR_FLAGS) $@.m -o $(BUILD)/$@.c
	$(CC) -O2 -mcx16 -o $(BUILD)/$@ $(BUILD)/$@.c -lpthread
	@timeout $(LIMIT) $(BUILD)/$@ > $(BUILD)/$@.log 2>&1; status=$$?; \
	  tail -4 $(BUILD)/$@.log; \
	  if [ $$status -ne 0 ] || ! grep -q "No error found" $(BUILD)/$@.log; then \
	    echo "model $@: FAILED (exit $$status, see $(BUILD)/$@.log)"; exit 1; \
	  fi; \
	  echo "model $@: passed"

# Murphi models of the ordering and replay rules

BUILD ?= ../build/model
RUMUR ?= rumur
CC ?= cc
LIMIT ?= 300
MODELS := slc_pipeline slc_messages

.PHONY: all $(MODELS)

all: $(MODELS)

# A model that finds an error, or runs past the limit, fails the target
$(MODELS):
	@mkdir -p $(BUILD)
	$(RUMUR) --deadlock-detection stuck $@.m -o $(BUILD)/$@.c
	$(CC) -O2 -mcx16 -o $(BUILD)/$@ $(BUILD)/$@.c -lpthread
	@timeout $(LIMIT) $(BUILD)/$@ > $(BUILD)/$@.log 2>&1; status=$$?; \
	  tail -4 $(BUILD)/$@.log; \
	  if [ $$status -ne 0 ] || ! grep -q "No error found" $(BUILD)/$@.log; then \
	    echo "model $@: FAILED (exit $$status, see $(BUILD)/$@.log)"; exit 1; \
	  fi; \
	  echo "model $@: passed"

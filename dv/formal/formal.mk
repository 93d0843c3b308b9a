# Formal proofs of the order structures, the holding buffer, the schedulers,
# the port answers and the line placement rules, and of the home node's
# memory manager.
# Included from the top-level Makefile.
# Each entry is a .sby file and one of its tasks; every task must end in PASS.

SBY ?= sby
BUILD ?= build
FORMAL_DIR := $(abspath $(BUILD))/formal
FORMAL_JOBS := fe_order:prove fe_order:cover fe_hold:prove fe_hold:cover wbb:bmc wbb:cover wbb:prove
FORMAL_JOBS += resp:rd_prove resp:rd_cover resp:wr_prove resp:wr_cover arb:prove arb:cover \
	regs:prove regs:cover lines:cam lines:rows lines:cover
FORMAL_JOBS += ports:rd_bmc ports:rd_cover ports:wr_bmc ports:wr_cover

# Home node. The full-size proof of the memory manager and the bounded run
# of its port properties alone take minutes each, so they run outside CI.
FORMAL_HN_JOBS := hn_memif:prove hn_memif:prove_wide hn_memif:cover
FORMAL_HN_LONG_JOBS := hn_memif:prove_full hn_memif:bmc
FORMAL_JOBS += $(FORMAL_HN_JOBS)

FORMAL_PARALLEL ?= $(JOBS)

.PHONY: formal formal-hn formal-hn-long

# The tasks of $(1) run FORMAL_PARALLEL at a time, each writing its result
# line beside its log, and the lines are printed in list order at the end
define formal_run
	@mkdir -p $(FORMAL_DIR)
	@rm -f $(FORMAL_DIR)/*.result
	@start=$$(date +%s); \
	printf '%s\n' $(1) | xargs -P $(FORMAL_PARALLEL) -I @ sh -c '\
	  job=@; file=$${job%%:*}; task=$${job##*:}; dir=$(FORMAL_DIR)/$${file}_$${task}; \
	  begin=$$(date +%s); \
	  if (cd dv/formal && $(SBY) -f -d $$dir $$file.sby $$task > $$dir.log 2>&1); then \
	    result=PASS; \
	  elif grep -q "^\* \`\`formal.$$file.$$task\`\`" $(KNOWN); then \
	    result="KNOWN FAIL (listed in the known issues, see $$dir.log)"; \
	  else \
	    result="FAIL (see $$dir.log)"; \
	  fi; \
	  echo "formal: $$file $$task $$result [$$(( $$(date +%s) - begin )) s]" > $$dir.result'; \
	status=0; for job in $(1); do \
	  dir=$(FORMAL_DIR)/$${job%%:*}_$${job##*:}; \
	  if [ -f $$dir.result ]; then cat $$dir.result; \
	  else echo "formal: $$job gave no result"; status=1; fi; \
	  grep -q " FAIL (see" $$dir.result 2>/dev/null && status=1; \
	done; \
	echo "formal: $(words $(1)) tasks in $$(( $$(date +%s) - start )) s, $(FORMAL_PARALLEL) at a time"; \
	if [ $$status -eq 0 ]; then echo "formal: passed"; else echo "formal: FAILED"; fi; \
	exit $$status
endef

formal:
	$(call formal_run,$(FORMAL_JOBS))

formal-hn:
	$(call formal_run,$(FORMAL_HN_JOBS))

formal-hn-long:
	$(call formal_run,$(FORMAL_HN_LONG_JOBS))

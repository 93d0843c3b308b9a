# Mutation testing of the RTL against the drawn faults in dv/mutants/mutants.tsv

MUTANT_JOBS ?= $(JOBS)
MUTANT_SOURCE ?= HEAD
MUTANT_ARGS ?=

.PHONY: mutants

# Each mutant is built and run in its own copy, one compile job each
mutants:
	$(PYTHON) dv/mutants/run.py --build $(abspath $(BUILD))/mutants \
	  --jobs $(MUTANT_JOBS) --build-jobs 1 --source $(MUTANT_SOURCE) $(MUTANT_ARGS)

# Mutation runs, each mutant on its own copy of rtl/ under $(BUILD)/mutants
MUTANTS ?= $(shell tail -n +2 dv/mutants/mutants.tsv | cut -f1)
MUTANT_TIMEOUT ?= 1800
MUTANT_JOBS ?= 1

# A mutant is killed by its first failing test, so the index suite stops there.
.PHONY: mutants
mutants: export INDEX_KEEP_GOING = 0
mutants:
	python3 dv/mutants/run.py --build $(BUILD)/mutants --timeout $(MUTANT_TIMEOUT) \
	  --jobs $(MUTANT_JOBS) $(MUTANTS)

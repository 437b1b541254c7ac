# Mutant runs, included by the top Makefile. Each active row of
# doc/mutants.rst runs its own test once in a copy under $(BUILD_DIR)/mutants.

MUTANT_TIMEOUT ?= 240

.PHONY: mutants

mutants:
	python3 tools/mutants.py --jobs $(NPROC) --timeout $(MUTANT_TIMEOUT) --work-dir $(BUILD_DIR)/mutants

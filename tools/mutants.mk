# Mutation runs, included by the Makefile. Poppy runs them because it builds a unit test
# in a few seconds, where a Verilator build of the same test takes 40 s or more.

MUTANT_SIMULATOR := poppy
MUTANT_JOBS ?= 6
MUTANT_TIMEOUT ?= 300
MUTANT_DIR := $(BUILD_DIR)/mutants

.PHONY: mutants
mutants:
	@mkdir -p $(MUTANT_DIR)
	@awk -F'\t' '$$1 ~ /^m[0-9]+$$/ { print $$1 }' mutants/table.tsv | \
	  xargs -P $(MUTANT_JOBS) -I{} mutants/run --sim $(MUTANT_SIMULATOR) \
	  --timeout $(MUTANT_TIMEOUT) {} | sort > $(MUTANT_DIR)/results.tsv
	@mutants/run --summary mutants/results.tsv $(MUTANT_DIR)/results.tsv

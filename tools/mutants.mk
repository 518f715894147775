# Mutation runs, included by the Makefile. Poppy runs them because it builds a unit test
# in a few seconds, where a Verilator build of the same test takes 40 s or more. Each
# mutant is a job of its own, so `make -j8 mutants` runs eight at a time and a run
# together with the tests shares their job slots.

MUTANT_SIMULATOR := poppy
MUTANT_TIMEOUT ?= 300
MUTANT_DIR := $(BUILD_DIR)/mutants
MUTANT_IDS := $(shell awk -F'\t' '$$1 ~ /^m[0-9]+$$/ { print $$1 }' mutants/table.tsv)
MUTANT_VERDICTS := $(MUTANT_IDS:%=$(MUTANT_DIR)/%.tsv)

.PHONY: mutants
mutants: $(MUTANT_VERDICTS)
	@sort $^ > $(MUTANT_DIR)/results.tsv
	@mutants/run --summary mutants/results.tsv $(MUTANT_DIR)/results.tsv

# A run that ends without a verdict leaves a line that the summary counts as failed
$(MUTANT_DIR)/%.tsv: FORCE
	@mkdir -p $(@D)
	@mutants/run --sim $(MUTANT_SIMULATOR) --timeout $(MUTANT_TIMEOUT) $* > $@ || \
	  printf '%s\t%s\t%s\n' $* 'no verdict' 'mutants/run failed' > $@

# Formal proofs, one folder per proof under formal/

FORMAL_DIR ?= formal
FORMAL_BUILD_DIR ?= build/formal
SBY ?= sby
FORMAL_PROOFS ?= credit cpl_tracker func_reset atc_inval atc

# Tasks of each proof, as named in its .sby file
FORMAL_TASKS_credit := bmc cover
FORMAL_TASKS_cpl_tracker := bmc cover
FORMAL_TASKS_func_reset := prove cover
FORMAL_TASKS_atc_inval := bmc cover bmc_link cover_link
FORMAL_TASKS_atc := bmc cover bmc_link

FORMAL_RESULTS := $(foreach proof,$(FORMAL_PROOFS),\
  $(foreach task,$(FORMAL_TASKS_$(proof)),$(FORMAL_BUILD_DIR)/$(proof)/$(task).result))

.PHONY: formal
formal: $(FORMAL_RESULTS)
	@failed=0; \
	for result in $^; do \
	  printf '%-50s %s\n' "$$result" "$$(cat $$result)"; \
	  grep -q '^PASS' $$result || failed=$$((failed + 1)); \
	done; \
	echo "$$(( $(words $^) - failed )) passed, $$failed failed"; \
	test $$failed -eq 0

# A task passes only when the tool says PASS. A failure, a time-out, an unknown result
# or a tool that did not run leaves another word in the result file.
$(FORMAL_BUILD_DIR)/%.result: FORCE
	@mkdir -p $(@D)
	@proof=$(patsubst %/,%,$(dir $*)); task=$(notdir $*); \
	work=$(CURDIR)/$(FORMAL_BUILD_DIR)/$$proof/$$proof; \
	echo "formal $$proof $$task"; \
	start=$$(date +%s); \
	( cd $(FORMAL_DIR)/$$proof && $(SBY) -f --prefix $$work $$proof.sby $$task ) \
	  > $(FORMAL_BUILD_DIR)/$$proof/$$task.log 2>&1; \
	end=$$(date +%s); \
	status=$$(cat $${work}_$$task/status 2>/dev/null | cut -d' ' -f1); \
	echo "$${status:-ERROR} $$((end - start))s" > $@

.PHONY: FORCE
FORCE:

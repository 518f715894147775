# Line and branch coverage of the RTL and the test plan's cover points, included by the Makefile

COV_DIR := $(BUILD_DIR)/coverage
COV_TARGET ?= 90
COV_CONFIG := dv/coverage.vlt

# Every Verilator build counts coverage, and every Verilator run leaves its data beside its
# result, so make test and make coverage share the builds and the runs
VERILATOR_SIM_FLAGS += --coverage-line --coverage-user $(COV_CONFIG)
sim_run_verilator += +verilator+coverage+file+$(TEST_DIR)/$(5).verilator.dat
$(foreach build,$(BUILDS),$(eval $(SIM_DIR)/verilator/$(build)/build.status: $(COV_CONFIG)))

# Tests on a known-failure list add no data, and every other test must pass and leave some
KNOWN_FAILURES = $(shell awk '{ sub(/#.*/, "") } NF { print $$1 }' $(KNOWN_FAIL_LISTS))
COV_TESTS = $(filter-out $(KNOWN_FAILURES),$(TESTS))

.PHONY: coverage
coverage: $(foreach test,$(COV_TESTS),$(TEST_DIR)/$(test).verilator.result)
	@failed=0; \
	data=(); \
	for test in $(COV_TESTS); do \
	  if [[ $$(cat $(TEST_DIR)/$$test.verilator.result) != PASS ]]; then \
	    echo "FAILED $$test, see $(TEST_DIR)/$$test.verilator.log"; \
	    failed=1; \
	  elif [[ ! -s $(TEST_DIR)/$$test.verilator.dat ]]; then \
	    echo "FAILED $$test passed but left no coverage data"; \
	    failed=1; \
	  else \
	    data+=($(TEST_DIR)/$$test.verilator.dat); \
	  fi; \
	done; \
	scripts/coverage_report $(COV_TARGET) $(COV_DIR) $(COV_CONFIG) "$${data[@]}" || failed=1; \
	exit $$failed

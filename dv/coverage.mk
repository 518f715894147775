# Line and branch coverage of the RTL in Verilator, included by the Makefile

COV_DIR := $(BUILD_DIR)/coverage
COV_SIM_DIR := $(COV_DIR)/sim
COV_TEST_DIR := $(COV_DIR)/test
COV_DATA_DIR := $(COV_DIR)/data
COV_TARGET ?= 90
COV_EXCLUSIONS := dv/coverage_exclusions.txt
COV_REPORT := scripts/coverage_report
VERILATOR_COVERAGE ?= verilator_coverage
VERILATOR_COVERAGE_FLAGS := --coverage-line --coverage-user dv/coverage.vlt

# The test list rules come from the Makefile, unless make test runs in the same call
ifneq ($(filter coverage $(COV_DIR)/%,$(MAKECMDGOALS)),)
ifeq ($(filter test $(TEST_DIR)/%,$(MAKECMDGOALS)),)
include $(TEST_DIR)/tests.mk
endif
endif

# The coverage options join the simulation options of the Verilator build
$(COV_SIM_DIR)/%/build.status: VERILATOR_SIM_FLAGS += $(VERILATOR_COVERAGE_FLAGS)

define coverage_build_rules
$(COV_SIM_DIR)/$(1)/build.status: $$(BUILD_DEPS_$(1)) dv/coverage.vlt
	@mkdir -p $$(@D)
	@echo "coverage build $(1)"
	@if $$(call sim_build_verilator,$(COV_SIM_DIR)/$(1),$$(BUILD_FLIST_$(1)),$$(BUILD_TOP_$(1))) \
	  > $$(@D)/build.log 2>&1; then echo ok > $$@; else echo failed > $$@; touch -d @0 $$@; fi
endef

# Each run starts without data, so a run that stops early leaves none behind
define coverage_test_rules
$(COV_TEST_DIR)/$(1).verilator.result: $(COV_SIM_DIR)/$$(TEST_KEY_$(1))/build.status $(REGRESS) FORCE
	@mkdir -p $(COV_DATA_DIR)
	@rm -f $(COV_DATA_DIR)/$(1).dat
	@$(REGRESS) run --name $(1) --log $(COV_TEST_DIR)/$(1).verilator.log --result $$@ \
	  --build $$< --pattern '$$(sim_fail_pattern_verilator)' --timeout $(TEST_TIMEOUT) -- \
	  $$(call sim_run_verilator,$(COV_SIM_DIR)/$$(TEST_KEY_$(1)),,,$$(TEST_SEED_$(1)),$(1),$$(TEST_ARGS_$(1))) \
	  +verilator+coverage+file+$(COV_DATA_DIR)/$(1).dat
endef

$(foreach build,$(BUILDS),$(eval $(call coverage_build_rules,$(build))))
$(foreach test,$(TESTS),$(eval $(call coverage_test_rules,$(test))))

COV_RESULTS := $(foreach test,$(TESTS),$(COV_TEST_DIR)/$(test).verilator.result)

# Fails on a failed build, a failed run that is not on a known-failure list, a passing run
# without data, and on lines or branches below the target
.PHONY: coverage
coverage: $(COV_RESULTS)
	@failed=0; \
	for build in $(BUILDS); do \
	  if [[ $$(cat $(COV_SIM_DIR)/$$build/build.status 2>/dev/null) != ok ]]; then \
	    echo "FAILED coverage build $$build, see $(COV_SIM_DIR)/$$build/build.log"; \
	    failed=1; \
	  fi; \
	done; \
	$(REGRESS) summary --dir $(COV_TEST_DIR) $(addprefix --known ,$(KNOWN_FAIL_LISTS)) \
	  --sims verilator $(TESTS) || failed=1; \
	data=(); \
	for test in $(TESTS); do \
	  if [[ -f $(COV_DATA_DIR)/$$test.dat ]]; then \
	    data+=($(COV_DATA_DIR)/$$test.dat); \
	  elif [[ $$(cat $(COV_TEST_DIR)/$$test.verilator.result) == PASS ]]; then \
	    echo "FAILED $$test passed but left no coverage data"; \
	    failed=1; \
	  else \
	    echo "no coverage data from $$test, which failed"; \
	  fi; \
	done; \
	$(VERILATOR_COVERAGE) --write $(COV_DIR)/merged.dat "$${data[@]}" || failed=1; \
	$(COV_REPORT) --data $(COV_DIR)/merged.dat --exclusions $(COV_EXCLUSIONS) \
	  --target $(COV_TARGET) --report $(COV_DIR)/report.txt || failed=1; \
	exit $$failed

# Lint, test and elaboration of the Fundao-TL RTL

SHELL := /bin/bash
.DEFAULT_GOAL := help
.DELETE_ON_ERROR:

BUILD_DIR := build
TEST_DIR := $(BUILD_DIR)/test
SIM_DIR := $(BUILD_DIR)/sim
LINT_DIR := $(BUILD_DIR)/lint
ELAB_DIR := $(BUILD_DIR)/elab

# Every folder below dv may keep its own tests.list and known_fail.list
TEST_LISTS := dv/tests.list $(sort $(shell find dv -mindepth 2 -name tests.list))
KNOWN_FAIL_LISTS := dv/known_fail.list $(sort $(shell find dv -mindepth 2 -name known_fail.list))
TEST_TIMEOUT ?= 900
REGRESS := scripts/regress

VERILATOR ?= verilator
SLANG ?= slang
VERILATOR_BUILD_JOBS ?= 8

# Shipped builds, one file list per top, and the common pieces on their own
RTL_TOPS := $(basename $(notdir $(wildcard rtl/*.f)))
COMMON_MODULES := $(basename $(notdir $(wildcard rtl/common/fdl_*.sv)))
MACRO_MODELS_1P := $(addprefix dv/models/,fakeram7_256x256.sv fakeram7_128x64.sv fakeram7_2048x39.sv)
MACRO_MODELS_1R1W := dv/models/fakeregfile_128x64.sv

# A check unit has sources, a top and any macro models that synthesis sees as black boxes
CHECK_UNITS := $(addprefix top-,$(RTL_TOPS)) $(addprefix common-,$(COMMON_MODULES)) \
  macros-fdl_ram_1p macros-fdl_ram_1r1w
$(foreach top,$(RTL_TOPS),$(eval UNIT_SOURCES_top-$(top) := -f rtl/$(top).f))
$(foreach top,$(RTL_TOPS),$(eval UNIT_TOP_top-$(top) := $(top)))
$(foreach module,$(COMMON_MODULES),\
  $(eval UNIT_SOURCES_common-$(module) := +incdir+rtl/common rtl/common/$(module).sv))
$(foreach module,$(COMMON_MODULES),$(eval UNIT_TOP_common-$(module) := $(module)))
UNIT_SOURCES_macros-fdl_ram_1p := -DFDL_MACROS -GWIDTH=600 -GDEPTH=600 +incdir+rtl/common \
  rtl/common/fdl_ram_1p.sv
UNIT_TOP_macros-fdl_ram_1p := fdl_ram_1p
UNIT_MODELS_macros-fdl_ram_1p := $(MACRO_MODELS_1P)
UNIT_SOURCES_macros-fdl_ram_1r1w := -DFDL_MACROS -GWIDTH=300 -GDEPTH=600 +incdir+rtl/common \
  rtl/common/fdl_ram_1r1w.sv
UNIT_TOP_macros-fdl_ram_1r1w := fdl_ram_1r1w
UNIT_MODELS_macros-fdl_ram_1r1w := $(MACRO_MODELS_1R1W)

# Simulators register themselves in SIMULATORS with sim_build_<name>, sim_run_<name> and
# sim_fail_pattern_<name>. Build arguments are the build folder, file list and top; run
# arguments add the seed, the test name and the plusargs.
SIMULATORS := verilator

# Lint waivers live in rtl/lint/*.vlt, and a testbench file list X.f may have its own X.vlt
VERILATOR_WAIVERS := $(wildcard rtl/lint/*.vlt)
VERILATOR_LINT_FLAGS := --lint-only --quiet -Wall $(VERILATOR_WAIVERS)
# The two-instance testbench is one large model, so its C++ is split into many small files.
# Verilator's own make compiles them under the job server of this make, or with
# VERILATOR_BUILD_JOBS jobs when make runs without -j.
VERILATOR_SIM_FLAGS := --cc --main --exe --timing --assert --x-initial unique \
  --x-assign unique --output-split 20000 --output-split-cfuncs 2000 --output-groups 0
# The design's code gets -O1, which compiles in two thirds of the time of -Os. The own code
# of a testbench top whose design sits in a wrapper module is mostly coroutines, which
# compile five times faster without optimization, so it is built like the constructors,
# against the slow precompiled header. For the top-level testbench this cuts the C++ build
# from about 1,900 to 800 CPU seconds, and its tests run up to 1.8 times as long.
VERILATOR_OPT := OPT_FAST=-O1 OPT_SLOW=-O0
VERILATOR_TB_ONLY_TOPS := tb_fdl_top
# A unique case keeps its default arm so that values outside the enumeration still have
# a defined result in synthesis, which slang's extra warnings call redundant.
SLANG_FLAGS := -q -Wextra -Werror -Wno-case-redundant-default

verilator_cxx = $(MAKE) -C $(1)/obj -f V$(2).mk $(VERILATOR_OPT) \
  $(if $(filter $(2),$(VERILATOR_TB_ONLY_TOPS)),\
    --eval='V$(2)_$(2)__%.o: override OPT_FAST = $$(OPT_SLOW)' \
    --eval='V$(2)_$(2)__%.o: VK_PCH_I_FAST = $$(VK_PCH_I_SLOW)') \
  $$([[ $$MAKEFLAGS == *jobserver-auth* ]] || echo -j $(VERILATOR_BUILD_JOBS))
# Every build compiles the same runtime library with the same flags, so the first build
# to finish leaves its objects in VERILATOR_RUNTIME_DIR and later builds take them.
VERILATOR_RUNTIME_DIR := $(SIM_DIR)/verilator/runtime
VERILATOR_RUNTIME := verilated.o verilated_threads.o verilated_timing.o
# The folder appears by a rename, so it is never seen half written. The copies are
# dated now, since Verilator's make compares them with its own generated makefile.
verilator_runtime_take = if [[ -d $(VERILATOR_RUNTIME_DIR) ]]; then \
  cp $(addprefix $(VERILATOR_RUNTIME_DIR)/,$(VERILATOR_RUNTIME)) $(1)/obj; fi
verilator_runtime_leave = if [[ ! -d $(VERILATOR_RUNTIME_DIR) ]]; then \
  rm -rf $(1)/runtime && mkdir $(1)/runtime && \
  cp -p $(addprefix $(1)/obj/,$(VERILATOR_RUNTIME)) $(1)/runtime && \
  { mv -T $(1)/runtime $(VERILATOR_RUNTIME_DIR) 2>/dev/null || rm -rf $(1)/runtime; }; fi
# Both precompiled headers are made first, since testbench code may take the slow one
sim_build_verilator = { $(VERILATOR) $(VERILATOR_SIM_FLAGS) $(wildcard $(basename $(2)).vlt) \
  -f $(2) --top-module $(3) -Mdir $(1)/obj -o ../sim && \
  $(call verilator_runtime_take,$(1)) && \
  $(call verilator_cxx,$(1),$(3)) V$(3)__pch.h.fast.gch V$(3)__pch.h.slow.gch && \
  $(call verilator_cxx,$(1),$(3)) && \
  $(call verilator_runtime_leave,$(1)) ; }
# Both simulators stop at the tenth error, so a listed failure shows what follows its first
sim_run_verilator = $(1)/sim +verilator+rand+reset+2 +verilator+seed+$(4) +verilator+error+limit+10 +test_name=$(5) $(6)
sim_fail_pattern_verilator := ^(\[[0-9]+\] )?%(Error|Fatal)|Assertion failed

include tools/tools.mk
include tools/synth.mk
include tools/mutants.mk
include tools/pnr.mk

.PHONY: help lint test elab model clean

help:
	@echo "make lint   Verilator and slang on every shipped build and common piece"
	@echo "make test   every test of the tests.list files under dv, in each simulator"
	@echo "make elab   elaboration checks of synthesis on every shipped build and common piece"
	@echo "make mutants  every deliberate fault of mutants/table.tsv against its test"
	@echo "make coverage  line and branch coverage of the RTL and the cover points, in Verilator"
	@echo "make formal  the proofs"
	@echo "make model  protocol model checks"
	@echo "make clean  remove $(BUILD_DIR)"

# Lint
LINT_STAMPS := $(foreach unit,$(CHECK_UNITS),$(LINT_DIR)/$(unit).verilator $(LINT_DIR)/$(unit).slang)

lint: $(LINT_STAMPS)

$(LINT_DIR)/%.verilator: FORCE
	@mkdir -p $(@D)
	$(VERILATOR) $(VERILATOR_LINT_FLAGS) $(UNIT_SOURCES_$*) $(UNIT_MODELS_$*) --top-module $(UNIT_TOP_$*)
	@touch $@

$(LINT_DIR)/%.slang: FORCE
	@mkdir -p $(@D)
	$(SLANG) $(SLANG_FLAGS) $(UNIT_SOURCES_$*) $(UNIT_MODELS_$*) --top $(UNIT_TOP_$*)
	@touch $@

# Elaboration for synthesis
ELAB_STAMPS := $(foreach unit,$(CHECK_UNITS),$(ELAB_DIR)/$(unit).ok)

elab: $(ELAB_STAMPS)

$(ELAB_DIR)/%.ok: FORCE
	@mkdir -p $(@D)
	@echo "elab $*"
	@$(call elab_command,$(UNIT_SOURCES_$*),$(UNIT_TOP_$*),$(UNIT_MODELS_$*)) \
	  > $(ELAB_DIR)/$*.log 2>&1 || { cat $(ELAB_DIR)/$*.log; exit 1; }
	@touch $@

# Tests. The test list becomes make variables. Every simulator builds each file list and
# top once, and each test leaves a log and a one-line result on every run.
$(TEST_DIR)/tests.mk: FORCE
	@mkdir -p $(@D)
	@$(REGRESS) makefile $(TEST_LISTS) > $@.new
	@if cmp -s $@.new $@; then rm $@.new; else mv $@.new $@; fi

ifneq ($(filter test coverage $(TEST_DIR)/%,$(MAKECMDGOALS)),)
include $(TEST_DIR)/tests.mk
endif

# A failed build is dated back so that the next run tries it again
define build_rules
$(SIM_DIR)/$(1)/$(2)/build.status: $$(BUILD_DEPS_$(2))
	@mkdir -p $$(@D)
	@echo "build $(2) ($(1))"
	@if $$(call sim_build_$(1),$(SIM_DIR)/$(1)/$(2),$$(BUILD_FLIST_$(2)),$$(BUILD_TOP_$(2))) \
	  > $$(@D)/build.log 2>&1; then echo ok > $$@; else echo failed > $$@; touch -d @0 $$@; fi
endef

define test_rules
$(TEST_DIR)/$(2).$(1).result: $(SIM_DIR)/$(1)/$$(TEST_KEY_$(2))/build.status $(REGRESS) FORCE
	@rm -f $(TEST_DIR)/$(2).$(1).dat
	@$(REGRESS) run $(2) $(TEST_DIR)/$(2).$(1).log $$@ $$< '$$(sim_fail_pattern_$(1))' $(TEST_TIMEOUT) \
	  $$(call sim_run_$(1),$(SIM_DIR)/$(1)/$$(TEST_KEY_$(2)),$$(BUILD_FLIST_$$(TEST_KEY_$(2))),$$(BUILD_TOP_$$(TEST_KEY_$(2))),$$(TEST_SEED_$(2)),$(2),$$(TEST_ARGS_$(2)))
endef

$(foreach sim,$(SIMULATORS),$(foreach build,$(BUILDS),$(eval $(call build_rules,$(sim),$(build)))))
$(foreach sim,$(SIMULATORS),$(foreach test,$(TESTS),$(eval $(call test_rules,$(sim),$(test)))))

# Make starts jobs in the order of the prerequisites, so the testbench with the most tests
# is built first and its longest tests start next. LONG_TESTS lists the tests that took
# longest in a full run (build/test/*.time), longest first.
LONG_TESTS := top_func_reset_share top_func_reset_target top_efficiency top_sustained_write \
  top_single_read top_ats_hits top_fec_miscorrect top_fec_uncorrectable top_dma \
  top_single_write top_efficiency_ats top_replay_two_errors top_replay_seq_wrap top_vf_count
FIRST_BUILD := $(firstword $(BUILDS_BY_SIZE))
ORDERED_TESTS := $(filter $(TESTS),$(LONG_TESTS)) \
  $(filter-out $(LONG_TESTS),$(foreach build,$(BUILDS_BY_SIZE),$(BUILD_TESTS_$(build))))
TEST_RESULTS := $(foreach test,$(ORDERED_TESTS),$(foreach sim,$(SIMULATORS),$(TEST_DIR)/$(test).$(sim).result))

test: $(foreach sim,$(SIMULATORS),$(SIM_DIR)/$(sim)/$(FIRST_BUILD)/build.status) $(TEST_RESULTS)
	@$(REGRESS) summary $(TEST_DIR) "$(SIMULATORS)" $(KNOWN_FAIL_LISTS) -- $(TESTS)

# Protocol models and proofs
include model/model.mk
include formal/formal.mk

# In a run of the tests together with other targets, everything but the largest testbench
# waits for its build in the simulator that builds it fastest. Make's first pass over the
# goals then starts only the largest builds, and its next pass starts the longest tests
# ahead of the short checks.
ifneq ($(filter test,$(MAKECMDGOALS)),)
ifneq ($(and $(FAST_BUILD_SIMULATOR),$(filter $(FAST_BUILD_SIMULATOR),$(SIMULATORS)),$(FIRST_BUILD)),)
RUN_GATE := $(SIM_DIR)/$(FAST_BUILD_SIMULATOR)/$(FIRST_BUILD)/build.status
$(LINT_STAMPS) $(ELAB_STAMPS) $(MUTANT_VERDICTS) $(FORMAL_RESULTS): | $(RUN_GATE)
$(foreach sim,$(SIMULATORS),$(foreach build,$(filter-out $(FIRST_BUILD),$(BUILDS)),\
  $(eval $(SIM_DIR)/$(sim)/$(build)/build.status: | $(RUN_GATE))))
endif
endif

include dv/coverage.mk

clean:
	rm -rf $(BUILD_DIR)

.PHONY: FORCE
FORCE:

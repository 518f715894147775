# Tool commands, included by the Makefile

POPPY ?= poppy
GATESYN ?= gatesyn
EQCHECK ?= eqcheck
LAYPNR ?= laypnr

# Simulation in Poppy. The image is compiled once per file list and top into a cache by a
# run stopped at time 0, which exits 1 even when the build is good, so its status file is
# read instead. Every test then starts the image with its own seed, the whole testbench in
# two states from random values, except a test whose arguments hold +four_state, which
# starts from X in four states.
SIMULATORS += poppy
POPPY_SIM_FLAGS := --threads 1 --stop-after-errors 10 --status-ended
poppy_states = $(if $(filter +four_state,$(3)),,--two-state=random:$(1) --two-state-module $(2))

sim_build_poppy = { rm -rf $(1)/cache $(1)/elab.status ; \
  $(POPPY) sim $(POPPY_SIM_FLAGS) --cache $(1)/cache -f $(2) --top $(3) \
  --status $(1)/elab.status -timeout 0 ; \
  head -n 1 $(1)/elab.status | grep -q -E '^(stopped|ran)' && ls $(1)/cache/*.image ; }
sim_run_poppy = $(POPPY) sim $(POPPY_SIM_FLAGS) --cache $(1)/cache -f $(2) --top $(3) \
  --status $(TEST_DIR)/$(5).poppy.status --seed $(4) $(call poppy_states,$(4),$(3),$(6)) \
  +test_name=$(5) $(6)
sim_fail_pattern_poppy := ^(ERROR|FATAL):
# Poppy builds the top-level testbench in seconds, where Verilator takes minutes
FAST_BUILD_SIMULATOR := poppy

# Elaboration checks of gatesyn: no latch, loop, undriven or multiply driven net. Macro
# models are read as trusted black boxes. Arguments are the sources, the top and the
# macro models.
ELAB_FLAGS := --rules chip --no-latches --portable

elab_command = $(GATESYN) lint --top $(2) $(ELAB_FLAGS) \
  $(foreach model,$(3),--ours $(model) --blackbox $(basename $(notdir $(model)))) \
  $(1)

.PHONY: tool-versions
tool-versions:
	@$(POPPY) --version
	@$(GATESYN) --version
	@$(EQCHECK) --version
	@$(LAYPNR) -version

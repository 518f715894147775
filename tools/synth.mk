# Synthesis and timing with gatesyn at the slow corner, included by the Makefile
#
# make synth            the whole block (rtl/fdl_top.f) and the worst slack of each unit in it
# make synth-units      every unit of syn/units.mk on its own, then a table of all of them
# make synth-NAME       one unit, or fdl_top

include syn/libs.mk
include syn/units.mk

GATESYN ?= gatesyn
SYN_BUILD_DIR := $(BUILD_DIR)/synth
SYN_SDC := syn/fdl.sdc
SYN_THREADS ?= 4
SYN_TIMEOUT ?= 600
# The whole block and the transmit queues take longer than the other units
SYN_TIMEOUT_fdl_top ?= 3600
SYN_TIMEOUT_fdl_tx_queues ?= 3600
# The whole block is built for a shorter period than its clock (see synth.tcl)
SYN_AIM_PERIOD_fdl_top ?= 1850
syn_timeout = $(if $(filter command line,$(origin SYN_TIMEOUT)),$(SYN_TIMEOUT),$(or $(SYN_TIMEOUT_$(1)),$(SYN_TIMEOUT)))
SYN_PATHS ?= 20
SYN_DEFINES := FDL_MACROS SYNTHESIS
SYN_SCRIPT := tools/synth.tcl
SYN_REPORT := tools/synth_report.sh

SYN_UNIT_RESETS_fdl_err_unit := rst_ni preset_ni
SYN_UNIT_RESETS_fdl_top := rst_ni preset_ni

SYN_EFFORT ?= medium

# Arguments: output folder, top, file list
syn_run = $(GATESYN) $(SYN_SCRIPT) top $(2) out $(1) sources $(3) sdc $(SYN_SDC) \
  libs '$(SYN_CELL_LIBS)' macro_libs '$(SYN_MACRO_LIBS)' dont_use '$(SYN_DONT_USE)' \
  defines '$(SYN_DEFINES)' resets '$(or $(SYN_UNIT_RESETS_$(2)),rst_ni)' \
  threads $(SYN_THREADS) paths $(SYN_PATHS) effort $(or $(SYN_EFFORT_$(2)),$(SYN_EFFORT)) \
  $(if $(SYN_AIM_PERIOD_$(2)),aim_period $(SYN_AIM_PERIOD_$(2)))

# Arguments: output folder, top, file list. Older results are removed first so that
# a run that fails leaves nothing to be read as its result.
define syn_unit_recipe
	@for lib in $(SYN_CELL_LIBS) $(SYN_MACRO_LIBS); do \
	  test -f $$lib || { echo "synth: $$lib not found (is FLOW_HOME set?)" >&2; exit 2; }; \
	done
	@rm -rf $(1)
	@mkdir -p $(1)
	@echo "synth $(2)"
	@timeout $(call syn_timeout,$(2)) $(call syn_run,$(1),$(2),$(3)) > $(1)/synth.log 2>&1 || \
	  { status=$$?; tail -n 20 $(1)/synth.log; \
	    echo "synth: $(2) failed with status $$status (124 is the time limit)" >&2; exit 1; }
	@grep -E '^(Warning|Note): \[(FLOW-04[0-2]|PROOF-001)\]' $(1)/synth.log || true
endef

.PHONY: synth synth-units

synth:
	$(call syn_unit_recipe,$(SYN_BUILD_DIR)/$(SYN_TOP),$(SYN_TOP),$(SYN_TOP_FILE_LIST))
	@set -o pipefail; $(SYN_REPORT) split $(SYN_BUILD_DIR)/$(SYN_TOP) | \
	  tee $(SYN_BUILD_DIR)/$(SYN_TOP)/units.txt
	@echo
	@$(SYN_REPORT) unit $(SYN_BUILD_DIR)/$(SYN_TOP) $(SYN_TOP)

synth-$(SYN_TOP): synth

# Each unit gets a file list of its own sources
synth-%:
	$(if $(SYN_UNIT_SOURCES_$*),,$(error synth-$*: $* is no unit of syn/units.mk))
	@mkdir -p $(SYN_BUILD_DIR)
	@printf '%s\n' $(SYN_BASE_SOURCES) $(SYN_UNIT_SOURCES_$*) > $(SYN_BUILD_DIR)/$*.f
	$(call syn_unit_recipe,$(SYN_BUILD_DIR)/$*,$*,$(SYN_BUILD_DIR)/$*.f)
	@$(SYN_REPORT) unit $(SYN_BUILD_DIR)/$* $*

# A unit that misses its clock does not stop the others, and the table shows them all
synth-units:
	@-for unit in $(SYN_UNITS); do \
	  $(MAKE) --no-print-directory -f $(firstword $(MAKEFILE_LIST)) synth-$$unit; \
	done
	@echo
	@set -o pipefail; $(SYN_REPORT) table $(SYN_BUILD_DIR) $(SYN_UNITS) | tee $(SYN_BUILD_DIR)/units.txt

# Layout of each unit with gatesyn, the ORFS flow on laypnr and eqcheck, included by the Makefile

LAYPNR ?= laypnr
PNR_BUILD_DIR := $(BUILD_DIR)/pnr
PNR_CONFIG := syn/pnr/config.mk
PNR_SDC := syn/pnr/constraints.sdc
PNR_REPORT_TCL := syn/pnr/report.tcl
PNR_CHECK := syn/pnr/check_reports.sh
PNR_CORES ?= 3
PNR_SYN_EFFORT ?= medium
PNR_EQ_WALL ?= 3600

# The units that fdl_top instantiates, smallest first. The transmit queue parts and
# the CRC are laid out inside their parents (fdl_tx_queues, fdl_flit_framer and
# fdl_rx_flit_checker).
PNR_UNITS ?= fdl_link_ctrl fdl_replay_buffer fdl_func_manager fdl_credit_manager fdl_err_unit \
  fdl_msg_port fdl_dma_bridge fdl_flit_framer fdl_axi_mgr fdl_rx_flit_checker fdl_flit_packer \
  fdl_cpl_tracker fdl_rx_buffer fdl_tlp_unpacker fdl_atc fdl_tx_queues

PNR_CELL_LIBS := $(SYN_CELL_LIBS)
PNR_MACRO_LIBS := $(SYN_MACRO_LIBS)
PNR_PHYSICAL_CELLS := TAPCELL_ASAP7_75t_R FILLERxp5_ASAP7_75t_R FILLER_ASAP7_75t_R \
  DECAPx1_ASAP7_75t_R DECAPx2_ASAP7_75t_R DECAPx4_ASAP7_75t_R DECAPx6_ASAP7_75t_R \
  DECAPx10_ASAP7_75t_R

pnr_abs = $(abspath $(1))

# Arguments: unit folder, unit
pnr_synth = $(GATESYN) --top $(2) \
  $(foreach lib,$(PNR_CELL_LIBS) $(PNR_MACRO_LIBS),--lib $(lib)) \
  $(foreach pattern,$(SYN_DONT_USE),--dont-use '$(pattern)') \
  --sdc $(PNR_SDC) --same-polarity \
  $(foreach reset,$(or $(SYN_UNIT_RESETS_$(2)),rst_ni),--reset $(reset)) \
  --threads $(PNR_CORES) --effort $(PNR_SYN_EFFORT) --stages $(1)/eq/in/stages \
  --stat $(1)/synth/cells.txt -o $(1)/synth/netlist.v -D FDL_MACROS -f $(1)/$(2).f

pnr_ref = $(GATESYN) ref --top $(2) \
  $(foreach lib,$(PNR_CELL_LIBS) $(PNR_MACRO_LIBS),--lib $(lib)) \
  --findings $(1)/eq/findings.txt -o $(1)/eq/in/ref.v -D FDL_MACROS -f $(1)/$(2).f

pnr_results = $(call pnr_abs,$(1))/flow/results/asap7/$(2)/base

# Synthesis leaves 1_2_yosys.v and 1_2_yosys.sdc, and -o keeps the flow from
# running its own synthesis over them.
pnr_flow = $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile \
  DESIGN_CONFIG=$(call pnr_abs,$(PNR_CONFIG)) FDL_UNIT=$(2) \
  FDL_NETLIST=$(call pnr_abs,$(1))/synth/netlist.v WORK_HOME=$(call pnr_abs,$(1))/flow \
  FDL_CELL_AREA=$$(awk '$$NF == "cells" { print $$2; exit }' $(1)/synth/cells.txt) \
  FDL_PORT_BITS=$$(awk '/port bits$$/ { print $$1; exit }' $(1)/synth/cells.txt) \
  OPENROAD_EXE=$$(command -v $(LAYPNR)) NUM_CORES=$(PNR_CORES) \
  -o $(call pnr_results,$(1),$(2))/1_2_yosys.v -o $(call pnr_results,$(1),$(2))/1_2_yosys.sdc \
  finish

# Timing at both corners and the routing counts, read by the check script
pnr_report = FDL_RESULTS=$(call pnr_results,$(1),$(2)) FDL_REPORT_DIR=$(call pnr_abs,$(1))/report \
  FDL_CELL_LIBS_WC='$(PNR_WC_LIBS)' FDL_CELL_LIBS_BC='$(PNR_BC_LIBS)' \
  FDL_MACRO_LIBS='$(PNR_MACRO_LIBS)' FDL_PLATFORM=$(FLOW_HOME)/platforms/asap7 \
  $(LAYPNR) -exit $(PNR_REPORT_TCL)

ASAP7_FF_LIBS := $(subst _SS_,_FF_,$(SYN_CELL_LIBS))
PNR_WC_LIBS := $(SYN_CELL_LIBS)
PNR_BC_LIBS := $(ASAP7_FF_LIBS)

comma := ,
pnr_quoted = $(subst $(eval) ,$(comma) ,$(foreach word,$(1),'$(word)'))
pnr_clocks = $(if $(filter preset_ni,$(SYN_UNIT_RESETS_$(1))),clk_i pclk_i,clk_i)

# The routed netlist is proved in two jobs. The first proves the synthesized netlist against
# the RTL, with the stages of synthesis as hints. The second pairs every register of the
# routed netlist with the one of the same name in the synthesized netlist, so the layout's
# buffers, resized cells and clock tree are checked register by register, and a miss of the
# layout shows apart from one of synthesis.
#
# An x of the reference, where the RTL leaves a value open as in a read past the end of an
# array, may take any value in the first job, as synthesis assumes. gatesyn ref lists them
# under x in findings.txt. Under golden_x free the unpacker's job dropped its hints for lack
# of memory and never finished.

# Arguments: unit. One line of the job file a word.
pnr_eq_common = "verilog_design1_top: '$(1)'" \
  "verilog_design2_top: '$(1)'" \
  "liberty_files: [$(call pnr_quoted,$(PNR_CELL_LIBS) $(PNR_MACRO_LIBS))]" \
  "clock: [$(call pnr_quoted,$(call pnr_clocks,$(1)))]" \
  $(if $(filter pclk_i,$(call pnr_clocks,$(1))),"control_rule: off") \
  "threads: $(PNR_CORES)" \
  "budget_wall_s: $(PNR_EQ_WALL)"

pnr_eq_rtl_job = "input_paths:" \
  "  - ['in/ref.v', 'in/ref.v.boxes']" \
  "  - ['in/netlist.v', 'in/ref.v.boxes']" \
  $(call pnr_eq_common,$(1)) \
  "mode: replace" \
  "golden_x: dont_care" \
  "coarse_cells: true" \
  "hints: ['in/stages']" \
  "report_json: 'rtl.json'" \
  "log_file: 'rtl.log'"

pnr_eq_layout_job = "input_paths:" \
  "  - ['in/netlist.v', 'in/ref.v.boxes']" \
  "  - ['in/routed.v', 'in/ref.v.boxes']" \
  $(call pnr_eq_common,$(1)) \
  "registers: paired" \
  "ignored_cells: [$(call pnr_quoted,$(PNR_PHYSICAL_CELLS))]" \
  "report_json: 'layout.json'" \
  "log_file: 'layout.log'"

# Arguments: unit folder, unit. Both jobs run whatever the first gives, and exit_status holds
# the first status that is not 0.
define pnr_equivalence
	@-$(call pnr_ref,$(1),$(2)) > $(1)/eq/ref.log 2>&1
	@-cp $(1)/synth/netlist.v $(1)/eq/in/netlist.v
	@-cp $(call pnr_results,$(1),$(2))/6_final.v $(1)/eq/in/routed.v
	@printf '%s\n' $(call pnr_eq_rtl_job,$(2)) > $(1)/eq/rtl.yaml
	@printf '%s\n' $(call pnr_eq_layout_job,$(2)) > $(1)/eq/layout.yaml
	@rm -f $(1)/eq/exit_status $(1)/eq/exit_status_rtl $(1)/eq/exit_status_layout
	@cd $(1) && cd "$$(realpath eq)" && \
	  { $(EQCHECK) --config rtl.yaml > run_rtl.log 2>&1; echo $$? > exit_status_rtl; } && \
	  { $(EQCHECK) --config layout.yaml > run_layout.log 2>&1; echo $$? > exit_status_layout; } && \
	  awk '$$1 != 0 { print; found = 1; exit } END { if (!found) print 0 }' \
	    exit_status_rtl exit_status_layout > exit_status
endef

.PHONY: pnr

pnr-%:
	$(if $(SYN_UNIT_SOURCES_$*),,$(error pnr-$*: $* is no unit of syn/units.mk))
	@test -d "$(FLOW_HOME)" || { echo "pnr: FLOW_HOME is not set" >&2; exit 2; }
	@rm -rf $(PNR_BUILD_DIR)/$*
	@mkdir -p $(PNR_BUILD_DIR)/$*/synth $(PNR_BUILD_DIR)/$*/eq/in $(PNR_BUILD_DIR)/$*/report \
	  $(call pnr_results,$(PNR_BUILD_DIR)/$*,$*)
	@printf '%s\n' $(SYN_BASE_SOURCES) $(SYN_UNIT_SOURCES_$*) > $(PNR_BUILD_DIR)/$*/$*.f
	@echo "pnr $*: synthesis"
	@$(call pnr_synth,$(PNR_BUILD_DIR)/$*,$*) > $(PNR_BUILD_DIR)/$*/synth/synth.log 2>&1 || \
	  { tail -n 20 $(PNR_BUILD_DIR)/$*/synth/synth.log; exit 1; }
	@cp $(PNR_BUILD_DIR)/$*/synth/netlist.v $(call pnr_results,$(PNR_BUILD_DIR)/$*,$*)/1_2_yosys.v
	@cp $(PNR_SDC) $(call pnr_results,$(PNR_BUILD_DIR)/$*,$*)/1_2_yosys.sdc
	@echo "pnr $*: layout"
	@$(call pnr_flow,$(PNR_BUILD_DIR)/$*,$*) \
	  > $(PNR_BUILD_DIR)/$*/flow.log 2>&1 || { tail -n 30 $(PNR_BUILD_DIR)/$*/flow.log; \
	  echo "pnr $*: the flow stopped, see $(PNR_BUILD_DIR)/$*/flow.log" >&2; }
	@echo "pnr $*: reports"
	@-$(call pnr_report,$(PNR_BUILD_DIR)/$*,$*) > $(PNR_BUILD_DIR)/$*/report/report.log 2>&1
	@echo "pnr $*: equivalence"
	$(call pnr_equivalence,$(PNR_BUILD_DIR)/$*,$*)
	@$(PNR_CHECK) $(PNR_BUILD_DIR)/$* $*

# The equivalence step and the check again, on the layout that pnr-<unit> left
pnr-equiv-%:
	$(if $(SYN_UNIT_SOURCES_$*),,$(error pnr-equiv-$*: $* is no unit of syn/units.mk))
	@test -s $(PNR_BUILD_DIR)/$*/synth/netlist.v || \
	  { echo "pnr-equiv-$*: no layout of $*, run make pnr-$*" >&2; exit 2; }
	@echo "pnr $*: equivalence"
	$(call pnr_equivalence,$(PNR_BUILD_DIR)/$*,$*)
	@$(PNR_CHECK) $(PNR_BUILD_DIR)/$* $*

# Every unit is laid out, then the netlist of make synth runs the reset check and one
# top-level test. A miss does not stop the other steps, and the target fails on any of them.
pnr:
	@-for unit in $(PNR_UNITS); do \
	  $(MAKE) --no-print-directory -f $(firstword $(MAKEFILE_LIST)) pnr-$$unit; \
	done
	@-$(MAKE) --no-print-directory -f $(firstword $(MAKEFILE_LIST)) gates-reset
	@-$(MAKE) --no-print-directory -f $(firstword $(MAKEFILE_LIST)) gates-test
	@echo
	@set -o pipefail; status=0; \
	$(PNR_CHECK) --table $(PNR_BUILD_DIR) $(PNR_UNITS) | tee $(PNR_BUILD_DIR)/units.txt || status=1; \
	for run in gate_reset $(GATE_TEST); do \
	  result=$$(cat $(GATE_DIR)/$$run.result 2> /dev/null || echo "not run"); \
	  printf '%-22s %s\n' "gates $$run" "$$result" | tee -a $(PNR_BUILD_DIR)/units.txt; \
	  [[ $$result == PASS ]] || status=1; \
	done; \
	[[ $$status -eq 0 ]] || { echo "pnr: a layout or gate-level check failed, see above" >&2; exit 1; }

# Gate-level runs of the synthesized fdl_top in Poppy, four states from X, cells
# from the platform's models without their specify blocks

GATE_DIR := $(BUILD_DIR)/gates
GATE_NETLIST ?= $(SYN_BUILD_DIR)/$(SYN_TOP)/netlist.v
GATE_TEST ?= top_link_config
GATE_TIMEOUT ?= 7200
GATE_CELL_DIR = $(FLOW_HOME)/platforms/asap7/verilog/stdcell
GATE_CELL_MODELS = $(wildcard $(GATE_CELL_DIR)/*_RVT_*.v) $(GATE_CELL_DIR)/empty.v
GATE_POPPY_FLAGS := --threads 1 --stop-after-errors 10 --status-ended -nospecify

# Packages and the macro models under the netlist. The testbench's cover module and
# properties are left out, because they bind to signals inside the units, which the
# flat netlist does not keep. FDL_GATE_LEVEL drops the testbench's other references
# into the units.
define gate_file_list
	@mkdir -p $(GATE_DIR)
	@rm -f $(GATE_DIR)/$(1).result
	@test -s $(GATE_NETLIST) || { echo "gates: $(GATE_NETLIST) is missing, run make synth" >&2; exit 2; }
	@newer=$$(find rtl -newer $(GATE_NETLIST) -type f | head -n 1); \
	test -z "$$newer" || { echo "gates: $$newer is newer than $(GATE_NETLIST), run make synth" >&2; exit 2; }
	@{ grep -E '^\+incdir\+|_pkg\.sv$$' rtl/fdl_top.f; \
	   printf '%s\n' $(wildcard dv/models/*.sv) $(GATE_CELL_MODELS) $(GATE_NETLIST); } > $(GATE_DIR)/design.f
endef

.PHONY: gates-test gates-reset

gates-test:
	$(call gate_file_list,$(GATE_TEST))
	@{ echo "-f $(GATE_DIR)/design.f"; echo "+define+FDL_GATE_LEVEL"; \
	   grep -v -E '^-f rtl/fdl_top\.f$$|fdl_tb_(cover|props)\.sv$$' dv/top/tb_fdl_top.f; } > $(GATE_DIR)/tb_fdl_top.f
	@line=$$(awk -v name=$(GATE_TEST) '$$1 == name' $(TEST_LISTS)); \
	test -n "$$line" || { echo "gates: no test $(GATE_TEST)" >&2; exit 2; }; \
	set -- $$line; shift 3; \
	echo "gates $(GATE_TEST)"; \
	timeout $(GATE_TIMEOUT) $(POPPY) sim $(GATE_POPPY_FLAGS) --status $(GATE_DIR)/$(GATE_TEST).status \
	  -f $(GATE_DIR)/tb_fdl_top.f --top tb_fdl_top --seed 1 +test_name=$(GATE_TEST) "$$@" \
	  > $(GATE_DIR)/$(GATE_TEST).log 2>&1; status=$$?; \
	if [[ $$status -eq 0 ]] && ! grep -q -E '^(ERROR|FATAL):' $(GATE_DIR)/$(GATE_TEST).log && \
	   grep -q "TEST PASSED: $(GATE_TEST)" $(GATE_DIR)/$(GATE_TEST).log; then \
	  echo PASS > $(GATE_DIR)/$(GATE_TEST).result; \
	else \
	  echo FAIL > $(GATE_DIR)/$(GATE_TEST).result; tail -n 20 $(GATE_DIR)/$(GATE_TEST).log; \
	  echo "gates: $(GATE_TEST) failed with status $$status (124 is the time limit)" >&2; exit 1; \
	fi
	@echo "gates $(GATE_TEST): PASS"

gates-reset:
	$(call gate_file_list,gate_reset)
	@echo "gates reset"
	@timeout $(GATE_TIMEOUT) $(POPPY) sim $(GATE_POPPY_FLAGS) --status $(GATE_DIR)/gate_reset.status \
	  -f $(GATE_DIR)/design.f syn/pnr/tb_gate_reset.sv --top tb_gate_reset --seed 1 \
	  > $(GATE_DIR)/gate_reset.log 2>&1; status=$$?; \
	if [[ $$status -eq 0 ]] && ! grep -q -E '^(ERROR|FATAL):' $(GATE_DIR)/gate_reset.log && \
	   grep -q "TEST PASSED: gate_reset" $(GATE_DIR)/gate_reset.log; then \
	  echo PASS > $(GATE_DIR)/gate_reset.result; \
	else \
	  echo FAIL > $(GATE_DIR)/gate_reset.result; tail -n 20 $(GATE_DIR)/gate_reset.log; \
	  echo "gates: the reset check failed with status $$status (124 is the time limit)" >&2; exit 1; \
	fi
	@echo "gates reset: PASS"

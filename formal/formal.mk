# Formal proofs, one folder per proof under formal/

FORMAL_DIR ?= formal
FORMAL_BUILD_DIR ?= build/formal
SBY ?= sby
FORMAL_PROOFS ?= credit cpl_tracker cpl_busy mgr_busy rxb_busy msg_busy atc_busy txq_busy \
  dma_busy func_reset atc_inval atc link tlp_path

# Tasks of each proof, as named in its .sby file
FORMAL_TASKS_credit := bmc cover
FORMAL_TASKS_cpl_tracker := bmc cover
FORMAL_TASKS_cpl_busy := prove cover
FORMAL_TASKS_mgr_busy := prove cover
FORMAL_TASKS_rxb_busy := prove cover
FORMAL_TASKS_msg_busy := prove cover
FORMAL_TASKS_atc_busy := prove cover
FORMAL_TASKS_txq_busy := bmc cover
# The bmc task of dma_busy has not closed and its findings task reaches known issues (see
# README.rst), so only its cover runs here
FORMAL_TASKS_dma_busy := cover
FORMAL_TASKS_func_reset := prove cover
FORMAL_TASKS_atc_inval := bmc cover bmc_link cover_link
FORMAL_TASKS_atc := bmc cover bmc_link
FORMAL_TASKS_link := bmc bmc_wrap cover_wrap
# The bmc task of tlp_path has not closed and cover_long runs past ten minutes (see
# README.rst), so they run only when named
FORMAL_TASKS_tlp_path := cover

FORMAL_RESULTS := $(foreach proof,$(FORMAL_PROOFS),\
  $(foreach task,$(FORMAL_TASKS_$(proof)),$(FORMAL_BUILD_DIR)/$(proof)/$(task).result))

# Tasks run on a copy of the RTL with a deliberate fault, which they must find. Each
# fault names its file and the exact text of the one line it replaces, without the
# indentation, which the copy keeps. The .sby file reads the copy from build/formal, the
# default FORMAL_BUILD_DIR.
FORMAL_FAULTS ?= credit/headroom mgr_busy/unmasked tlp_path/posted
# The straddle fault of tlp_path is not found in useful time (see README.rst), so it runs
# only when named
FORMAL_FAULT_FILE_credit/headroom := rtl/fdl_credit_tx.sv
FORMAL_FAULT_OLD_credit/headroom := localparam int unsigned UncountedPicks = 3;
FORMAL_FAULT_NEW_credit/headroom := localparam int unsigned UncountedPicks = 0;
FORMAL_FAULT_FILE_mgr_busy/unmasked := rtl/fdl_axi_mgr.sv
FORMAL_FAULT_OLD_mgr_busy/unmasked := assign func_busy_o = (write_busy | read_busy) & ~func_in_reset_i;
FORMAL_FAULT_NEW_mgr_busy/unmasked := assign func_busy_o = write_busy | read_busy;
FORMAL_FAULT_FILE_tlp_path/posted := rtl/fdl_tlp_plan.sv
FORMAL_FAULT_OLD_tlp_path/posted := offer[c].drop = (start.meta.dest == DEST_DROP) || cutting_i;
FORMAL_FAULT_NEW_tlp_path/posted := offer[c].drop = (start.meta.dest == DEST_DROP) || cutting_i || start.meta.posted;
FORMAL_FAULT_FILE_tlp_path/straddle := rtl/fdl_tlp_plan.sv
FORMAL_FAULT_OLD_tlp_path/straddle := offer[c].drop = (start.meta.dest == DEST_DROP) || cutting_i;
FORMAL_FAULT_NEW_tlp_path/straddle := offer[c].drop = (start.meta.dest == DEST_DROP) || cutting_i || start.hdr_pos >= FULL_DECODE_DW;

FORMAL_RESULTS += $(foreach fault,$(FORMAL_FAULTS),$(FORMAL_BUILD_DIR)/$(fault).fault)

# Copies of RTL files with package sizes cut down, or with a construct that the Yosys front
# end lacks written another way. Each formal/<proof>/<file>.sed edits rtl/<file>.sv into
# build/formal/<proof>/<file>.sv, which the proof reads instead, and every one of its
# substitutions must change a line.
FORMAL_COPIES := $(patsubst $(FORMAL_DIR)/%.sed,$(FORMAL_BUILD_DIR)/%.sv,\
  $(wildcard $(FORMAL_DIR)/*/*.sed))

$(foreach copy,$(FORMAL_COPIES),$(eval \
  $(dir $(copy))bmc.result $(dir $(copy))cover.result $(dir $(copy))findings.result: $(copy)))

$(FORMAL_BUILD_DIR)/%.sv: $(FORMAL_DIR)/%.sed FORCE
	@mkdir -p $(@D)
	@src=rtl/$(notdir $*).sv; \
	sed -f $< $$src > $@.new && \
	test "$$(diff $$src $@.new | grep -c '^>')" -eq "$$(grep -c '^s' $<)" || \
	  { echo "ERROR $<: a substitution no longer matches $$src"; rm -f $@.new; exit 1; }; \
	if cmp -s $@.new $@; then rm $@.new; else mv $@.new $@; fi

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

# A fault task passes only when the tool finds the fault. The copy is made afresh from the
# current RTL, and a line that is no longer there is an error.
$(FORMAL_BUILD_DIR)/%.fault: FORCE
	@mkdir -p $(@D)
	@proof=$(patsubst %/,%,$(dir $*)); task=$(notdir $*); \
	file='$(FORMAL_FAULT_FILE_$*)'; \
	copy=$(CURDIR)/$(FORMAL_BUILD_DIR)/$$proof/fault_$$task; \
	work=$(CURDIR)/$(FORMAL_BUILD_DIR)/$$proof/$$proof; \
	echo "formal $$proof $$task (fault)"; \
	rm -rf $$copy && mkdir -p $$copy && \
	OLD="$(FORMAL_FAULT_OLD_$*)" NEW="$(FORMAL_FAULT_NEW_$*)" awk \
	  '{ text = $$0; sub(/^ +/, "", text); \
	     if (text == ENVIRON["OLD"]) { found++; match($$0, /^ */); \
	       print substr($$0, 1, RLENGTH) ENVIRON["NEW"]; next } print } \
	   END { exit found != 1 }' $$file > $$copy/$$(basename $$file) || \
	  { echo "ERROR fault line not found" > $@; exit 0; }; \
	start=$$(date +%s); \
	( cd $(FORMAL_DIR)/$$proof && $(SBY) -f --prefix $$work $$proof.sby $$task ) \
	  > $(FORMAL_BUILD_DIR)/$$proof/$$task.log 2>&1; \
	end=$$(date +%s); \
	status=$$(cat $${work}_$$task/status 2>/dev/null | cut -d' ' -f1); \
	case "$$status" in \
	  FAIL) echo "PASS fault found $$((end - start))s" > $@ ;; \
	  PASS) echo "MISSED $$((end - start))s" > $@ ;; \
	  *) echo "$${status:-ERROR} $$((end - start))s" > $@ ;; \
	esac

.PHONY: FORCE
FORCE:

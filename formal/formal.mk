# FORMAL
# One proof file per unit. The units run as parallel make jobs, and SymbiYosys
# takes its task slots from the make job server, so FORMAL_JOBS bounds the
# processes of the whole run. A failed, undecided or timed-out task fails the
# target, and so does a task that left no status behind.
FORMAL_BUILD_DIR ?= $(BUILD_DIR)/formal
FORMAL_JOBS ?= $(shell n=$$(nproc); echo $$(( n < 4 ? n : 4 )))
FORMAL_UNITS := pac_pass_sched pac_result_rob pac_key_buffer pac_key_budget
SBY ?= sby

FORMAL_TARGETS := $(addprefix formal-,$(FORMAL_UNITS))

# RAM PINS UNDER RESET
# A SAT check over the flattened pac_top at the layout's reduced sizes, in each
# variant, that a reset forcing any set of asynchronously reset register bits
# cannot start, drop, move or change a write of the index or bucket RAMs.
RAM_RESET_DIR = $(FORMAL_BUILD_DIR)/pac_ram_reset
RAM_RESET_VARIANTS := v4 v6
RAM_RESET_TARGETS := $(addprefix formal-ram-reset-,$(RAM_RESET_VARIANTS))
RAM_RESET_UNITS := u_index_stage u_bucket_match
RAM_RESET_TIMEOUT ?= 300

.PHONY: formal formal-run $(FORMAL_TARGETS) $(RAM_RESET_TARGETS)

formal:
	@mkdir -p $(FORMAL_BUILD_DIR)
	@rm -rf $(foreach unit,$(FORMAL_UNITS),$(FORMAL_BUILD_DIR)/$(unit)_*) $(RAM_RESET_DIR)
	@date +%s > $(FORMAL_BUILD_DIR)/start
	+@$(MAKE) --no-print-directory -k -j$(FORMAL_JOBS) formal-run; run=$$?; \
	  SBY=$(SBY) bash formal/summary.sh $(FORMAL_BUILD_DIR) $(FORMAL_UNITS:%=formal/%.sby) \
	    > $(FORMAL_BUILD_DIR)/proofs.txt; proofs=$$?; \
	  bash formal/pac_ram_reset.sh summary $(RAM_RESET_DIR) $(RAM_RESET_VARIANTS) \
	    > $(FORMAL_BUILD_DIR)/ram_reset.txt; ram=$$?; \
	  { grep -v -e '^wall time' -e '^formal: ' $(FORMAL_BUILD_DIR)/proofs.txt; \
	    cat $(FORMAL_BUILD_DIR)/ram_reset.txt; \
	    grep '^wall time' $(FORMAL_BUILD_DIR)/proofs.txt; \
	    if test $$run -eq 0 && test $$proofs -eq 0 && test $$ram -eq 0; then \
	      echo 'formal: all tasks passed'; else echo 'formal: FAILED'; fi; \
	  } > $(FORMAL_BUILD_DIR)/summary.txt; \
	  cat $(FORMAL_BUILD_DIR)/summary.txt; \
	  test $$run -eq 0 && test $$proofs -eq 0 && test $$ram -eq 0

formal-run: $(FORMAL_TARGETS) $(RAM_RESET_TARGETS)

$(FORMAL_TARGETS): formal-%: formal/%.sby
	@mkdir -p $(FORMAL_BUILD_DIR)
	+$(SBY) -f --prefix $(FORMAL_BUILD_DIR)/$* $< > $(FORMAL_BUILD_DIR)/$*.log 2>&1 \
	  || { tail -n 20 $(FORMAL_BUILD_DIR)/$*.log; exit 1; }

$(RAM_RESET_TARGETS): formal-ram-reset-%: rtl/pac_%.f formal/pac_ram_reset.tcl
	RAM_RESET_MACROS=$(MACRO_LIST) RAM_RESET_PARAMETERS="$(PNR_PARAMETERS)" \
	  RAM_RESET_UNITS="$(RAM_RESET_UNITS)" RAM_RESET_TIMEOUT=$(RAM_RESET_TIMEOUT) \
	  bash formal/pac_ram_reset.sh run $* $< $(RAM_RESET_DIR)/$*

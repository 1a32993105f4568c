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

.PHONY: formal formal-run $(FORMAL_TARGETS)

formal:
	@mkdir -p $(FORMAL_BUILD_DIR)
	@rm -rf $(foreach unit,$(FORMAL_UNITS),$(FORMAL_BUILD_DIR)/$(unit)_*)
	@date +%s > $(FORMAL_BUILD_DIR)/start
	+@$(MAKE) --no-print-directory -k -j$(FORMAL_JOBS) formal-run; run=$$?; \
	  SBY=$(SBY) bash formal/summary.sh $(FORMAL_BUILD_DIR) $(FORMAL_UNITS:%=formal/%.sby) \
	    > $(FORMAL_BUILD_DIR)/summary.txt; summary=$$?; \
	  cat $(FORMAL_BUILD_DIR)/summary.txt; \
	  test $$run -eq 0 && test $$summary -eq 0

formal-run: $(FORMAL_TARGETS)

$(FORMAL_TARGETS): formal-%: formal/%.sby
	@mkdir -p $(FORMAL_BUILD_DIR)
	+$(SBY) -f --prefix $(FORMAL_BUILD_DIR)/$* $< > $(FORMAL_BUILD_DIR)/$*.log 2>&1 \
	  || { tail -n 20 $(FORMAL_BUILD_DIR)/$*.log; exit 1; }

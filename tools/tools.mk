# SIMULATOR
# The test runner fills in the @NAME@ fields of each template.
SIM_COMMAND := poppy
SIM_RUN = $(SIM_COMMAND) sim --timescale 1ns/1ps --seed @SEED@ -f @FILES@ --top @TOP@ @OPTIONS@ @PLUSARGS@
SIM_V6 := -DPAC_V6
SIM_RANDOM_START := --two-state=random:@SEED@ --two-state-module @MODULE@

# VERILATOR
VERILATOR := verilator
VLT_BUILD_JOBS ?= 2
VLT_BUILD = $(VERILATOR) --binary --timing --assert -O3 -CFLAGS -O2 --timescale 1ns/1ps \
	--x-assign unique --x-initial unique -j $(VLT_BUILD_JOBS) -Mdir @DIR@ -f @FILES@ \
	--top-module @TOP@ @OPTIONS@
VLT_RUN = @DIR@/V@TOP@ +verilator+seed+@SEED@ @OPTIONS@ @PLUSARGS@
VLT_V6 := -DPAC_V6
VLT_RANDOM_START := +verilator+rand+reset+2

# LINT
SLANG := slang
VLT_LINT = $(VERILATOR) --lint-only -Wall
SLANG_LINT = $(SLANG) --quiet -Wextra -Werror

# ELABORATION CHECK
# $(call elab_run,TOP,FILE_LIST,MACRO_SOURCES,MACRO_MODULES,LIST_PREFIX)
ELAB_COMMAND := gatesyn
elab_run = $(ELAB_COMMAND) lint --top $(1) --rules chip --no-latches \
	$(foreach source,$(3),--ours $(source)) $(foreach module,$(4),--blackbox $(module)) \
	--lists $(5) -f $(2)

# TOOL CHECKS
TOOL_COMMANDS := $(SIM_COMMAND) $(ELAB_COMMAND) $(VERILATOR) $(SLANG)

.PHONY: tools-check tools-versions

tools-check:
	@for command in $(TOOL_COMMANDS); do \
	  command -v $$command >/dev/null || { echo "tools-check: $$command not found on PATH" >&2; exit 1; }; \
	done
	@echo "tools-check: $(TOOL_COMMANDS) found"

tools-versions:
	@$(SIM_COMMAND) --version
	@$(ELAB_COMMAND) --version
	@$(VERILATOR) --version
	@$(SLANG) --version

# SYNTHESIS
# $(call synth_run,FILE_LIST,OUTPUT_DIR)
SYNTH_COMMAND := gatesyn
synth_run = SYNTH_THREADS=$$(nproc) TMPDIR=/tmp $(SYNTH_COMMAND) tools/synth.tcl $(1) $(2) > $(2).log 2>&1 || { tail -20 $(2).log; exit 1; }
synth_summary = grep -h 'FLOW-040' $(1).log; cat $(1)/results.txt; awk -f tools/worst_paths.awk $(1)/endpoints.txt | sort -k2 -n > $(1)/worst_by_unit.txt; cat $(1)/worst_by_unit.txt

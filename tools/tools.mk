# SIMULATOR
# The test runner fills in the @NAME@ fields of each template.
SIM_COMMAND := poppy
SIM_RUN = $(SIM_COMMAND) sim --timescale 1ns/1ps --seed @SEED@ -f @FILES@ --top @TOP@ @OPTIONS@ @PLUSARGS@
SIM_V6 := -DPAC_V6
SIM_RANDOM_START := --two-state=random:@SEED@ --two-state-module @MODULE@

# VERILATOR
# Every generated file is compiled on its own, at the level tools/verilator_opt.mk
# gives it, so a build's compile spreads over its jobs.
VERILATOR := verilator
VLT_BUILD_JOBS ?= 2
VLT_CXX_OPT = --output-groups 0 -MAKEFLAGS -f -MAKEFLAGS $(abspath tools/verilator_opt.mk)
VLT_BUILD = $(VERILATOR) --binary --timing --assert -O3 $(VLT_CXX_OPT) --timescale 1ns/1ps \
	--x-assign unique --x-initial unique -j $(VLT_BUILD_JOBS) -Mdir @DIR@ -f @FILES@ \
	--top-module @TOP@ @OPTIONS@
VLT_RUN = @DIR@/V@TOP@ +verilator+seed+@SEED@ @OPTIONS@ @PLUSARGS@
VLT_V6 := -DPAC_V6
VLT_RANDOM_START := +verilator+rand+reset+2

# COVERAGE
# Line coverage gives a point to every block, case item and arm of an if with an else, and
# a branch point to each direction of an if without an else and each arm of a ?:. The C++
# is compiled as for the tests.
VLT_COVERAGE := verilator_coverage
VLT_COV_BUILD_JOBS ?= 2
VLT_COV_BUILD = $(VERILATOR) --binary --timing --assert -O3 $(VLT_CXX_OPT) --timescale 1ns/1ps \
	--x-assign unique --x-initial unique --coverage-line --coverage-user -j $(VLT_COV_BUILD_JOBS) \
	-Mdir @DIR@ -f @FILES@ --top-module @TOP@ @OPTIONS@
VLT_COV_RUN = @DIR@/V@TOP@ +verilator+seed+@SEED@ +verilator+coverage+file+@DATA@ @OPTIONS@ @PLUSARGS@
VLT_COV_MERGE = $(VLT_COVERAGE) --write @OUTPUT@ @INPUTS@
VLT_COV_ANNOTATE = $(VLT_COVERAGE) --annotate @DIR@ --annotate-min 1 @INPUT@
VLT_COV_RANK = $(VLT_COVERAGE) --rank @INPUTS@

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
# $(call synth_run,FILE_LIST,OUTPUT_DIR,TOP)
SYNTH_COMMAND := gatesyn
synth_run = SYNTH_THREADS=$${SYNTH_THREADS:-$$(nproc)} TMPDIR=/tmp $(SYNTH_COMMAND) tools/synth.tcl $(1) $(2) $(3) > $(2).log 2>&1 || { tail -20 $(2).log; exit 1; }
# The summary fails unless the layout estimate says that the clock is met.
synth_summary = grep -h 'FLOW-040' $(1).log && awk -f tools/worst_paths.awk $(1)/estimate.txt | sort -k2 -n > \
	$(1)/worst_by_unit.txt && cat $(1)/worst_by_unit.txt && { grep -Eq 'FLOW-040\].* is met with [0-9.]+ ps to spare' \
	$(1).log || { echo "synth: $(1) does not meet the clock" >&2; exit 1; }; }

# LAYOUT
# Synthesis of a layout block at the slow corner, its reference for the
# equivalence check, and the router that OpenROAD-flow-scripts runs.
PNR_SYNTH_COMMAND := gatesyn
PNR_ROUTER := laypnr
PNR_EQ_COMMAND := eqcheck
PNR_THREADS ?= 3
PNR_LIB_DIR = $(FLOW_HOME)/platforms/asap7/lib/NLDM
PNR_LIBS = $(addprefix $(PNR_LIB_DIR)/,asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz \
	asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz \
	asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz \
	fakeram7_2048x39.lib fakeram7_256x256.lib fakeregfile_128x64.lib)
PNR_DONT_USE = *x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*
PNR_FLOW_TOOLS = OPENROAD_EXE=$(shell command -v $(PNR_ROUTER))

# $(call pnr_synth_run,TOP,FILE_LIST,SDC,OUTPUT_DIR,PARAMETERS)
# Registers keep the polarity of the RTL, so that the equivalence check can pair them.
pnr_synth_run = TMPDIR=/tmp $(PNR_SYNTH_COMMAND) --top $(1) $(addprefix --lib ,$(PNR_LIBS)) \
	$(foreach pattern,$(PNR_DONT_USE),--dont-use '$(pattern)') --sdc $(3) --same-polarity \
	--threads $(PNR_THREADS) $(addprefix -G ,$(5)) --stages $(4)/stages --stat $(4)/cells.txt \
	-o $(4)/netlist.v -f $(2) > $(4)/synth.log 2>&1 || { tail -20 $(4)/synth.log; exit 1; }

# $(call pnr_ref_run,TOP,FILE_LIST,OUTPUT_DIR,PARAMETERS)
pnr_ref_run = $(PNR_SYNTH_COMMAND) ref --top $(1) $(addprefix --lib ,$(PNR_LIBS)) $(addprefix -G ,$(4)) \
	--findings $(3)/findings.txt -o $(3)/ref.v -f $(2) > $(3)/ref.log 2>&1 || { tail -20 $(3)/ref.log; exit 1; }

# $(call pnr_equivalence_run,TOP,REFERENCE_DIR,NETLIST,STAGES_DIR,WORK_DIR)
pnr_equivalence_run = bash tools/pnr_eqcheck.sh $(1) $(2) $(3) $(4) $(5) $(PNR_LIBS)

# GATE-LEVEL SIMULATION
# The netlist runs from X with the platform's RVT cell models, without their
# specify blocks.
PNR_CELL_MODEL_DIR = $(FLOW_HOME)/platforms/asap7/verilog/stdcell
PNR_CELL_MODELS = $(wildcard $(PNR_CELL_MODEL_DIR)/*_RVT_*.v) $(PNR_CELL_MODEL_DIR)/empty.v

# $(call gate_sim_run,FILE_LIST,TOP,SEED,PLUSARGS,LOG)
gate_sim_run = $(SIM_COMMAND) sim --timescale 1ns/1ps --seed $(3) -f $(1) --top $(2) -nospecify $(4) > $(5) 2>&1

PNR_TOOL_COMMANDS = $(PNR_SYNTH_COMMAND) $(PNR_ROUTER) $(PNR_EQ_COMMAND) $(SIM_COMMAND)

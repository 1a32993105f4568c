include tools/tools.mk
include model/model.mk
include formal/formal.mk

.DEFAULT_GOAL := all

BUILD_DIR := build
TOP := pac_top
VARIANTS := v4 v6

MACRO_LIST := rtl/macros/pac_macros.f
MACRO_MODULES := fakeram7_2048x39 fakeram7_256x256 fakeregfile_128x64
macro_sources = $(shell sed -e 's@//.*@@' -e '/^[[:space:]]*$$/d' $(MACRO_LIST))

LINT_WAIVERS_VERILATOR := rtl/lint/verilator_waivers.vlt
LINT_WAIVERS_SLANG := rtl/lint/slang_waivers.f

TEST_LIST ?= dv/tests/tests.txt
KNOWN_FAILING ?= dv/tests/known_failing.txt
TEST_BUILD_DIR ?= $(BUILD_DIR)/tests
TEST_JOBS ?= $(shell nproc)
TEST_TIMEOUT ?= 600

export SIM_RUN SIM_V6 SIM_RANDOM_START VLT_BUILD VLT_RUN VLT_V6 VLT_RANDOM_START
export TEST_LIST KNOWN_FAILING TEST_BUILD_DIR TEST_JOBS TEST_TIMEOUT

LINT_TARGETS := $(foreach variant,$(VARIANTS),lint-verilator-$(variant) lint-slang-$(variant))
ELAB_TARGETS := $(addprefix elab-,$(VARIANTS))

# CONNECTION TRACKER
CT_TOP := pac_ct_top
CT_LINT_TARGETS := $(foreach variant,$(VARIANTS),lint-verilator-ct-$(variant) lint-slang-ct-$(variant))
CT_ELAB_TARGETS := $(addprefix elab-ct-,$(VARIANTS))

.PHONY: all lint test elab synth mutants $(LINT_TARGETS) $(ELAB_TARGETS) $(CT_LINT_TARGETS) $(CT_ELAB_TARGETS)

all: lint test elab

# LINT

lint: $(LINT_TARGETS) $(CT_LINT_TARGETS)

$(addprefix lint-verilator-,$(VARIANTS)): lint-verilator-%: rtl/pac_%.f $(MACRO_LIST) $(LINT_WAIVERS_VERILATOR)
	$(VLT_LINT) --top-module $(TOP) -f $< -f $(MACRO_LIST) $(LINT_WAIVERS_VERILATOR)

$(addprefix lint-slang-,$(VARIANTS)): lint-slang-%: rtl/pac_%.f $(MACRO_LIST) $(LINT_WAIVERS_SLANG)
	$(SLANG_LINT) --top $(TOP) -f $(LINT_WAIVERS_SLANG) -f $< -f $(MACRO_LIST)

$(addprefix lint-verilator-ct-,$(VARIANTS)): lint-verilator-ct-%: rtl/conntrack/pac_ct_%.f $(MACRO_LIST) $(LINT_WAIVERS_VERILATOR)
	$(VLT_LINT) --top-module $(CT_TOP) -f $< -f $(MACRO_LIST) $(LINT_WAIVERS_VERILATOR)

$(addprefix lint-slang-ct-,$(VARIANTS)): lint-slang-ct-%: rtl/conntrack/pac_ct_%.f $(MACRO_LIST) $(LINT_WAIVERS_SLANG)
	$(SLANG_LINT) --top $(CT_TOP) -f $(LINT_WAIVERS_SLANG) -f $< -f $(MACRO_LIST)

# TESTS
test:
	bash dv/run_tests.sh

# ELABORATION
elab: $(ELAB_TARGETS) $(CT_ELAB_TARGETS)

$(ELAB_TARGETS): elab-%: rtl/pac_%.f $(MACRO_LIST)
	@mkdir -p $(BUILD_DIR)/elab
	$(call elab_run,$(TOP),$<,$(macro_sources),$(MACRO_MODULES),$(BUILD_DIR)/elab/$*_)

$(CT_ELAB_TARGETS): elab-ct-%: rtl/conntrack/pac_ct_%.f $(MACRO_LIST)
	@mkdir -p $(BUILD_DIR)/elab
	$(call elab_run,$(CT_TOP),$<,$(macro_sources),$(MACRO_MODULES),$(BUILD_DIR)/elab/ct_$*_)

# SYNTHESIS, FULL SIZE, SLOW CORNER
# The tracker is synthesized after the engine, from the same script and SDC.
synth: rtl/pac_v4.f rtl/conntrack/pac_ct_v4.f syn/pac_top.sdc
	@mkdir -p $(BUILD_DIR)/synth
	$(call synth_run,rtl/pac_v4.f,$(BUILD_DIR)/synth/v4,$(TOP))
	@$(call synth_summary,$(BUILD_DIR)/synth/v4)
	$(call synth_run,rtl/conntrack/pac_ct_v4.f,$(BUILD_DIR)/synth/ct_v4,$(CT_TOP))
	@$(call synth_summary,$(BUILD_DIR)/synth/ct_v4)

# LAYOUT, REDUCED SIZES, WC AND BC CORNERS
# Each unit of the engine and of the tracker is synthesized, placed and routed
# by OpenROAD-flow-scripts from syn/config.mk, checked from the flow's reports
# and proved equal to its RTL. The reduced pac_top and pac_ct_top are
# synthesized whole for one gate-level test each.
PNR_DIR := $(BUILD_DIR)/pnr
PNR_UNITS ?= pac_pass_sched pac_key_select pac_index_stage pac_spill_table pac_bucket_match \
	pac_update_engine pac_key_buffer pac_ingress pac_result_rob pac_regs pac_counters
CT_PNR_UNITS ?= pac_ct_ingress pac_ct_sched pac_ct_table pac_ct_stash pac_ct_track pac_ct_cuckoo \
	pac_ct_aging pac_ct_regs
PNR_PARAMETERS := BUCKET_ROWS=512 INDEX_DEPTH=8192 ROB_SLOTS=128 ROWS_PER_WAY=1024
PNR_CORES ?= 3
PNR_BLOCKS := $(foreach variant,$(VARIANTS),$(addprefix $(variant)/,$(PNR_UNITS) $(CT_PNR_UNITS)))
# Blocks named with a _full suffix keep the full sizes of their unit. The reorder
# buffer reads no field of its ports that depends on the variant, so V4 stands
# for both.
PNR_FULL_BLOCKS ?= v4/pac_result_rob_full
PNR_BLOCKS += $(PNR_FULL_BLOCKS)
# Sources of a unit: its package, the common blocks, its own file and the units
# it instantiates. Tracker units sit in rtl/conntrack with their own package and
# file lists.
pnr_is_ct = $(filter pac_ct_%,$(1))
pnr_rtl = $(if $(call pnr_is_ct,$(1)),rtl/conntrack/$(1).sv,rtl/$(1).sv)
pnr_file_list = $(if $(call pnr_is_ct,$(1)),rtl/conntrack/pac_ct_$(2).f,rtl/pac_$(2).f)
pnr_file_lists = $(foreach variant,$(VARIANTS),$(call pnr_file_list,$(1),$(variant)))
pnr_package = $(if $(call pnr_is_ct,$(1)),rtl/conntrack/pac_ct_pkg.sv,rtl/pac_pkg.sv)
PNR_COMMON_RTL := $(wildcard rtl/common/*.sv)
PNR_SUBMODULES_pac_bucket_match := pac_rule_match
PNR_SUBMODULES_pac_key_buffer := pac_key_budget
PNR_SUBMODULES_pac_spill_table := pac_rule_match
PNR_SUBMODULES_pac_top := $(filter-out pac_pkg pac_top,$(basename $(notdir $(wildcard rtl/pac_*.sv))))
PNR_SUBMODULES_pac_ct_ingress := pac_ct_hash
PNR_SUBMODULES_pac_ct_cuckoo := pac_ct_hash
PNR_SUBMODULES_pac_ct_stash := pac_ct_age
PNR_SUBMODULES_pac_ct_regs := pac_ct_counters
PNR_SUBMODULES_pac_ct_track := pac_ct_age pac_ct_result_queue pac_ct_track_decide pac_ct_track_tcp \
	pac_ct_track_view
PNR_SUBMODULES_pac_ct_top := $(filter-out pac_ct_pkg pac_ct_top,$(basename $(notdir \
	$(wildcard rtl/conntrack/pac_ct_*.sv))))
PNR_FLOW_FILES := syn/config.mk syn/pac_unit.sdc syn/pac_top.sdc syn/pnr/floorplan.tcl \
	syn/pnr/hold_repair.tcl syn/pnr/macro_pin_tracks.tcl syn/pnr/signoff_report.tcl
PNR_GATE_TEST := single_tenant
PNR_GATE_SEED := 35
CT_PNR_GATE_TEST := smoke
CT_PNR_GATE_SEED := 107

pnr_unit = $(patsubst %_full,%,$(notdir $(1)))
pnr_variant = $(patsubst %/,%,$(dir $(1)))
pnr_sdc = syn/$(if $(filter pac_top pac_ct_top,$(1)),pac_top,pac_unit).sdc
pnr_sources = $(call pnr_package,$(1)) $(PNR_COMMON_RTL) $(foreach module,$(1) $(PNR_SUBMODULES_$(1)),$(call \
	pnr_rtl,$(module)))
pnr_parameters = $(foreach pair,$(PNR_PARAMETERS),$(if $(shell grep -Eqs \
	'^\s*parameter\s+(int\s+)?(unsigned\s+)?$(firstword $(subst =, ,$(pair)))\b' $(call pnr_rtl,$(1)) && \
	echo yes),$(pair)))
pnr_block_parameters = $(if $(filter %_full,$(1)),,$(call pnr_parameters,$(call pnr_unit,$(1))))

.PHONY: pnr pnr-blocks pnr-gate pnr-tools
.PRECIOUS: $(PNR_DIR)/%/synth/netlist.v $(PNR_DIR)/%/reference/ref.v $(PNR_DIR)/%/flow/done

pnr:
	@status=0; $(MAKE) --no-print-directory -k pnr-blocks pnr-gate || status=1; \
	python3 syn/pnr/check_reports.py --summary $(addprefix $(PNR_DIR)/,$(PNR_BLOCKS)) || status=1; \
	for gate in gate:pac_top gate_ct:pac_ct_top; do \
	  result=$(PNR_DIR)/$${gate%%:*}/result.txt; netlist=$(PNR_DIR)/v4/$${gate#*:}/synth/netlist.v; \
	  if [ -f $$result ] && { [ ! -f $$netlist ] || [ ! $$result -nt $$netlist ]; }; then rm -f $$result; fi; \
	  echo "gate-level v4/$${gate#*:}: $$(cat $$result 2>/dev/null || echo not run or stale)"; \
	  grep -qx pass $$result 2>/dev/null || status=1; \
	done; exit $$status

pnr-blocks: $(foreach block,$(PNR_BLOCKS),$(PNR_DIR)/$(block)/signoff.json \
	$(PNR_DIR)/$(block)/equivalence/result.txt)

pnr-gate: $(PNR_DIR)/gate/result.txt $(PNR_DIR)/gate_ct/result.txt

pnr-tools:
	@for command in $(PNR_TOOL_COMMANDS) python3; do \
	  command -v $$command >/dev/null || { echo "pnr: $$command not found on PATH" >&2; exit 1; }; \
	done
	@test -f "$(FLOW_HOME)/Makefile" || { echo "pnr: no OpenROAD-flow-scripts in FLOW_HOME" >&2; exit 1; }

.SECONDEXPANSION:
$(PNR_DIR)/%/synth/netlist.v: $$(call pnr_sources,$$(call pnr_unit,$$*)) $$(call pnr_sdc,$$(call pnr_unit,$$*)) \
	$$(call pnr_file_lists,$$(call pnr_unit,$$*)) | pnr-tools
	@rm -rf $(@D) && mkdir -p $(@D)
	$(call pnr_synth_run,$(call pnr_unit,$*),$(call pnr_file_list,$(call pnr_unit,$*),$(call \
	  pnr_variant,$*)),$(call pnr_sdc,$(call pnr_unit,$*)),$(@D),$(call pnr_block_parameters,$*))

$(PNR_DIR)/%/reference/ref.v: $$(call pnr_sources,$$(call pnr_unit,$$*)) $$(call pnr_file_lists,$$(call \
	pnr_unit,$$*)) | pnr-tools
	@rm -rf $(@D) && mkdir -p $(@D)
	$(call pnr_ref_run,$(call pnr_unit,$*),$(call pnr_file_list,$(call pnr_unit,$*),$(call \
	  pnr_variant,$*)),$(@D),$(call pnr_block_parameters,$*))

$(PNR_DIR)/%/flow/done: $(PNR_DIR)/%/synth/netlist.v $(PNR_FLOW_FILES)
	@rm -rf $(@D) $(PNR_DIR)/$*/signoff.json $(PNR_DIR)/$*/equivalence && mkdir -p $(@D)
	env MAKEFLAGS= make -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(abspath syn/config.mk) \
	  PAC_UNIT=$(call pnr_unit,$*) PAC_VARIANT=$(call pnr_variant,$*) PAC_NETLIST=$(abspath $<) \
	  PAC_BLOCK=$(notdir $*) \
	  WORK_HOME=$(abspath $(@D)) NUM_CORES=$(PNR_CORES) $(PNR_FLOW_TOOLS) finish \
	  > $(@D)/flow.log 2>&1 || { tail -20 $(@D)/flow.log; exit 1; }
	@touch $@

$(PNR_DIR)/%/signoff.json: $(PNR_DIR)/%/flow/done syn/pnr/check_reports.py
	python3 syn/pnr/check_reports.py --flow-dir $(PNR_DIR)/$*/flow \
	  --design $(call pnr_unit,$*)_$(call pnr_variant,$*) --block $* --out $@

$(PNR_DIR)/%/equivalence/result.txt: $(PNR_DIR)/%/flow/done $(PNR_DIR)/%/reference/ref.v tools/pnr_eqcheck.sh
	$(call pnr_equivalence_run,$(call pnr_unit,$*),$(PNR_DIR)/$*/reference,$(PNR_DIR)/$*/flow/results/asap7/$(call \
	  pnr_unit,$*)_$(call pnr_variant,$*)/base/6_final.v,$(PNR_DIR)/$*/synth/stages,$(@D))

# The testbench sets the sizes as parameters of pac_top, so the netlist gets them
# back, without effect.
$(PNR_DIR)/gate/result.txt: $(PNR_DIR)/v4/pac_top/synth/netlist.v syn/pnr/pac_gate_reset_check.sv \
	$(wildcard dv/tb/*) $(MACRO_LIST) Makefile tools/tools.mk
	@rm -f $@ && mkdir -p $(@D)
	parameters=$$(echo $(call pnr_parameters,pac_top) | sed -E 's/([A-Z_]+)=([0-9]+)/parameter int \1 = \2,/g; s/,$$//'); \
	  sed "0,/^module pac_top(/s//module pac_top #($$parameters) (/" $< > $(@D)/pac_top_gates.v
	{ grep -v '^-f rtl/' dv/tb/tb_files.f; echo dv/tb/tb_top_reduced.sv; cat $(MACRO_LIST); \
	  echo syn/pnr/pac_gate_reset_check.sv; echo $(PNR_CELL_MODELS) | tr ' ' '\n'; \
	  echo $(@D)/pac_top_gates.v; } > $(@D)/files.f
	$(call gate_sim_run,$(@D)/files.f,tb_top_reduced,$(PNR_GATE_SEED),+TEST=$(PNR_GATE_TEST) \
	  +seed=$(PNR_GATE_SEED),$(@D)/sim.log) || { tail -20 $(@D)/sim.log; echo fail > $@; exit 1; }
	@grep -q 'TEST PASSED tb_top_reduced $(PNR_GATE_TEST)' $(@D)/sim.log && \
	  grep -Eq 'gate reset check: [1-9][0-9]* cycles after reset checked, 0 with' $(@D)/sim.log && \
	  echo pass > $@ || { echo fail > $@; exit 1; }

# The tracker's netlist runs its top-level testbench at the testbench's default
# size, which must be the layout size. A test that reads the design's inner
# signals fails at once in this build.
$(PNR_DIR)/gate_ct/result.txt: $(PNR_DIR)/v4/pac_ct_top/synth/netlist.v syn/pnr/pac_ct_gate_reset_check.sv \
	$(wildcard dv/conntrack/*.sv dv/conntrack/*.svh dv/conntrack/*.f) $(MACRO_LIST) Makefile tools/tools.mk
	@rm -f $@ && mkdir -p $(@D)
	@grep -Eq 'parameter int ROWS_PER_WAY = $(patsubst ROWS_PER_WAY=%,%,$(filter ROWS_PER_WAY=%,$(PNR_PARAMETERS)))\b' \
	  dv/conntrack/tb_ct_top.sv || { echo "pnr: the tracker testbench's default size is not the layout size" >&2; \
	  echo fail > $@; exit 1; }
	parameters=$$(echo $(call pnr_parameters,pac_ct_top) | sed -E 's/([A-Z_]+)=([0-9]+)/parameter int \1 = \2,/g; s/,$$//'); \
	  sed "0,/^module pac_ct_top(/s//module pac_ct_top #($$parameters) (/" $< > $(@D)/pac_ct_top_gates.v
	{ echo +define+PAC_GATE_NETLIST; echo rtl/conntrack/pac_ct_pkg.sv; grep -v '^-f rtl/' dv/conntrack/tb_files.f; \
	  cat $(MACRO_LIST); echo syn/pnr/pac_ct_gate_reset_check.sv; echo $(PNR_CELL_MODELS) | tr ' ' '\n'; \
	  echo $(@D)/pac_ct_top_gates.v; } > $(@D)/files.f
	$(call gate_sim_run,$(@D)/files.f,tb_ct_top,$(CT_PNR_GATE_SEED),+TEST=$(CT_PNR_GATE_TEST) \
	  +seed=$(CT_PNR_GATE_SEED),$(@D)/sim.log) || { tail -20 $(@D)/sim.log; echo fail > $@; exit 1; }
	@grep -q 'TEST PASSED tb_ct_top $(CT_PNR_GATE_TEST)' $(@D)/sim.log && \
	  grep -Eq 'gate reset check: [1-9][0-9]* cycles after reset checked, 0 with' $(@D)/sim.log && \
	  echo pass > $@ || { echo fail > $@; exit 1; }

# PLANTED FAULTS
# The engine's table, then the tracker's
mutants:
	bash dv/mutants/run.sh
	MUTANT_TABLE=dv/mutants/ct_mutants.tsv MUTANT_WAIVERS=dv/mutants/ct_waivers.tsv \
	  MUTANT_WORK=$(BUILD_DIR)/mutants-ct bash dv/mutants/run.sh

# COVERAGE
# Line, branch and cover-point coverage in Verilator over the tests of dv/coverage/tests.txt.
# COV_OPTIONS=--report-only reports on the runs already in COV_DIR.
COV_DIR ?= $(BUILD_DIR)/coverage
COV_JOBS ?= $(shell nproc)
COV_OPTIONS ?=
export VLT_COV_BUILD VLT_COV_RUN VLT_COV_MERGE VLT_COV_ANNOTATE VLT_COV_RANK COV_DIR COV_JOBS

.PHONY: coverage
coverage:
	python3 dv/coverage/run_coverage.py $(COV_OPTIONS)

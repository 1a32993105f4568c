include tools/tools.mk
include model/model.mk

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

.PHONY: all lint test elab synth mutants $(LINT_TARGETS) $(ELAB_TARGETS)

all: lint test elab

# LINT

lint: $(LINT_TARGETS)

$(addprefix lint-verilator-,$(VARIANTS)): lint-verilator-%: rtl/pac_%.f $(MACRO_LIST) $(LINT_WAIVERS_VERILATOR)
	$(VLT_LINT) --top-module $(TOP) -f $< -f $(MACRO_LIST) $(LINT_WAIVERS_VERILATOR)

$(addprefix lint-slang-,$(VARIANTS)): lint-slang-%: rtl/pac_%.f $(MACRO_LIST) $(LINT_WAIVERS_SLANG)
	$(SLANG_LINT) --top $(TOP) -f $(LINT_WAIVERS_SLANG) -f $< -f $(MACRO_LIST)

# TESTS
test:
	bash dv/run_tests.sh

# ELABORATION
elab: $(ELAB_TARGETS)

$(ELAB_TARGETS): elab-%: rtl/pac_%.f $(MACRO_LIST)
	@mkdir -p $(BUILD_DIR)/elab
	$(call elab_run,$(TOP),$<,$(macro_sources),$(MACRO_MODULES),$(BUILD_DIR)/elab/$*_)

# SYNTHESIS, FULL SIZE, SLOW CORNER
synth: rtl/pac_v4.f syn/pac_top.sdc
	@mkdir -p $(BUILD_DIR)/synth
	$(call synth_run,rtl/pac_v4.f,$(BUILD_DIR)/synth/v4)
	@$(call synth_summary,$(BUILD_DIR)/synth/v4)

# PLANTED FAULTS
mutants:
	bash dv/mutants/run.sh

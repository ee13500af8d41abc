SHELL := /bin/bash
.SHELLFLAGS := -o pipefail -c
.DELETE_ON_ERROR:

TOP := eam_top
BUILDS := large small
RTL ?= rtl
OUT ?= build
JOBS ?= $(shell nproc)

VERILATOR ?= verilator
SLANG ?= slang
YOSYS ?= yosys
PYTHON ?= python3

PLATFORM_DIR ?= $(FLOW_HOME)/platforms/asap7
RAM_MACROS := fakeram7_2048x39 fakeram7_256x256 fakeram7_256x34 fakeram7_256x32 \
  fakeram7_128x64 fakeram7_64x256 fakeregfile_128x64 fakeregfile_64x64 fakeregfile_32x46
RAM_MACRO_STUBS := $(OUT)/elab/ram_macros.v

include tools/tools.mk

# Verilator builds once per test and runs each seed from a random initial state. Its warnings
# do not stop a test build, because lint holds the RTL to -Wall and testbench code is not
# linted. RTL files carry no timescale, so they take the testbench's.
VERILATOR_TEST_BUILD = $(VERILATOR) --binary --timing --assert --quiet --x-assign unique \
  --x-initial unique -Wno-fatal --timescale 1ns/1ps -Mdir {objdir} {files} --top-module {top} {flags}
VERILATOR_TEST_RUN = {objdir}/V{top} +verilator+seed+{seed} +verilator+rand+reset+2 {args}

.PHONY: lint test elab clean check-tools

# ============================================================================
# LINT
# ============================================================================
lint: $(addprefix lint-verilator-,$(BUILDS)) $(addprefix lint-slang-,$(BUILDS))

lint-verilator-%:
	$(VERILATOR) --lint-only --quiet -Wall $(RTL)/lint_waivers.vlt -F $(RTL)/build_$*.f \
	  --top-module $(TOP)

# Waived: width casts that are no-ops at some parameter values (useless-cast), and default arms
# kept in unique case statements so that an unknown selector still drives known values
# (case-redundant-default).
SLANG_WAIVERS := -Wno-useless-cast -Wno-case-redundant-default

lint-slang-%:
	$(SLANG) -q -Wextra -Werror $(SLANG_WAIVERS) --top $(TOP) -F $(RTL)/build_$*.f

# ============================================================================
# TEST
# ============================================================================
test:
	$(PYTHON) dv/run_tests.py --manifest dv/tests.list --known-issues doc/known_issues.rst \
	  --rtl $(RTL) --out $(OUT)/test --jobs $(JOBS) \
	  --run sim='$(SIM_TEST)' \
	  --build verilator='$(VERILATOR_TEST_BUILD)' --run verilator='$(VERILATOR_TEST_RUN)'

# ============================================================================
# ELABORATION
# ============================================================================
elab: $(addprefix elab-,$(BUILDS))

elab-%: $(RAM_MACRO_STUBS)
	@start=$$(date +%s%N); \
	$(call SYNTH_ELAB,$(RTL)/build_$*.f) > $(OUT)/elab/$*.log 2>&1; status=$$?; \
	cat $(OUT)/elab/$*.log; \
	echo "elab $*: exit $$status after $$((($$(date +%s%N) - start) / 1000000)) ms"; \
	exit $$status

$(RAM_MACRO_STUBS):
	@mkdir -p $(@D)
	$(YOSYS) -q -p 'read_liberty -lib $(RAM_MACROS:%=$(PLATFORM_DIR)/lib/NLDM/%.lib); write_verilog -blackboxes $@'

# ============================================================================
# HOUSEKEEPING
# ============================================================================
check-tools:
	@status=0; \
	for tool in $(VERILATOR) $(SLANG) $(YOSYS) $(PYTHON) $(SIM_TOOLS); do \
	  command -v $$tool > /dev/null || { echo "missing tool: $$tool" >&2; status=1; }; \
	done; \
	[ -d "$(PLATFORM_DIR)" ] || { echo "missing PDK platform: $(PLATFORM_DIR)" >&2; status=1; }; \
	exit $$status

clean:
	rm -rf $(OUT)

SIM ?= poppy
SYNTH ?= gatesyn
SIM_TOOLS = $(SIM) $(SYNTH)

# Compiles and runs one test at one seed, four-state, assertions on. The test runner fills in
# {files}, {top}, {seed}, {flags} and the run-time arguments {args}.
SIM_TEST = $(SIM) sim {files} --top {top} --seed {seed} {flags} {args}

# Compiles one test without running it, so that a build error is told apart from a failed run
SIM_TEST_BUILD = $(SIM) sim {files} --top {top} {flags} --lint-only

# Reads a build and refuses latches, combinational loops, undriven and multiply driven nets.
# RAM macros stay black boxes, declared by the stubs made from their Liberty files. $(1) is the
# build's file list.
SYNTH_ELAB = $(SYNTH) lint --top $(TOP) --rules chip --no-latches \
  --ours $(RAM_MACRO_STUBS) $(addprefix --blackbox ,$(RAM_MACROS)) -F $(1)

# Synthesizes and times one top. $(1) is the top module, $(2) its file list, $(3) its parameters
# as NAME=VALUE words and $(4) the folder for the netlist, reports and summary.json.
SYNTH_RUN = $(SYNTH) tools/synth.tcl top=$(1) list=$(2) params='$(3)' out=$(4) \
  sdc=$(SYNTH_SDC) libs='$(SYNTH_LIBS)' macros='$(SYNTH_MACRO_LIBS)' \
  dont_use='$(SYNTH_DONT_USE)' threads=$(SYNTH_THREADS)

# Runs the top-level testbench on a netlist from unknown state: four-state with no initial
# values, the kit's cell models read as libraries, specify blocks off. $(1) is the testbench's
# file list, $(2) the netlist and $(3) more options (parameters and plusargs).
GATE_CELL_MODELS = $(wildcard $(PLATFORM_DIR)/verilog/stdcell/asap7sc7p5t_*_RVT_TT_*.v) \
  $(PLATFORM_DIR)/verilog/stdcell/empty.v
SIM_GATES = $(SIM) sim -nospecify $(addprefix -v ,$(GATE_CELL_MODELS)) $(2) -F $(1) \
  --top tb_eam_top --seed 1 $(3)

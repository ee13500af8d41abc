SIM ?= poppy
SYNTH ?= gatesyn
ROUTER ?= laypnr
EQUIV ?= eqcheck
SIM_TOOLS = $(SIM) $(SYNTH)

# Compiles and runs one test at one seed, four-state, assertions on. The test runner fills in
# {files}, {top}, {seed}, {flags} and the run-time arguments {args}.
SIM_TEST = $(SIM) sim {files} --top {top} --seed {seed} {flags} {args}

# Compiles one test without running it, so that a build error is told apart from a failed run
SIM_TEST_BUILD = $(SIM) sim {files} --top {top} {flags} --lint-only

# Reads a build and refuses latches, combinational loops, undriven and multiply driven nets.
# RAM macros stay black boxes, declared by the stubs made from their Liberty files. $(1) is the
# build's file list.
# The clock gate wrapper holds the design's one intended latch, the kit's gate cell (its own
# latch in simulation), so the wrapper is kept as a black box and every other latch is still
# refused. Its body is read all the same, so the gate cell is declared by a stub from Liberty.
SYNTH_ELAB = $(SYNTH) lint --top $(TOP) --rules chip --no-latches \
  --ours $(RAM_MACRO_STUBS) $(addprefix --blackbox ,$(RAM_MACROS)) \
  --ours $(CLOCK_GATE_STUB) --blackbox eam_clock_gate -F $(1)

# Synthesizes and times one top. $(1) is the top module, $(2) its file list, $(3) its parameters
# as NAME=VALUE words and $(4) the folder for the netlist, reports and summary.json. The optional
# $(5) names modules kept as black boxes, $(6) the timing models that stand in for them, and
# $(7) a folder for the stages that guide the equivalence checker.
SYNTH_RUN = $(SYNTH) tools/synth.tcl top=$(1) list=$(2) params='$(3)' out=$(4) \
  sdc=$(SYNTH_SDC) libs='$(SYNTH_LIBS)' macros='$(SYNTH_MACRO_LIBS)' \
  dont_use='$(SYNTH_DONT_USE)' threads=$(SYNTH_THREADS) \
  blackboxes='$(5)' models='$(6)' stages='$(7)'

# Writes a Liberty timing model of a synthesized unit, so that a larger top can be synthesized
# with the unit as a black box. $(1) is the module, $(2) its netlist and $(3) the model. The
# router's shell takes its arguments from the environment.
SYNTH_ABSTRACT = ABSTRACT_TOP=$(1) ABSTRACT_NETLIST=$(2) ABSTRACT_OUT=$(3) ABSTRACT_SDC=$(SYNTH_SDC) \
  ABSTRACT_LIBS='$(SYNTH_LIBS) $(SYNTH_MACRO_LIBS)' \
  $(ROUTER) -no_splash -threads $(SYNTH_THREADS) -exit tools/abstract.tcl

# The stock flow runs on the router through OpenROAD's command line. Without the router on the
# path the flow would take OpenROAD, so the make stops instead.
PNR_FLOW_TOOLS = OPENROAD_EXE=$(or $(shell command -v $(ROUTER)),$(error $(ROUTER) is not on the path))

# Writes the RTL of one top, at its parameters, as the reference for the equivalence check.
# $(1) is the top, $(2) its file list, $(3) its parameters as NAME=VALUE words and $(4) the file.
EQUIV_COMMA := ,
EQUIV_SPACE := $(subst ,, )
EQUIV_REF = $(SYNTH) ref --top $(1) $(addprefix --lib ,$(SYNTH_LIBS) $(SYNTH_MACRO_LIBS)) \
  $(addprefix -G,$(3)) -o $(4) --findings $(4).findings -F $(2)

# Proves a netlist equal to its reference. $(1) is the folder of the job, which the checker runs
# in, with its inputs one folder below (in/ref.v, in/ref.v.boxes, in/netlist.v and the
# synthesis stages in in/stages). $(2) is the top.
# The reference holds the wrapper's ICG instances as the netlist does, so each gate cell is
# compared as a library cell with its partner on the other side (clock_gates: as_cells), and a
# gate copied by the layout has no partner and is refused (cloned_gates: refuse). Both are the
# checker's defaults, written out so that a change of default cannot pass a copied gate.
EQUIV_RUN = cd $(1) && printf '%s\n' \
  'input_paths:' \
  "  - ['in/ref.v', 'in/ref.v.boxes']" \
  "  - ['in/netlist.v', 'in/ref.v.boxes']" \
  "verilog_design1_top: '$(2)'" \
  "verilog_design2_top: '$(2)'" \
  "liberty_files: [$(subst $(EQUIV_SPACE),$(EQUIV_COMMA) ,$(abspath $(SYNTH_LIBS) $(SYNTH_MACRO_LIBS)))]" \
  'mode: replace' \
  'golden_x: free' \
  'coarse_cells: true' \
  "clock: ['i_clk']" \
  "hints: ['in/stages']" \
  'clock_gates: as_cells' \
  'cloned_gates: refuse' \
  'budget_wall_s: $(EQUIV_WALL_S)' \
  'report_json: report.json' \
  'log_file: equivalence.log' > job.yaml && $(EQUIV) --config job.yaml

# Runs the top-level testbench on a netlist from unknown state: four-state with no initial
# values, the kit's cell models read as libraries, specify blocks off. $(1) is the testbench's
# file list, $(2) the netlist and $(3) more options (parameters and plusargs).
GATE_CELL_MODELS = $(wildcard $(PLATFORM_DIR)/verilog/stdcell/asap7sc7p5t_*_RVT_TT_*.v) \
  $(PLATFORM_DIR)/verilog/stdcell/empty.v
SIM_GATES = $(SIM) sim -nospecify $(addprefix -v ,$(GATE_CELL_MODELS)) $(2) -F $(1) \
  --top tb_eam_top --seed 1 $(3)

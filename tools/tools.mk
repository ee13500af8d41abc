SIM ?= poppy
SYNTH ?= gatesyn
SIM_TOOLS = $(SIM) $(SYNTH)

# Compiles and runs one test at one seed, four-state, assertions on. The test runner fills in
# {files}, {top}, {seed}, {flags} and the run-time arguments {args}.
SIM_TEST = $(SIM) sim {files} --top {top} --seed {seed} {flags} {args}

# Reads a build and refuses latches, combinational loops, undriven and multiply driven nets.
# RAM macros stay black boxes, declared by the stubs made from their Liberty files. $(1) is the
# build's file list.
SYNTH_ELAB = $(SYNTH) lint --top $(TOP) --rules chip --no-latches \
  --ours $(RAM_MACRO_STUBS) $(addprefix --blackbox ,$(RAM_MACROS)) -F $(1)

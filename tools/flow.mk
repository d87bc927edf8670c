# simulator: compiled C++ harness flow, same options as the open simulator
SIM_VERILATE := poppy verilate
SIM_OPTS := --cc --exe --build -j $(JOBS) --assert --x-assign unique --x-initial unique \
  -Wno-fatal -Wno-lint -Wno-style --timescale 1ns/1ps \
  -CFLAGS "-O1 -std=c++17 -I$(CURDIR)/dv/model -I$(CURDIR)/dv/harness"
SIM_RUN_OPTS := +verilator+rand+reset+2
# a testbench with its own main and delays, and the prefix of the simulator's error lines
SIM_STANDALONE_OPTS := --main --timing
SIM_ERROR_TEXT := %Error
# builds of mutated copies share their harness objects through the compiler cache
ifneq ($(SIM_CCACHE),)
export OBJCACHE := ccache
endif

# line and branch coverage build, which also runs the eight-lane top-level tests of make
# test, because the simulator's compiled model needs 3.4 times its processor time there
# and CI would not fit two cores (README.rst, Simulation speed)
COV_VERILATE := verilator
COV_OPTS := --cc --exe --build -j $(JOBS) --assert --coverage-line --x-assign unique \
  --x-initial unique -Wno-fatal -Wno-lint -Wno-style --timescale 1ns/1ps \
  -CFLAGS "-O1 -std=c++17 -I$(CURDIR)/dv/model -I$(CURDIR)/dv/harness"
COV_REPORT := verilator_coverage

# lint
LINT_VERILATOR := verilator --lint-only -Wall --timescale 1ns/1ps
LINT_SLANG := slang --timescale 1ns/1ps

# elaboration check by synthesis
ELAB_CMD := gatesyn lint --rules chip --no-latches \
  --ours rtl/models/fakeregfile_128x64.sv --ours rtl/models/fakeram7_256x256.sv
SYNTH_CMD := gatesyn tools/synth.tcl
# verdicts on the whole-design synthesis reports
SYNTH_ESTIMATE_CHECK := python3 tools/estimate_slack.py
CROSS_UNIT_CHECK := python3 tools/cross_unit.py --check

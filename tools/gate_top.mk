# gate-level top test: one-lane mcs_top synthesized, basic_job in the C++
# harness on the netlist, and a run from an unknown state through reset
GATE_TOP_LANES ?= 1
GATE_TOP_TEST ?= basic_job
GATE_TOP_THREADS ?= $(JOBS)
# sources are taken from this commit, or from the working tree when it is empty
GATE_TOP_REVISION ?= HEAD

# BUILD may be relative to the checkout or absolute
GATE_TOP_DIR := $(abspath $(BUILD))/gate-top
GATE_TOP_SOURCE := $(GATE_TOP_DIR)/source
GATE_TOP_NETLIST := $(GATE_TOP_DIR)/synth/mcs_top.v
GATE_TOP_SYNTH := gatesyn $(CURDIR)/tools/synth_gate_top.tcl
GATE_TOP_XSTART_SIM := poppy sim --timescale 1ns/1ps -nospecify --seed 1

# the kit's cell models; the compiled flow builds their tables as well
GATE_TOP_CELL_DIR := $(FLOW_HOME)/platforms/asap7/verilog/stdcell
GATE_TOP_CELL_MODELS := $(addprefix $(GATE_TOP_CELL_DIR)/,asap7sc7p5t_AO_RVT_TT_201020.v \
  asap7sc7p5t_INVBUF_RVT_TT_201020.v asap7sc7p5t_OA_RVT_TT_201020.v asap7sc7p5t_SEQ_RVT_TT_220101.v \
  asap7sc7p5t_SIMPLE_RVT_TT_201020.v)
GATE_TOP_MACRO_MODELS := $(GATE_TOP_SOURCE)/rtl/models/fakeregfile_128x64.sv \
  $(GATE_TOP_SOURCE)/rtl/models/fakeram7_256x256.sv

GATE_TOP_SIM_OPTS := --cc --exe --build -j $(JOBS) --assert --x-assign unique --x-initial unique \
  -Wno-fatal -Wno-lint -Wno-style --timescale 1ns/1ps \
  -CFLAGS "-O1 -std=c++17 -I$(GATE_TOP_SOURCE)/dv/model -I$(GATE_TOP_SOURCE)/dv/harness" \
  -CFLAGS -DMCS_TB_LANES=$(GATE_TOP_LANES) +define+MCS_TB_LANES=$(GATE_TOP_LANES) +define+MCS_TB_NETLIST

.PHONY: gate-top gate-top-source gate-top-synth gate-top-build gate-top-run gate-top-xstart

gate-top-source:
	rm -rf $(GATE_TOP_SOURCE)
	mkdir -p $(GATE_TOP_SOURCE)
	if [ -n "$(GATE_TOP_REVISION)" ]; then \
	  git archive $(GATE_TOP_REVISION) rtl syn dv | tar -x -C $(GATE_TOP_SOURCE); \
	  git log -1 --format='%h %s' $(GATE_TOP_REVISION) > $(GATE_TOP_DIR)/source.txt; \
	else \
	  cp -r rtl syn dv $(GATE_TOP_SOURCE)/; \
	  { git log -1 --format='%h %s'; git status --short rtl syn dv; } > $(GATE_TOP_DIR)/source.txt; \
	fi
	cat $(GATE_TOP_DIR)/source.txt

gate-top-synth: gate-top-source
	rm -rf $(GATE_TOP_DIR)/synth
	cd $(GATE_TOP_SOURCE) && ulimit -f 1048576 && \
	  $(GATE_TOP_SYNTH) $(GATE_TOP_DIR)/synth $(GATE_TOP_LANES) $(GATE_TOP_THREADS) > $(GATE_TOP_DIR)/synth.log 2>&1 \
	  || (tail -n 20 $(GATE_TOP_DIR)/synth.log; exit 1)
	grep -h "FLOW-040" $(GATE_TOP_DIR)/synth.log

gate-top-build: gate-top-synth
	rm -rf $(GATE_TOP_DIR)/top
	mkdir -p $(GATE_TOP_DIR)/top
	cd $(GATE_TOP_SOURCE) && ulimit -f 4194304 && \
	  $(SIM_VERILATE) $(GATE_TOP_SIM_OPTS) --top-module mcs_tb rtl/core/mcs_pkg.sv \
	  $(GATE_TOP_CELL_MODELS) $(GATE_TOP_MACRO_MODELS) $(GATE_TOP_NETLIST) dv/tb/mcs_tb.sv \
	  dv/harness/*.cpp $(MODEL_SRCS) \
	  --Mdir $(GATE_TOP_DIR)/top -o Vmcs_tb > $(GATE_TOP_DIR)/top/build.log 2>&1 \
	  || (tail -n 40 $(GATE_TOP_DIR)/top/build.log; exit 1)

gate-top-run: gate-top-build
	cd $(GATE_TOP_DIR)/top && ulimit -f 1048576 && \
	  timeout 1200 ./Vmcs_tb $(SIM_RUN_OPTS) +test=$(GATE_TOP_TEST) +seed=$(SEED) > run.log 2>&1; \
	  status=$$?; tail -n 2 run.log; \
	  grep -q "^$(GATE_TOP_TEST): [1-9][0-9]* checks, 0 failed" run.log && [ $$status -eq 0 ]

gate-top-xstart: gate-top-synth
	mkdir -p $(GATE_TOP_DIR)/xstart
	cd $(GATE_TOP_DIR)/xstart && ulimit -f 1048576 && \
	  timeout 1200 $(GATE_TOP_XSTART_SIM) -I $(GATE_TOP_SOURCE)/dv/gate \
	  $(GATE_TOP_SOURCE)/rtl/core/mcs_pkg.sv $(GATE_TOP_SOURCE)/dv/gate/mcs_gate_pkg.sv \
	  $(GATE_TOP_CELL_MODELS) $(GATE_TOP_CELL_DIR)/empty.v $(GATE_TOP_MACRO_MODELS) $(GATE_TOP_NETLIST) \
	  $(GATE_TOP_SOURCE)/dv/gate_top/mcs_gate_top_tb.sv --top mcs_gate_top_tb > sim.log 2>&1; \
	  status=$$?; grep -h "checks\|unknown\|ERROR" sim.log | head -n 30; \
	  grep -q "^mcs_top: [1-9][0-9]* checks, 0 failed" sim.log && [ $$status -eq 0 ]

gate-top: gate-top-run gate-top-xstart

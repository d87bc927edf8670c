# unit-level synthesis, layout, equivalence and gate-level reset test
PNR_UNITS ?= mcs_err_mgr mcs_integrity mcs_front_end mcs_wr_dma mcs_rd_dma mcs_lane \
  mcs_rst_sync mcs_dir_scan mcs_dispatch mcs_reorder mcs_merge mcs_pred_lane mcs_piece_span \
  mcs_result_build mcs_agg_lane mcs_result_queue mcs_div64 mcs_div_port mcs_agg mcs_part_arbiter \
  mcs_ramp_split mcs_cross_div mcs_join_walk mcs_window_writer mcs_window_split mcs_window_queue \
  mcs_pattern
PNR_THREADS ?= 4
# sources are taken from this commit, or from the working tree when it is empty
PNR_REVISION ?= HEAD
PNR_CORNERS := WC BC

PNR_SYNTH := gatesyn $(CURDIR)/tools/synth_unit.tcl
PNR_ROUTER := /usr/local/bin/laypnr
PNR_EQUIVALENCE := eqcheck
PNR_GATE_SIM := poppy sim --timescale 1ns/1ps -nospecify --seed 1

PNR_LIB_DIR := $(FLOW_HOME)/platforms/asap7/lib/NLDM
PNR_EQ_LIBS := $(addprefix $(PNR_LIB_DIR)/asap7sc7p5t_,AO_RVT_SS_nldm_211120.lib.gz \
  INVBUF_RVT_SS_nldm_220122.lib.gz OA_RVT_SS_nldm_211120.lib.gz SEQ_RVT_SS_nldm_220123.lib \
  SIMPLE_RVT_SS_nldm_211120.lib.gz) $(PNR_LIB_DIR)/fakeregfile_128x64.lib $(PNR_LIB_DIR)/fakeram7_256x256.lib
PNR_CELL_MODELS := $(addprefix $(FLOW_HOME)/platforms/asap7/verilog/stdcell/,asap7sc7p5t_AO_RVT_TT_201020.v \
  asap7sc7p5t_INVBUF_RVT_TT_201020.v asap7sc7p5t_OA_RVT_TT_201020.v asap7sc7p5t_SEQ_RVT_TT_220101.v \
  asap7sc7p5t_SIMPLE_RVT_TT_201020.v empty.v)

# whole top at a reduced size, with configuration fields replaced through the
# top parameter
PNR_TOP_SIZES ?= lanes=1
PNR_SYNTH_CMD_mcs_top = gatesyn $(CURDIR)/tools/synth_top.tcl
PNR_SYNTH_ARGS_mcs_top = $(PNR_TOP_SIZES)
PNR_GATE_TB_mcs_top = dv/gate_top/mcs_gate_top_tb.sv
PNR_EQ_BUDGET_mcs_top ?= 7200
# the registers are free in mode replace, so the synchronizer that drives the
# clears has no partner of its own and the control rule cannot be met
PNR_EQ_EXTRA_mcs_top = "control_rule: off"

pnr_empty :=
pnr_space := $(pnr_empty) $(pnr_empty)
pnr_comma := ,
PNR_EQ_LIB_LIST := $(subst $(pnr_space),$(pnr_comma)$(pnr_space),$(foreach lib,$(PNR_EQ_LIBS),'$(lib)'))

# BUILD may be relative to the checkout or absolute
PNR_BUILD := $(abspath $(BUILD))

# $(1) unit top
define pnr_unit_rules
PNR_DIR_$(1) := $(PNR_BUILD)/pnr/$(1)
PNR_SOURCE_$(1) := $$(PNR_DIR_$(1))/source
PNR_SYNTH_CMD_$(1) ?= $(PNR_SYNTH) $(1)
PNR_GATE_TB_$(1) ?= dv/gate/$(subst mcs_,mcs_gate_,$(1))_tb.sv
PNR_EQ_BUDGET_$(1) ?= 1800
PNR_EQ_EXTRA_$(1) ?=
PNR_RESULTS_$(1) := $$(PNR_DIR_$(1))/flow/results/asap7/$(1)/base
PNR_FLOW_$(1) := env -u MAKEFLAGS -u MFLAGS -u MAKELEVEL $(MAKE) --no-print-directory -C $$(PNR_DIR_$(1))/flow \
  -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(CURDIR)/syn/pnr/config.mk PNR_UNIT=$(1) \
  PNR_NETLIST=$$(PNR_DIR_$(1))/synth/$(1).v WORK_HOME=$$(PNR_DIR_$(1))/flow \
  OPENROAD_EXE=$(PNR_ROUTER) NUM_CORES=$(PNR_THREADS) \
  -o $$(PNR_RESULTS_$(1))/1_2_yosys.v -o $$(PNR_RESULTS_$(1))/1_2_yosys.sdc

.PHONY: pnr-$(1) pnr-ends-$(1) pnr-synth-$(1) pnr-layout-$(1) pnr-signoff-$(1) pnr-eq-$(1) pnr-gate-$(1)

pnr-synth-$(1):
	rm -rf $$(PNR_SOURCE_$(1))
	mkdir -p $$(PNR_SOURCE_$(1))
	if [ -n "$(PNR_REVISION)" ]; then \
	  git archive $(PNR_REVISION) rtl syn dv/gate dv/gate_top | tar -x -C $$(PNR_SOURCE_$(1)); \
	  git log -1 --format='%h %s' $(PNR_REVISION) > $$(PNR_DIR_$(1))/source.txt; \
	else \
	  mkdir -p $$(PNR_SOURCE_$(1))/dv; \
	  cp -r rtl syn $$(PNR_SOURCE_$(1))/; \
	  cp -r dv/gate dv/gate_top $$(PNR_SOURCE_$(1))/dv/; \
	  { git log -1 --format='%h %s'; git status --short rtl syn dv/gate dv/gate_top; } > $$(PNR_DIR_$(1))/source.txt; \
	fi
	cd $$(PNR_SOURCE_$(1)) && $$(PNR_SYNTH_CMD_$(1)) $$(PNR_DIR_$(1))/synth $(PNR_THREADS) $$(PNR_SYNTH_ARGS_$(1)) \
	  > $$(PNR_DIR_$(1))/synth.log 2>&1 \
	  || (tail -n 20 $$(PNR_DIR_$(1))/synth.log; exit 1)
	grep -h "FLOW-040" $$(PNR_DIR_$(1))/synth.log

# the flow starts from the netlist above, and -o keeps it from running its own synthesis
pnr-layout-$(1): pnr-synth-$(1)
	rm -rf $$(PNR_DIR_$(1))/flow
	mkdir -p $$(PNR_RESULTS_$(1))
	cp $$(PNR_DIR_$(1))/synth/$(1).v $$(PNR_RESULTS_$(1))/1_2_yosys.v
	cp $$(PNR_SOURCE_$(1))/syn/constraints.sdc $$(PNR_RESULTS_$(1))/1_2_yosys.sdc
	$$(PNR_FLOW_$(1)) $$(PNR_RESULTS_$(1))/6_1_fill.odb > $$(PNR_DIR_$(1))/flow.log 2>&1 \
	  || (tail -n 30 $$(PNR_DIR_$(1))/flow.log; exit 1)
	$$(PNR_FLOW_$(1)) 6_1_fill.odb.v >> $$(PNR_DIR_$(1))/flow.log 2>&1 \
	  || (tail -n 30 $$(PNR_DIR_$(1))/flow.log; exit 1)

# the final report refuses to extract a layout with shorts, so this step also
# fails on a route that left DRC violations
pnr-signoff-$(1): pnr-layout-$(1)
	$$(PNR_FLOW_$(1)) finish > $$(PNR_DIR_$(1))/finish.log 2>&1 \
	  || (tail -n 30 $$(PNR_DIR_$(1))/finish.log; exit 1)
	tail -n 22 $$(PNR_DIR_$(1))/finish.log
	for corner in $(PNR_CORNERS); do \
	  $$(PNR_FLOW_$(1)) CORNERS= CORNER=$$$$corner RUN_SCRIPT=$(CURDIR)/syn/pnr/signoff.tcl \
	    RUN_LOG_NAME_STEM=signoff_$$$$corner PNR_SIGNOFF_FILE=$$(PNR_DIR_$(1))/signoff_$$$$corner.txt run \
	    > $$(PNR_DIR_$(1))/signoff_$$$$corner.log 2>&1 \
	    || { tail -n 20 $$(PNR_DIR_$(1))/signoff_$$$$corner.log; exit 1; }; \
	done
	sed -n 's/.*DRT-0199\].*Number of violations = \([0-9]*\).*/all route_drc \1/p' \
	  $$(PNR_DIR_$(1))/flow/logs/asap7/$(1)/base/5_2_route.log | tail -n 1 > $$(PNR_DIR_$(1))/signoff_drc.txt
	cat $$(PNR_DIR_$(1))/signoff_*.txt > $$(PNR_DIR_$(1))/figures.txt
	cat $$(PNR_DIR_$(1))/figures.txt

# worst path to every endpoint of the routed design at both corners, the
# paths among them that cross from one unit into another, and the loads of
# the reset net behind the synchronizer
pnr-ends-$(1):
	for corner in $(PNR_CORNERS); do \
	  $$(PNR_FLOW_$(1)) CORNERS= CORNER=$$$$corner RUN_SCRIPT=$(CURDIR)/syn/pnr/ends.tcl \
	    RUN_LOG_NAME_STEM=ends_$$$$corner PNR_ENDS_FILE=$$(PNR_DIR_$(1))/ends_$$$$corner.txt run \
	    > $$(PNR_DIR_$(1))/ends_$$$$corner.log 2>&1 \
	    || { tail -n 20 $$(PNR_DIR_$(1))/ends_$$$$corner.log; exit 1; }; \
	  python3 tools/cross_unit.py --delay max $$(PNR_DIR_$(1))/ends_$$$$corner.txt \
	    > $$(PNR_DIR_$(1))/cross_unit_$$$${corner}_setup.rpt || exit 1; \
	  python3 tools/cross_unit.py --delay min $$(PNR_DIR_$(1))/ends_$$$$corner.txt \
	    > $$(PNR_DIR_$(1))/cross_unit_$$$${corner}_hold.rpt || exit 1; \
	done
	head -n 12 $$(PNR_DIR_$(1))/cross_unit_*.rpt
	$$(PNR_FLOW_$(1)) CORNERS= CORNER=WC RUN_SCRIPT=$(CURDIR)/syn/pnr/reset_net.tcl RUN_LOG_NAME_STEM=reset_net \
	  PNR_RESET_NET_FILE=$$(PNR_DIR_$(1))/reset_net.txt run > $$(PNR_DIR_$(1))/reset_net.log 2>&1 \
	  || { tail -n 20 $$(PNR_DIR_$(1))/reset_net.log; exit 1; }
	grep -v "^cell" $$(PNR_DIR_$(1))/reset_net.txt

# the checker refuses inputs in its own folder, so they sit one folder below
pnr-eq-$(1): pnr-layout-$(1)
	rm -rf $$(PNR_DIR_$(1))/eq
	mkdir -p $$(PNR_DIR_$(1))/eq/in
	cp $$(PNR_DIR_$(1))/synth/ref/$(1).ref.v $$(PNR_DIR_$(1))/synth/ref/$(1).ref.v.boxes $$(PNR_DIR_$(1))/eq/in/
	cp $$(PNR_RESULTS_$(1))/6_1_fill.odb.v $$(PNR_DIR_$(1))/eq/in/$(1).route.v
	cp -r $$(PNR_DIR_$(1))/synth/stages $$(PNR_DIR_$(1))/eq/in/stages
	printf '%s\n' \
	  "input_paths:" \
	  "  - ['in/$(1).ref.v', 'in/$(1).ref.v.boxes']" \
	  "  - ['in/$(1).route.v', 'in/$(1).ref.v.boxes']" \
	  "verilog_design1_top: '$(1)'" \
	  "verilog_design2_top: '$(1)'" \
	  "liberty_files: [$(PNR_EQ_LIB_LIST)]" \
	  "mode: replace" \
	  "golden_x: dont_care" \
	  "coarse_cells: true" \
	  "clock: ['clk_i']" \
	  "hints: ['in/stages']" \
	  "threads: $(PNR_THREADS)" \
	  "budget_wall_s: $$(PNR_EQ_BUDGET_$(1))" \
	  "report_json: 'report.json'" \
	  "log_file: 'eq.log'" $$(PNR_EQ_EXTRA_$(1)) > $$(PNR_DIR_$(1))/eq/job.yaml
	cd $$(PNR_DIR_$(1))/eq && $(PNR_EQUIVALENCE) --config job.yaml > run.log 2>&1; \
	  status=$$$$?; grep -h "Verdict" run.log; exit $$$$status

pnr-gate-$(1): pnr-synth-$(1)
	mkdir -p $$(PNR_DIR_$(1))/gate
	$(PNR_GATE_SIM) -I $$(PNR_SOURCE_$(1))/dv/gate \
	  $$(PNR_SOURCE_$(1))/rtl/core/mcs_pkg.sv $$(PNR_SOURCE_$(1))/rtl/pred/mcs_pred_pkg.sv \
	  $$(PNR_SOURCE_$(1))/dv/gate/mcs_gate_pkg.sv $(PNR_CELL_MODELS) \
	  $$(wildcard $$(PNR_SOURCE_$(1))/rtl/models/*.sv) \
	  $$(PNR_DIR_$(1))/synth/$(1).v $$(PNR_SOURCE_$(1))/$$(PNR_GATE_TB_$(1)) \
	  --top $(subst mcs_,mcs_gate_,$(1))_tb > $$(PNR_DIR_$(1))/gate/sim.log 2>&1; \
	  status=$$$$?; grep -h "checks\|unknown\|ERROR" $$(PNR_DIR_$(1))/gate/sim.log | head -n 30; \
	  grep -q "^$(1): [1-9][0-9]* checks, 0 failed" $$(PNR_DIR_$(1))/gate/sim.log && [ $$$$status -eq 0 ]

pnr-$(1): pnr-signoff-$(1) pnr-eq-$(1) pnr-gate-$(1)
	awk '$$$$2 ~ /slack|tns/ && $$$$3 < 0 { bad = 1 } $$$$2 ~ /unrouted|drc/ && $$$$3 > 0 { bad = 1 } \
	  $$$$2 == "setup_worst_slack" { corners++ } $$$$2 == "route_drc" { drc = 1 } \
	  END { exit bad || corners != 2 || !drc }' $$(PNR_DIR_$(1))/figures.txt \
	  || (echo "$(1): timing or routing fails, or a figure is missing"; exit 1)
endef
$(foreach unit,$(PNR_UNITS) mcs_top,$(eval $(call pnr_unit_rules,$(unit))))

.PHONY: pnr-top
pnr-top: pnr-mcs_top

PNR_TARGETS := $(addprefix pnr-,$(PNR_UNITS))

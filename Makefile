JOBS ?= $(shell nproc)
BUILD ?= build
SEED ?= 1

# One lock file per core, shared by every stage of this make call and by the makes that
# the stages start, which find the folder in the environment. Every heavy process runs
# through dv/slot.sh with a priority, the lowest number first.
ifndef MCS_SLOTS
export MCS_SLOTS := $(abspath $(BUILD))/slots/$(shell nproc)
$(shell mkdir -p $(MCS_SLOTS) && cd $(MCS_SLOTS) && for n in $$(seq $$(nproc)); do : > slot.$$n; done)
endif
SLOT := $(CURDIR)/dv/slot.sh

include tools/flow.mk

RTL_F := rtl/mcs.f
SIM_F := rtl/mcs_sim.f

UNIT_TESTS :=
-include $(wildcard dv/unit/*/unit.mk)
-include dv/model/model.mk
-include dv/tests.mk
-include dv/credit_compare.mk
-include formal/formal.mk

.PHONY: all lint elab test measure unit top clean model synth cross-unit coverage mutants format

all: lint elab test

# lint both simulators' front ends on the shipped build, then both file lists again as a
# synthesis front end reads them, with the macro models found as library cells
LINT_LIBRARY := -y rtl/models
lint:
	$(SLOT) 30 $(LINT_VERILATOR) rtl/lint_waivers.vlt -f $(SIM_F) --top-module mcs_top
	$(SLOT) 30 $(LINT_SLANG) -f $(SIM_F) --top mcs_top
	for list in $(SIM_F) $(RTL_F); do \
	  $(SLOT) 30 $(LINT_VERILATOR) -DSYNTHESIS rtl/lint_waivers.vlt $(LINT_LIBRARY) -f $$list \
	    --top-module mcs_top || exit 1; \
	  $(SLOT) 30 $(LINT_SLANG) -DSYNTHESIS $(LINT_LIBRARY) -f $$list --top mcs_top || exit 1; \
	done

elab:
	mkdir -p $(BUILD)/elab
	$(SLOT) 30 $(ELAB_CMD) --top mcs_top -f $(RTL_F) > $(BUILD)/elab/elab.log 2>&1 || (cat $(BUILD)/elab/elab.log; exit 1)
	@tail -n 5 $(BUILD)/elab/elab.log

# unit testbenches: dv/unit/NAME/unit.mk sets NAME_TOP, NAME_FILES, NAME_CPP, NAME_ARGS
define unit_rules
$(BUILD)/unit/$(1)/V$$($(1)_TOP): $$(shell cat $$($(1)_FILES) 2>/dev/null) $$($(1)_CPP) $$($(1)_FILES)
	mkdir -p $(BUILD)/unit/$(1)
	$$(SIM_VERILATE) $$(SIM_OPTS) --top-module $$($(1)_TOP) -f $$($(1)_FILES) $$($(1)_CPP) \
	  --Mdir $(BUILD)/unit/$(1) -o V$$($(1)_TOP) > $(BUILD)/unit/$(1)/build.log 2>&1 \
	  || (tail -n 40 $(BUILD)/unit/$(1)/build.log; exit 1)

build-unit-$(1): $(BUILD)/unit/$(1)/V$$($(1)_TOP)

unit-$(1): $(BUILD)/unit/$(1)/V$$($(1)_TOP)
	$(BUILD)/unit/$(1)/V$$($(1)_TOP) $$(SIM_RUN_OPTS) +seed=$(SEED) $$($(1)_ARGS)
endef
$(foreach t,$(UNIT_TESTS),$(eval $(call unit_rules,$(t))))

test:
	bash dv/run_tests.sh $(BUILD)/test

# further seeds and rates of the measurements, run before a release and outside CI
measure:
	bash dv/run_tests.sh --measure $(BUILD)/measure

clean:
	rm -rf $(BUILD)

# protocol model, outside the per-landing checks
MODEL_CHECK := rumur
model:
	mkdir -p $(BUILD)/protocol
	$(MODEL_CHECK) model/commit.m -o $(BUILD)/protocol/commit.c
	cc -O2 -mcx16 -o $(BUILD)/protocol/commit $(BUILD)/protocol/commit.c -lpthread
	timeout 300 $(BUILD)/protocol/commit > $(BUILD)/protocol/commit.log 2>&1; status=$$?; \
	  tail -n 4 $(BUILD)/protocol/commit.log; \
	  grep -q "No error found" $(BUILD)/protocol/commit.log && [ $$status -eq 0 ]

# synthesis and timing of the full design at the slow corner
synth:
	mkdir -p $(BUILD)/synth
	$(SYNTH_CMD) $(BUILD)/synth > $(BUILD)/synth/synth.log 2>&1 || (tail -n 30 $(BUILD)/synth/synth.log; exit 1)
	head -n 40 $(BUILD)/synth/estimate.rpt
	cat $(BUILD)/synth/wns.rpt $(BUILD)/synth/tns.rpt
	$(SYNTH_ESTIMATE_CHECK) $(BUILD)/synth/estimate.rpt $(BUILD)/synth/synth.log

# paths of the synthesis report that start in one unit and end in another, failing on any
# that misses the clock
cross-unit:
	$(CROSS_UNIT_CHECK) $(BUILD)/synth/timing_ends.rpt --paths $(BUILD)/synth/cross_unit_paths.rpt \
	  > $(BUILD)/synth/cross_unit.rpt; status=$$?; head -n 60 $(BUILD)/synth/cross_unit.rpt; exit $$status

# coverage builds of the unit testbenches
define unit_cov_rules
$(BUILD)/cov/unit/$(1)/V$$($(1)_TOP): $$(shell cat $$($(1)_FILES) 2>/dev/null) $$($(1)_CPP) $$($(1)_FILES)
	mkdir -p $(BUILD)/cov/unit/$(1)
	$$(COV_VERILATE) $$(COV_OPTS) --top-module $$($(1)_TOP) -f $$($(1)_FILES) $$($(1)_CPP) \
	  --Mdir $(BUILD)/cov/unit/$(1) -o V$$($(1)_TOP) > $(BUILD)/cov/unit/$(1)/build.log 2>&1 \
	  || (tail -n 40 $(BUILD)/cov/unit/$(1)/build.log; exit 1)

cov-unit-$(1): $(BUILD)/cov/unit/$(1)/V$$($(1)_TOP)
endef
$(foreach t,$(UNIT_TESTS),$(eval $(call unit_cov_rules,$(t))))

# the top-level counts come from the eight-lane runs of make test
coverage: test
	bash dv/run_coverage.sh $(BUILD)/cov

# one-line faults of the mutant table, each on a copy of the tree
mutants:
	python3 dv/mutants/run.py --work $(BUILD)/mutants --jobs $(JOBS)

# place and route unit by unit, and the whole top at a reduced size
# (pnr-top), outside the per-landing checks
include tools/pnr.mk

# one-lane netlist of the top in the top-level harness and from an unknown
# state through reset, outside the per-landing checks
include tools/gate_top.mk

.PHONY: pnr
pnr: $(PNR_TARGETS)

# house formatting of every SystemVerilog source
FORMAT := verible-verilog-format --indentation_spaces=2 --wrap_spaces=2 --inplace
format:
	$(FORMAT) $(wildcard rtl/*/*.sv dv/tb/*.sv dv/unit/*/*.sv dv/gate/*.sv dv/gate_top/*.sv formal/*.sv)

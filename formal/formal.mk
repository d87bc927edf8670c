FORMAL_SBY ?= sby
FORMAL_DIR := $(BUILD)/formal
FORMAL_SRC := $(FORMAL_DIR)/src
FORMAL_JOBS := $(basename $(notdir $(wildcard formal/*.sby)))
FORMAL_RTL := rtl/core/mcs_pkg.sv rtl/prim/mcs_fifo.sv rtl/prim/mcs_ram_1r1w.sv $(wildcard rtl/commit/*.sv) \
  rtl/pred/mcs_pred_pkg.sv rtl/pred/mcs_cross_div.sv rtl/pred/mcs_ramp_split.sv \
  rtl/prim/mcs_skid.sv rtl/pred/mcs_window_part.sv rtl/pred/mcs_window_split.sv \
  rtl/wr_dma/mcs_window_writer.sv rtl/scan/mcs_join_walk.sv rtl/models/fakeregfile_128x64.sv \
  $(wildcard formal/*.sv)

.PHONY: formal formal-sim-pattern

# tasks that took longest in CI, which take the first free slots beside the long simulations
FORMAL_LONG := ramp_split_values reorder_bmc bucket_prove

# The formal front end cannot read implications, so the concurrent assertions are
# dropped from copies of the sources and the wrappers check the same properties. Each
# task of each job runs on its own in a processor slot, and the wall-clock limit of a
# job starts once it holds the slot. Each task also gets a folder and job file of its
# own, because tasks of one job file running side by side share a status database,
# which one of them once failed to open.
formal: formal-sim-pattern
	rm -rf $(FORMAL_DIR)
	mkdir -p $(FORMAL_SRC)
	for file in $(FORMAL_RTL); do \
	  awk -f formal/strip_sva.awk $$file > $(FORMAL_SRC)/$$(basename $$file) || exit 1; \
	done
	status=0; start=$$(date +%s); names=; \
	for job in $(FORMAL_JOBS); do \
	  sed 's|@SRC@|$(abspath $(FORMAL_SRC))|' formal/$$job.sby > $(FORMAL_DIR)/$$job.sby; \
	  tasks=$$(awk '/^\[/ { listed = $$0 == "[tasks]"; next } listed && NF { print $$1 }' formal/$$job.sby); \
	  for task in $${tasks:--}; do \
	    name=$$job; [ $$task = - ] || name=$${job}_$$task; names="$$names $$name"; \
	    priority=45; case " $(FORMAL_LONG) " in *" $$name "*) priority=20 ;; esac; \
	    mkdir -p $(FORMAL_DIR)/$$name.task && cp $(FORMAL_DIR)/$$job.sby $(FORMAL_DIR)/$$name.task/; \
	    (cd $(FORMAL_DIR)/$$name.task && $(SLOT) $$priority $(FORMAL_SBY) -f $$job.sby $${task#-} \
	      > ../$$name.log 2>&1; echo $$? > ../$$name.status) & \
	  done; \
	done; \
	$(SLOT) 45 bash dv/unit/pred/equiv/run.sh $(FORMAL_DIR)/equiv flush --sequential \
	  > $(FORMAL_DIR)/equiv.log 2>&1 || status=1; \
	wait; \
	for name in $$names; do \
	  [ "$$(cat $(FORMAL_DIR)/$$name.status 2>/dev/null)" = 0 ] || status=1; \
	  grep -h "DONE" $(FORMAL_DIR)/$$name.log; \
	  if grep "DONE" $(FORMAL_DIR)/$$name.log | grep -qv "DONE (PASS"; then status=1; fi; \
	  grep -q "DONE (PASS" $(FORMAL_DIR)/$$name.log || status=1; \
	done; \
	cat $(FORMAL_DIR)/equiv.log; \
	[ $$(grep -c "DONE (PASS" $(FORMAL_DIR)/equiv.log) -eq 2 ] || status=1; \
	times > $(FORMAL_DIR)/times.txt; \
	echo "make formal took $$(( $$(date +%s) - start )) s, with $$(tail -n 1 $(FORMAL_DIR)/times.txt \
	  | awk '{ split($$1, user, "m"); split($$2, kernel, "m"); \
	    printf "%.0f", (user[1] + kernel[1]) + (user[2] + kernel[2]) / 60 }') min of processor time"; \
	exit $$status

# One job alone, as formal-JOB, with each task in a folder of its own as above.
formal-%: formal/%.sby
	rm -rf $(FORMAL_SRC)
	mkdir -p $(FORMAL_SRC)
	for file in $(FORMAL_RTL); do \
	  awk -f formal/strip_sva.awk $$file > $(FORMAL_SRC)/$$(basename $$file) || exit 1; \
	done
	status=0; names=; \
	sed 's|@SRC@|$(abspath $(FORMAL_SRC))|' formal/$*.sby > $(FORMAL_DIR)/$*.sby; \
	tasks=$$(awk '/^\[/ { listed = $$0 == "[tasks]"; next } listed && NF { print $$1 }' formal/$*.sby); \
	for task in $${tasks:--}; do \
	  name=$*; [ $$task = - ] || name=$*_$$task; names="$$names $$name"; \
	  rm -rf $(FORMAL_DIR)/$$name.task; mkdir -p $(FORMAL_DIR)/$$name.task; \
	  cp $(FORMAL_DIR)/$*.sby $(FORMAL_DIR)/$$name.task/; \
	  (cd $(FORMAL_DIR)/$$name.task && $(SLOT) 45 $(FORMAL_SBY) -f $*.sby $${task#-} \
	    > ../$$name.log 2>&1; echo $$? > ../$$name.status) & \
	done; \
	wait; \
	for name in $$names; do \
	  [ "$$(cat $(FORMAL_DIR)/$$name.status 2>/dev/null)" = 0 ] || status=1; \
	  grep -h "DONE" $(FORMAL_DIR)/$$name.log || status=1; \
	  grep -q "DONE (PASS" $(FORMAL_DIR)/$$name.log || status=1; \
	done; \
	exit $$status

# The pattern unit's rewind property also runs as a concurrent assertion in the simulator,
# on random streams from the driver in fv_pattern.sv, with both write DMAs always ready
# (where the proof's helper invariants are checked too) and with random readiness.
FORMAL_SIM := $(BUILD)/formal_sim
FORMAL_SIM_SOURCES := rtl/core/mcs_pkg.sv rtl/commit/mcs_carry_select.sv rtl/commit/mcs_pattern.sv \
  formal/fv_pattern.sv

formal-sim-pattern:
	mkdir -p $(FORMAL_SIM)
	for variant in step stall; do \
	  define=; [ $$variant = stall ] && define=-DFV_STALL; \
	  $(SLOT) 30 $(SIM_VERILATE) $(SIM_OPTS) $(SIM_STANDALONE_OPTS) -DFV_SIM $$define \
	    --top-module fv_pattern_sim $(FORMAL_SIM_SOURCES) --Mdir $(FORMAL_SIM)/$$variant \
	    -o fv_pattern_sim > $(FORMAL_SIM)/$$variant.build.log 2>&1 \
	    || { tail -n 30 $(FORMAL_SIM)/$$variant.build.log; exit 1; }; \
	  $(FORMAL_SIM)/$$variant/fv_pattern_sim $(SIM_RUN_OPTS) +seed=$(SEED) \
	    > $(FORMAL_SIM)/$$variant.log 2>&1; status=$$?; \
	  grep -v "^- " $(FORMAL_SIM)/$$variant.log; \
	  [ $$status -eq 0 ] && grep -q "^fv_pattern_sim: seed" $(FORMAL_SIM)/$$variant.log \
	    && ! grep -q "$(SIM_ERROR_TEXT)" $(FORMAL_SIM)/$$variant.log || exit 1; \
	done


FORMAL_SBY ?= sby
FORMAL_DIR := $(BUILD)/formal
FORMAL_SRC := $(FORMAL_DIR)/src
FORMAL_JOBS := $(basename $(notdir $(wildcard formal/*.sby)))
FORMAL_RTL := rtl/core/mcs_pkg.sv rtl/prim/mcs_fifo.sv rtl/prim/mcs_ram_1r1w.sv $(wildcard rtl/commit/*.sv) \
  rtl/pred/mcs_pred_pkg.sv rtl/pred/mcs_cross_div.sv rtl/pred/mcs_ramp_split.sv \
  rtl/prim/mcs_skid.sv rtl/pred/mcs_window_part.sv rtl/pred/mcs_window_split.sv \
  $(wildcard formal/*.sv)

.PHONY: formal

# The formal front end cannot read implications, so the concurrent assertions are
# dropped from copies of the sources and the wrappers check the same properties. The
# jobs run side by side, each engine on one core.
formal:
	rm -rf $(FORMAL_DIR)
	mkdir -p $(FORMAL_SRC)
	for file in $(FORMAL_RTL); do \
	  awk -f formal/strip_sva.awk $$file > $(FORMAL_SRC)/$$(basename $$file) || exit 1; \
	done
	status=0; start=$$(date +%s); \
	for job in $(FORMAL_JOBS); do \
	  sed 's|@SRC@|$(abspath $(FORMAL_SRC))|' formal/$$job.sby > $(FORMAL_DIR)/$$job.sby; \
	  (cd $(FORMAL_DIR) && $(FORMAL_SBY) -f $$job.sby > $$job.log 2>&1; echo $$? > $$job.status) & \
	done; \
	bash dv/unit/pred/equiv/run.sh $(FORMAL_DIR)/equiv flush > $(FORMAL_DIR)/equiv.log 2>&1 || status=1; \
	wait; \
	for job in $(FORMAL_JOBS); do \
	  [ "$$(cat $(FORMAL_DIR)/$$job.status 2>/dev/null)" = 0 ] || status=1; \
	  grep -h "DONE" $(FORMAL_DIR)/$$job.log; \
	  if grep "DONE" $(FORMAL_DIR)/$$job.log | grep -qv "DONE (PASS"; then status=1; fi; \
	  grep -q "DONE (PASS" $(FORMAL_DIR)/$$job.log || status=1; \
	done; \
	cat $(FORMAL_DIR)/equiv.log; \
	[ $$(grep -c "DONE (PASS" $(FORMAL_DIR)/equiv.log) -eq 2 ] || status=1; \
	times > $(FORMAL_DIR)/times.txt; \
	echo "make formal took $$(( $$(date +%s) - start )) s, with $$(tail -n 1 $(FORMAL_DIR)/times.txt \
	  | awk '{ split($$1, user, "m"); split($$2, kernel, "m"); \
	    printf "%.0f", (user[1] + kernel[1]) + (user[2] + kernel[2]) / 60 }') min of processor time"; \
	exit $$status

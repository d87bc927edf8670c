# throughput with three and with four blocks per lane
CREDIT_COUNTS ?= 3 4
CREDIT_SEEDS ?= 1 2 3 4 5 6 7 8
CREDIT_PARALLEL ?= 8
CREDIT_DIR = $(BUILD)/credit_compare

.PHONY: credit-compare credit-compare-build credit-compare-run credit-compare-report

credit-compare: credit-compare-build
	$(MAKE) --no-print-directory credit-compare-run
	$(MAKE) --no-print-directory credit-compare-report

credit-compare-build:
	for blocks in $(CREDIT_COUNTS); do \
	  $(MAKE) --no-print-directory BUILD=$(CREDIT_DIR)/blocks$$blocks TB_LANE_BLOCKS=$$blocks top \
	    || exit 1; \
	done

credit-compare-run:
	for blocks in $(CREDIT_COUNTS); do for seed in $(CREDIT_SEEDS); do \
	  echo "$$blocks $$seed"; \
	done; done | xargs -P $(CREDIT_PARALLEL) -n 2 sh -c \
	  'log=$(CREDIT_DIR)/blocks$$0/throughput_$$1.log; \
	   $(CREDIT_DIR)/blocks$$0/top/Vmcs_tb $(SIM_RUN_OPTS) +test=throughput +seed=$$1 > $$log 2>&1; \
	   echo $$? > $$log.status'

# one line per run, then the lowest, mean and highest figure of each count
credit-compare-report:
	@for blocks in $(CREDIT_COUNTS); do \
	  for seed in $(CREDIT_SEEDS); do \
	    log=$(CREDIT_DIR)/blocks$$blocks/throughput_$$seed.log; \
	    rate=$$(grep -m1 -o '[0-9.]* GB/s at 360 MHz' $$log 2>/dev/null | cut -d' ' -f1); \
	    wait=$$(grep -m1 -o 'credit wait [0-9]* ([0-9.]* of cycles)' $$log 2>/dev/null \
	      | sed 's/.*(\([0-9.]*\) .*/\1/' | awk '{ printf "%.2f%%", 100 * $$1 }'); \
	    idle=$$(grep -m1 -o 'every credit held [0-9]* ([0-9.]* of lane cycles)' $$log 2>/dev/null \
	      | sed 's/.*(\([0-9.]*\) .*/\1/' | awk '{ printf "%.2f%%", 100 * $$1 }'); \
	    status=$$(cat $$log.status 2>/dev/null || echo none); \
	    echo "lane blocks $$blocks, seed $$seed: $${rate:-no figure} GB/s," \
	      "credit wait $${wait:-not reported} of cycles, lanes idle with every credit held" \
	      "$${idle:-not reported} of lane cycles, exit status $$status"; \
	  done; \
	done | tee $(CREDIT_DIR)/report.txt
	@for blocks in $(CREDIT_COUNTS); do \
	  grep "^lane blocks $$blocks," $(CREDIT_DIR)/report.txt | awk -v blocks=$$blocks \
	    '$$6 ~ /^[0-9.]+$$/ { n++; s += $$6; if (n == 1 || $$6 < lo) lo = $$6; if ($$6 > hi) hi = $$6 } \
	     END { if (n) printf "lane blocks %s: %d seeds, lowest %.2f, mean %.3f, highest %.2f GB/s\n", \
	           blocks, n, lo, s / n, hi }'; \
	done | tee -a $(CREDIT_DIR)/report.txt

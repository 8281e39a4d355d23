PYTHON ?= python3
VERILATOR ?= verilator
BUILD ?= build
PERF_DIR := $(BUILD)/perf/bler
# two cores at most, the machine is shared
PERF_VFLAGS := --binary --timing --assert -j 2 -Wno-fatal -Wno-lint -Wno-style \
  --x-assign unique --x-initial unique -O2 -CFLAGS -O1
BLER_ARGS ?=

.PHONY: bler-rtl

bler-rtl:
	@mkdir -p $(PERF_DIR)
	$(PYTHON) dv/perf/bler/gen.py $(PERF_DIR) $(BLER_ARGS)
	$(VERILATOR) $(PERF_VFLAGS) -f rtl/mh.f dv/perf/bler/tb_bler.sv --top-module tb_bler \
	  -Mdir $(PERF_DIR)/obj > $(PERF_DIR)/build.log 2>&1 || (tail -30 $(PERF_DIR)/build.log; exit 1)
	cd $(PERF_DIR) && ./obj/Vtb_bler +verilator+rand+reset+2 +verilator+seed+1 | tee sim.log
	@grep -q "TEST PASSED" $(PERF_DIR)/sim.log && ! grep -q -e "TEST FAILED" -e "%Error" $(PERF_DIR)/sim.log
	$(PYTHON) dv/perf/bler/check.py $(PERF_DIR)

# four carriers at 64QAM, full band, eight subframes of air time, early stop on and off
FULL_DIR := $(BUILD)/perf/fullload
FULL_WORKERS ?= 3

.PHONY: fullload

fullload: $(TOP_BIN)
	@rm -rf $(FULL_DIR) && mkdir -p $(FULL_DIR)/es_on $(FULL_DIR)/es_off
	$(PYTHON) dv/model/fullload.py --workers $(FULL_WORKERS) $(FULL_DIR)/es_on/case $(FULL_DIR)/es_off/case
	@for run in es_on es_off; do \
	  $(TOP_BIN) $(TOP_RUN_ARGS) +case=$(FULL_DIR)/$$run/case +keep_going > $(FULL_DIR)/$$run/sim.log 2>&1 & \
	done; wait
	$(PYTHON) dv/model/fullload.py --check $(FULL_DIR)/es_on $(FULL_DIR)/es_off

# clean jobs of every M on four carriers, TIMING_OFFSET against the definition in double precision
TOFF_DIR := $(BUILD)/perf/toff
TOFF_CASES ?= 12
TOFF_WORKERS ?= 2
TOFF_LEVELS ?= -6 6
TOFF_SEED ?= 1

.PHONY: toff-sweep

toff-sweep: $(TOP_BIN)
	@rm -rf $(TOFF_DIR) && mkdir -p $(TOFF_DIR)
	set -o pipefail; $(PYTHON) dv/perf/toff_sweep.py $(TOP_BIN) $(TOFF_DIR) --cases $(TOFF_CASES) \
	  --seed $(TOFF_SEED) --workers $(TOFF_WORKERS) --levels $(TOFF_LEVELS) | tee $(TOFF_DIR)/table.txt

SHELL := /bin/bash
export TMPDIR ?= /tmp
PYTHON ?= python3
VERILATOR ?= verilator
JOBS ?= $(shell nproc)
BUILD := build
# every model build compiles the same Verilator runtime, so ccache, where installed, compiles it once
export OBJCACHE ?= $(shell command -v ccache)
VFLAGS := --binary --timing --assert -j 4 -Wno-fatal -Wno-lint -Wno-style \
  --x-assign unique --x-initial unique -O2 -CFLAGS -O1
TOP_PARAMS ?=
# most unit tests spend nearly all their time in the C++ compiler, so their models are compiled
# without optimization; the units listed here simulate for seconds, again for each of their mutant
# rows, and keep -O1, as does the top level
UNIT_OPTIMIZED := enc idft idft_empty ingress rrec tdec
UNIT_CFLAGS = $(if $(filter $(T),$(UNIT_OPTIMIZED)),,-CFLAGS -O0)
# UNIT_GEN=0 runs on the stimulus already in the build folder, as the mutant runs do
UNIT_GEN ?= 1

.PHONY: all test lint elab model unit top clean mutants bler-model mutants-eqy synth formal pnr

all: lint test elab

# one unit test: dv/unit/$(T)/tb_$(T).sv, optional gen.py before and check.py after, and the
# plusargs of an optional dv/unit/$(T)/plusargs file
# MH_TB_INTERNAL lets a testbench read the unit's own signals through the hierarchy. The netlist
# build of make gls leaves it out.
unit:
	@test -f dv/unit/$(T)/tb_$(T).sv || (echo "no unit test dv/unit/$(T)/tb_$(T).sv"; exit 1)
	@mkdir -p $(BUILD)/unit/$(T)
	@if [ -f dv/unit/$(T)/gen.py ] && [ "$(UNIT_GEN)" != 0 ]; then $(PYTHON) dv/unit/$(T)/gen.py $(BUILD)/unit/$(T); fi
	$(VERILATOR) $(VFLAGS) $(UNIT_CFLAGS) +define+MH_TB_INTERNAL +incdir+dv/unit/common -f rtl/mh.f $(wildcard dv/unit/$(T)/*.sv) \
	  --top-module tb_$(T) \
	  -Mdir $(BUILD)/unit/$(T)/obj > $(BUILD)/unit/$(T)/build.log 2>&1 || (tail -30 $(BUILD)/unit/$(T)/build.log; exit 1)
	cd $(BUILD)/unit/$(T) && ./obj/Vtb_$(T) +verilator+rand+reset+2 +verilator+seed+1 \
	  $(shell cat dv/unit/$(T)/plusargs 2>/dev/null) $(PLUSARGS) | tee sim.log
	@grep -q "TEST PASSED" $(BUILD)/unit/$(T)/sim.log && ! grep -q -e "TEST FAILED" -e "%Error" $(BUILD)/unit/$(T)/sim.log
	@if [ -f dv/unit/$(T)/check.py ]; then $(PYTHON) dv/unit/$(T)/check.py $(BUILD)/unit/$(T); fi

test:
	$(PYTHON) dv/run_tests.py -j $(JOBS)

lint:
	$(VERILATOR) --lint-only -Wall rtl/lint.vlt -f rtl/mh.f --top-module mh_bdm $(TOP_PARAMS)
	$(VERILATOR) --lint-only -Wall rtl/lint.vlt -f rtl/mh.f --top-module mh_bdm -GENABLE_256QAM=0 -GENABLE_ENC=0
	slang -q -f rtl/mh.f --top mh_bdm
	slang -q -f rtl/mh.f --top mh_bdm -G ENABLE_256QAM=0 -G ENABLE_ENC=0
	# the decoder at the other engine counts it supports
	for n in 2 4 8; do \
	  $(VERILATOR) --lint-only -Wall rtl/lint.vlt -f rtl/mh.f --top-module mh_tdec -GN_ENGINES=$$n && \
	  slang -q -f rtl/mh.f --top mh_tdec -G N_ENGINES=$$n || exit 1; \
	done

elab:
	yosys -q -s syn/elab.ys

model:
	$(MAKE) -C dv/murphi

clean:
	rm -rf $(BUILD)

-include dv/top/top.mk
# long measurements, outside CI
-include dv/perf/perf.mk

mutants:
	$(PYTHON) scripts/mutants.py run -j $(JOBS)

bler-model:
	$(PYTHON) dv/model/bler.py --k 6144 --ebn0 0.40 0.42 0.44 --blocks 1000 --iterations 8

mutants-eqy:
	TMPDIR=/tmp $(PYTHON) scripts/mutants.py prove

# unit synthesis and slow-corner timing with the OpenROAD flow scripts (outside CI)
synth:
	$(MAKE) -f syn/synth.mk UNIT=$(or $(UNIT),mh_bdm)

formal:
	TMPDIR=/tmp $(MAKE) -j $(JOBS) -C dv/formal all BUILD=$(abspath $(BUILD))/formal

# layout of one unit with the stock flow (outside CI)
pnr:
	$(MAKE) -f syn/pnr.mk UNIT=$(or $(UNIT),mh_bus) pnr

-include dv/cover/cover.mk
-include syn/flow.mk

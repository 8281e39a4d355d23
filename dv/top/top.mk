TOP_BUILD := $(BUILD)/top
TOP_OBJ := $(TOP_BUILD)/obj
TOP_BIN := $(TOP_OBJ)/Vtb_mh_bdm
TOP_REDUCED_OBJ := $(TOP_BUILD)/obj_reduced
TOP_REDUCED_BIN := $(TOP_REDUCED_OBJ)/Vtb_mh_bdm
TOP_REDUCED_PARAMS := -GENABLE_256QAM=0 -GENABLE_ENC=0
TOP_SOURCES := dv/top/mh_tb_pkg.sv dv/top/mh_tb_dram.sv dv/top/mh_tb_axi_check.sv \
  dv/top/mh_tb_standin.sv dv/top/tb_mh_bdm.sv
TOP_DPI := dv/top/mh_regs_dpi.c
TOP_RUN_ARGS := +verilator+rand+reset+2 +verilator+seed+1
# make top T=<test> reads the case and plusargs from tests.txt, make top T=<case> NAME=<test>
# PLUSARGS=... takes them from the command line
TOP_NAME = $(or $(NAME),$(T))
TOP_LINE = $(shell awk '!/^\#/ && $$1 == "$(TOP_NAME)"' dv/top/tests.txt)
TOP_CASE = $(if $(NAME),$(T),$(or $(word 2,$(TOP_LINE)),$(T)))
TOP_ARGS = $(if $(NAME),,$(wordlist 3,99,$(TOP_LINE)))

# a build=reduced word among the arguments runs the case on the build without 256QAM and encoder
TOP_VARIANT = $(patsubst build=%,%,$(filter build=%,$(TOP_ARGS) $(PLUSARGS)))
TOP_SIM = $(if $(filter reduced,$(TOP_VARIANT)),$(TOP_REDUCED_BIN),$(TOP_BIN))
TOP_SIM_ARGS = $(filter-out build=%,$(TOP_ARGS) $(PLUSARGS))
TOP_DIR = $(TOP_BUILD)/$(TOP_NAME)
TOP_TESTS = $(shell awk '!/^\#/ && NF { print $$1 }' dv/top/tests.txt)

# coverage runs name a data file per simulation: the encode half of a round trip writes its own
# beside that of the case, and the self-test runs write theirs where nothing reads them
TOP_COVER_FILE = $(filter +verilator+coverage+file+%,$(PLUSARGS))
TOP_ENCODE_ARGS = $(patsubst %.dat,%_encode.dat,$(TOP_COVER_FILE))
TOP_SELFTEST_ARGS ?=

# negative self-checks: stand-in fault and the failure reason it must produce
TOP_FAULTS := 1:crosses~4~KB 2:output~bytes~differ 3:matches~no~descriptor 4:WLAST~not~on~the~last \
  5:o_car_tready 6:NUM_CB 7:before~INIT_DONE 8:W~dropped~or~changed 9:watchdog \
  10:not~written~before~CPL_PROD 11:high~while~i_rst_n~is~low

.PHONY: top top_build top-build top_build_default top_build_reduced top_all top_selftest

$(TOP_BIN): $(TOP_SOURCES) $(TOP_DPI) sw/mh_bdm_regs.h $(wildcard rtl/*.f rtl/*/*.f rtl/*/*.sv)
	@mkdir -p $(TOP_BUILD)
	$(VERILATOR) $(VFLAGS) -f rtl/mh.f $(TOP_SOURCES) $(abspath $(TOP_DPI)) \
	  -CFLAGS -I$(abspath sw) --top-module tb_mh_bdm -Mdir $(TOP_OBJ) \
	  > $(TOP_BUILD)/build.log 2>&1 || (tail -30 $(TOP_BUILD)/build.log; exit 1)

$(TOP_REDUCED_BIN): $(TOP_SOURCES) $(TOP_DPI) sw/mh_bdm_regs.h $(wildcard rtl/*.f rtl/*/*.f rtl/*/*.sv)
	@mkdir -p $(TOP_BUILD)
	$(VERILATOR) $(VFLAGS) -f rtl/mh.f $(TOP_SOURCES) $(abspath $(TOP_DPI)) $(TOP_REDUCED_PARAMS) \
	  -CFLAGS -I$(abspath sw) --top-module tb_mh_bdm -Mdir $(TOP_REDUCED_OBJ) \
	  > $(TOP_BUILD)/build_reduced.log 2>&1 || (tail -30 $(TOP_BUILD)/build_reduced.log; exit 1)

# both simulators
top_build top-build: $(TOP_BIN) $(TOP_REDUCED_BIN)

top_build_default: $(TOP_BIN)

top_build_reduced: $(TOP_REDUCED_BIN)

# one test: the model writes the case, the testbench runs it; a case with a ref folder first
# runs that case without its fault, and the faulted run compares the other jobs against it
top: $(TOP_SIM)
	@test -n "$(NAME)$(TOP_LINE)$(filter random_%,$(T))" || (echo "test $(T) is not in dv/top/tests.txt"; exit 1)
	@rm -rf $(TOP_DIR) && mkdir -p $(TOP_DIR)
	MH_TOP_BIN=$(abspath $(TOP_SIM)) MH_TOP_ARGS="$(TOP_ENCODE_ARGS)" $(PYTHON) dv/model/mkcase.py $(TOP_CASE) $(TOP_DIR)/case
	@if [ -d $(TOP_DIR)/case/ref ]; then \
	  $(TOP_SIM) $(TOP_RUN_ARGS) +case=$(TOP_DIR)/case/ref +ref_dump=$(TOP_DIR)/ref_dump.txt \
	    $(TOP_SIM_ARGS) > $(TOP_DIR)/ref.log 2>&1; \
	  if [ $$? != 0 ] || ! grep -q "^TEST PASSED" $(TOP_DIR)/ref.log; then \
	    tail -20 $(TOP_DIR)/ref.log; echo "the run without the fault failed"; exit 1; fi; fi
	$(TOP_SIM) $(TOP_RUN_ARGS) +case=$(TOP_DIR)/case $(TOP_SIM_ARGS) \
	  $$(test -d $(TOP_DIR)/case/ref && echo +ref=$(TOP_DIR)/ref_dump.txt) \
	  > $(TOP_DIR)/sim.log 2>&1; echo $$? > $(TOP_DIR)/exit_code
	@tail -20 $(TOP_DIR)/sim.log
	@test "$$(cat $(TOP_DIR)/exit_code)" = 0 && grep -q "^TEST PASSED" $(TOP_DIR)/sim.log && \
	  ! grep -q -e "TEST FAILED" -e "%Error" $(TOP_DIR)/sim.log

top_all: $(TOP_BIN)
	@failed=""; for t in $(TOP_TESTS); do \
	  $(MAKE) --no-print-directory top T=$$t > /dev/null 2>&1 || failed="$$failed $$t"; \
	  grep -h -e "^TEST" -e "^reason" $(TOP_BUILD)/$$t/sim.log 2>/dev/null | sed "s/^/$$t: /"; \
	done; test -z "$$failed" || (echo "failed:$$failed"; exit 1)

# the testbench against its stand-in block: clean runs pass, planted faults fail
top_selftest: $(TOP_BIN)
	@rm -rf $(TOP_BUILD)/selftest && mkdir -p $(TOP_BUILD)/selftest
	$(PYTHON) dv/top/selftest_case.py $(TOP_BUILD)/selftest/case
	$(PYTHON) dv/top/selftest_case.py $(TOP_BUILD)/selftest/case_reset --reset
	$(PYTHON) dv/top/selftest_case.py $(TOP_BUILD)/selftest/case_halt --halt
	@status=0; \
	for run in plain:case reset:case_reset halt:case_halt; do \
	  name=$${run%%:*}; log=$(TOP_BUILD)/selftest/$$name.log; \
	  $(TOP_BIN) $(TOP_RUN_ARGS) $(TOP_SELFTEST_ARGS) +selftest +case=$(TOP_BUILD)/selftest/$${run#*:} > $$log 2>&1; code=$$?; \
	  if [ $$code = 0 ] && grep -q "^TEST PASSED" $$log && ! grep -q -e "TEST FAILED" -e "%Error" $$log; \
	  then echo "selftest $$name: passed as it must"; else echo "selftest $$name: FAILED"; status=1; fi; \
	done; \
	for fault in $(TOP_FAULTS); do \
	  number=$${fault%%:*}; reason="$$(echo $${fault#*:} | tr "~" ' ')"; log=$(TOP_BUILD)/selftest/fault$$number.log; \
	  $(TOP_BIN) $(TOP_RUN_ARGS) $(TOP_SELFTEST_ARGS) +selftest +standin_fault=$$number \
	    +case=$(TOP_BUILD)/selftest/case > $$log 2>&1; \
	  if grep -q "^TEST FAILED" $$log && grep -q "FAIL: .*$$reason" $$log && ! grep -q "^TEST PASSED" $$log; \
	  then echo "selftest fault $$number: failed on '$$reason' as it must"; \
	  else echo "selftest fault $$number: NOT caught ('$$reason')"; status=1; fi; \
	done; exit $$status

# the random-traffic seeds outside the CI list, side by side with make -j: make seeds SEEDS="7 8"
SEEDS ?= 1 2 3 4 5 48 50 7 8 9 10 11 12
ENC_SEEDS ?= 2 3 4
WIDE_SEEDS ?= 16 1 2
WIDE_MID_SEEDS ?= 1 2
FULL_SEEDS ?= 1 2 3 4 5 6 7 8 9 10 11 13 14 30 45
SEED_TESTS = $(addprefix random_,$(SEEDS)) $(addprefix random_enc_,$(ENC_SEEDS)) \
  $(addprefix random_wide_,$(WIDE_SEEDS)) $(addprefix random_wide_mid_,$(WIDE_MID_SEEDS)) \
  $(addprefix random_full_,$(FULL_SEEDS))

.PHONY: seeds

seeds: $(addprefix seed-,$(SEED_TESTS))

seed-%: $(TOP_BIN)
	@if $(MAKE) --no-print-directory top T=$* NAME=$* > $(TOP_BUILD)/$*.log 2>&1; then echo "$*: passed"; \
	else echo "$*: FAILED ($(TOP_BUILD)/$*.log)"; exit 1; fi

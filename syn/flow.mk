# whole-design timing and gate-level runs (outside CI)

MH_UNITS := mh_regs mh_ctl mh_ingress mh_fft mh_chest mh_eq mh_idft mh_demap mh_rrec mh_harq \
  mh_tdec mh_crc mh_enc mh_bus
WHOLE := $(abspath $(BUILD))/syn/mh_bdm_whole
unit_netlist = $(abspath $(BUILD))/syn/$(1)/results/asap7/$(1)/base/1_2_yosys.v
GLUE_YOSYS := $(WHOLE)/glue/results/asap7/mh_bdm/base/1_2_yosys.v
GLUE_NETLIST := $(WHOLE)/glue.v

.PHONY: synth-whole synth-glue port-budgets gls gls-reset gls-top gls-top-build gls-top-run

# A unit netlist is made by the unit synthesis when it is missing. One synthesis runs at a time.
define unit_netlist_rule
$(call unit_netlist,$(1)):
	$$(MAKE) -f syn/synth.mk UNIT=$(1)
endef
$(foreach unit,$(MH_UNITS),$(eval $(call unit_netlist_rule,$(unit))))

# Yosys keeps the parameters of a black box on its instance, which the Verilog reader of OpenSTA
# does not take, so they are removed from the glue netlist. The units are linked with their
# default parameters, which are those that mh_bdm sets.
synth-glue:
	@mkdir -p $(WHOLE)/glue
	$(MAKE) --no-print-directory -C $(FLOW_HOME) DESIGN_CONFIG=$(CURDIR)/syn/config.mk \
	  WORK_HOME=$(WHOLE)/glue UNIT=mh_bdm MH_ROOT=$(CURDIR) MH_BLACKBOXES="$(MH_UNITS)" $(GLUE_YOSYS)
	perl -0pe 's/^(\s*mh_\w+) #\(\n.*?\n\s*\) (\\?\S+\s+\()/$$1 $$2/gms' $(GLUE_YOSYS) > $(GLUE_NETLIST)
	@! grep -q '#(' $(GLUE_NETLIST)

# Units left out of WHOLE_UNITS stay black boxes, whose paths OpenSTA does not time. The summary
# names them, so such a run never stands for the whole design.
WHOLE_UNITS ?= $(MH_UNITS)
WHOLE_BLACKBOXES := $(filter-out $(WHOLE_UNITS),$(MH_UNITS))

# Port budgets of the parts laid out on their own: the unit netlists linked under the glue, with
# mh_tdec, mh_chest and mh_idft synthesized with their laid-out sub-modules kept (MH_PARTS=1),
# timed at WC, and every boundary net split between its two sides (syn/port_budgets.tcl).
MH_PARTS_UNITS := mh_tdec mh_chest mh_idft
parts_netlist = $(abspath $(BUILD))/syn/$(1)_parts/results/asap7/$(1)/base/1_2_yosys.v
BUDGET_NETLISTS := $(foreach unit,$(MH_UNITS),$(if $(filter $(unit),$(MH_PARTS_UNITS)),\
  $(call parts_netlist,$(unit)),$(call unit_netlist,$(unit))))

define parts_netlist_rule
$(call parts_netlist,$(1)):
	$$(MAKE) -f syn/synth.mk UNIT=$(1) MH_PARTS=1 MH_SYNTH_TAG=_parts
endef
$(foreach unit,$(MH_PARTS_UNITS),$(eval $(call parts_netlist_rule,$(unit))))

# unit netlists linked under the glue of mh_bdm and timed at the slow corner; MH_PARTS=1 links the
# netlists of make port-budgets instead
WHOLE_NETLISTS = $(if $(MH_PARTS),$(BUDGET_NETLISTS),$(foreach unit,$(WHOLE_UNITS),$(call unit_netlist,$(unit))))

synth-whole: $(WHOLE_NETLISTS)
	@if [ ! -f $(GLUE_NETLIST) ]; then $(MAKE) synth-glue; fi
	$(MAKE) --no-print-directory -f syn/synth.mk UNIT=mh_bdm WORK=$(WHOLE)/glue synth-libs > /dev/null
	rm -f $(WHOLE)/summary.txt
	cd $(WHOLE) && LIBS_FILE=glue/wc_libs.txt SDC=$(CURDIR)/syn/constraints.sdc \
	  NETLISTS="$(GLUE_NETLIST) $(WHOLE_NETLISTS)" \
	  BLACKBOXES="$(if $(MH_PARTS),,$(WHOLE_BLACKBOXES))" \
	  /usr/bin/time -f "sta_seconds %e\nsta_peak_kb %M" -o time.txt \
	  sta -no_init -no_splash -exit $(CURDIR)/syn/sta_whole.tcl > sta.log 2>&1 \
	  || (tail -20 sta.log; exit 1)
	cat $(WHOLE)/summary_whole.txt $(WHOLE)/time.txt > $(WHOLE)/summary.txt
	@cat $(WHOLE)/summary.txt

port-budgets: $(BUDGET_NETLISTS)
	@if [ ! -f $(GLUE_NETLIST) ]; then $(MAKE) synth-glue; fi
	$(MAKE) --no-print-directory -f syn/synth.mk UNIT=mh_bdm WORK=$(WHOLE)/glue synth-libs > /dev/null
	cd $(WHOLE) && LIBS_FILE=glue/wc_libs.txt SDC=$(CURDIR)/syn/constraints.sdc TOP=mh_bdm \
	  NETLISTS="$(GLUE_NETLIST) $(BUDGET_NETLISTS)" BUDGETS=$(CURDIR)/syn/port_budgets.txt.new \
	  sta -no_init -no_splash -exit $(CURDIR)/syn/port_budgets.tcl > budgets.log 2>&1 \
	  || (tail -20 budgets.log; exit 1)
	mv syn/port_budgets.txt.new syn/port_budgets.txt

# Gate-level run of one unit: the unit test of dv/unit/$(T) on the synthesized netlist in
# Verilator, from random state, then the reset of the netlist from X in Icarus.
GLS_UNIT := $(or $(UNIT),mh_ctl)
GLS_TEST := $(or $(T),$(patsubst mh_%,%,$(GLS_UNIT)))
GLS_DIR := $(abspath $(BUILD))/gls/$(GLS_TEST)
GLS_NETLIST := $(call unit_netlist,$(GLS_UNIT))
# the wrapper takes the parameters of the unit's RTL header
GLS_UNIT_RTL := rtl/$(patsubst mh_%,%,$(GLS_UNIT))/$(GLS_UNIT).sv
ASAP7_CELLS := $(FLOW_HOME)/platforms/asap7/verilog/stdcell
ASAP7_MODELS := $(wildcard $(ASAP7_CELLS)/*RVT*.v) $(ASAP7_CELLS)/empty.v
ASAP7_MODELS_VERILATOR := $(filter-out %_SEQ_RVT_TT_220101.v,$(ASAP7_MODELS)) $(ASAP7_CELLS)/dff.v \
  dv/gls/seq_cells.v
MH_PKGS = $(shell sed -n 's/^-f //p' rtl/mh.f | xargs cat | grep '_pkg\.sv$$')
# The C++ of a netlist is compiled without optimization, because at -O1 one file of a large netlist
# takes the compiler several gigabytes.
GLS_VFLAGS := $(filter-out -j 4,$(VFLAGS)) -j 2 -CFLAGS -O0
# RTL that a unit test instantiates beside the unit
GLS_RTL_crc := rtl/crc/mh_crc_matrix.sv
GLS_RTL_enc := rtl/crc/mh_crc_matrix.sv
GLS_RTL_tdec := rtl/crc/mh_crc_matrix.sv
GLS_RTL_idft := rtl/idft/mh_idft_twiddle.sv rtl/idft/mh_idft_bfly.sv

gls: $(GLS_NETLIST)
	@mkdir -p $(GLS_DIR)
	$(PYTHON) syn/ram/check/macros.py $(GLS_DIR)/macros.sv
	@if [ -f dv/unit/$(GLS_TEST)/gen.py ]; then $(PYTHON) dv/unit/$(GLS_TEST)/gen.py $(GLS_DIR); fi
	$(PYTHON) dv/gls/wrap.py $(GLS_NETLIST) $(GLS_UNIT) $(or $(wildcard dv/gls/$(GLS_TEST).probes),-) \
	  $(GLS_DIR)/gate.v $(GLS_DIR)/wrapper.sv $(GLS_UNIT_RTL)
	$(VERILATOR) $(GLS_VFLAGS) +incdir+dv/unit/common $(MH_PKGS) $(GLS_RTL_$(GLS_TEST)) $(GLS_DIR)/macros.sv $(GLS_DIR)/gate.v \
	  $(GLS_DIR)/wrapper.sv $(ASAP7_MODELS_VERILATOR) $(wildcard dv/unit/$(GLS_TEST)/*.sv) \
	  --top-module tb_$(GLS_TEST) -Mdir $(GLS_DIR)/obj \
	  > $(GLS_DIR)/build.log 2>&1 || (tail -30 $(GLS_DIR)/build.log; exit 1)
	cd $(GLS_DIR) && ./obj/Vtb_$(GLS_TEST) +verilator+rand+reset+2 +verilator+seed+1 $(PLUSARGS) > sim.log; \
	  tail -5 sim.log
	@grep -q "TEST PASSED" $(GLS_DIR)/sim.log && ! grep -q -e "TEST FAILED" -e "%Error" $(GLS_DIR)/sim.log
	@if [ -f dv/unit/$(GLS_TEST)/check.py ]; then $(PYTHON) dv/unit/$(GLS_TEST)/check.py $(GLS_DIR); fi
	$(MAKE) --no-print-directory gls-reset UNIT=$(GLS_UNIT)

# the reset of the netlist from X alone, with the watch rules of dv/gls/<name>.reset if present
GLS_RESET_DIR := $(abspath $(BUILD))/gls/reset_$(patsubst mh_%,%,$(GLS_UNIT))
GLS_RESET_RULES := $(or $(wildcard dv/gls/$(patsubst mh_%,%,$(GLS_UNIT)).reset),-)

gls-reset: $(GLS_NETLIST)
	@mkdir -p $(GLS_RESET_DIR)
	$(PYTHON) syn/ram/check/macros.py $(GLS_RESET_DIR)/macros.sv
	$(PYTHON) dv/gls/reset_tb.py $(GLS_NETLIST) $(GLS_UNIT) $(GLS_RESET_DIR)/tb_gls_reset.v $(GLS_RESET_RULES)
	iverilog -g2012 -o $(GLS_RESET_DIR)/reset.vvp -s tb_gls_reset $(GLS_RESET_DIR)/tb_gls_reset.v \
	  $(GLS_NETLIST) $(ASAP7_MODELS) $(GLS_RESET_DIR)/macros.sv > $(GLS_RESET_DIR)/build.log 2>&1 \
	  || (tail -30 $(GLS_RESET_DIR)/build.log; exit 1)
	vvp -n $(GLS_RESET_DIR)/reset.vvp > $(GLS_RESET_DIR)/reset.log; grep -v "^data output" $(GLS_RESET_DIR)/reset.log
	@grep -q "TEST PASSED" $(GLS_RESET_DIR)/reset.log && ! grep -q "TEST FAILED" $(GLS_RESET_DIR)/reset.log

# One top-level test (T, default qpsk_small) with the netlist of one unit in place of its RTL and
# the rest of mh_bdm in RTL. A case with a reference run first runs that case without its fault
# on the same build, as make top does.
GLS_TOP_NAME := $(patsubst mh_%,%,$(GLS_UNIT))
GLS_TOP_T := $(or $(T),qpsk_small)
GLS_TOP_DIR := $(abspath $(BUILD))/gls/top_$(GLS_TOP_NAME)
# Only the RTL of modules that the netlist defines is left out, because other units share some
# modules of a unit's folder (mh_crc_engine, mh_crc_matrix). One module per file gives the names,
# and a kept module's netlist name (\mh_rrec_drain$$mh_rrec) starts with its RTL name.
GLS_TOP_MODULES = $(shell sed -n 's/^module \\\?\([A-Za-z0-9_]*\).*/\1/p' $(GLS_NETLIST))
GLS_TOP_RTL = $(filter-out $(addprefix %/,$(addsuffix .sv,$(GLS_TOP_MODULES))), \
  $(shell sed -n 's/^-f //p' rtl/mh.f | xargs cat))
GLS_TOP_VFLAGS ?= $(GLS_VFLAGS)

gls-top: gls-top-build
	$(MAKE) --no-print-directory gls-top-run T=$(GLS_TOP_T)

gls-top-build: $(GLS_NETLIST)
	@mkdir -p $(GLS_TOP_DIR)
	$(PYTHON) syn/ram/check/macros.py $(GLS_TOP_DIR)/macros.sv
	$(PYTHON) dv/gls/wrap.py $(GLS_NETLIST) $(GLS_UNIT) $(or $(wildcard dv/gls/$(GLS_TOP_NAME).probes),-) \
	  $(GLS_TOP_DIR)/gate.v $(GLS_TOP_DIR)/wrapper.sv $(GLS_UNIT_RTL)
	$(VERILATOR) $(GLS_TOP_VFLAGS) $(GLS_TOP_RTL) $(GLS_TOP_DIR)/macros.sv $(GLS_TOP_DIR)/gate.v \
	  $(GLS_TOP_DIR)/wrapper.sv $(ASAP7_MODELS_VERILATOR) $(TOP_SOURCES) $(abspath $(TOP_DPI)) \
	  -CFLAGS -I$(abspath sw) --top-module tb_mh_bdm -Mdir $(GLS_TOP_DIR)/obj \
	  > $(GLS_TOP_DIR)/build.log 2>&1 || (tail -30 $(GLS_TOP_DIR)/build.log; exit 1)

gls-top-run:
	@test -n "$(TOP_LINE)" || (echo "test $(T) is not in dv/top/tests.txt"; exit 1)
	@test -z "$(TOP_VARIANT)" || (echo "test $(T) needs another build"; exit 1)
	@rm -rf $(GLS_TOP_DIR)/$(T) && mkdir -p $(GLS_TOP_DIR)/$(T)
	MH_TOP_BIN=$(GLS_TOP_DIR)/obj/Vtb_mh_bdm $(PYTHON) dv/model/mkcase.py $(TOP_CASE) $(GLS_TOP_DIR)/$(T)/case
	@if [ -d $(GLS_TOP_DIR)/$(T)/case/ref ]; then \
	  cd $(GLS_TOP_DIR)/$(T) && $(GLS_TOP_DIR)/obj/Vtb_mh_bdm $(TOP_RUN_ARGS) +case=$(GLS_TOP_DIR)/$(T)/case/ref \
	    +ref_dump=$(GLS_TOP_DIR)/$(T)/ref_dump.txt $(TOP_SIM_ARGS) > ref.log 2>&1; \
	  if [ $$? != 0 ] || ! grep -q "^TEST PASSED" ref.log; then \
	    tail -20 ref.log; echo "the run without the fault failed"; exit 1; fi; fi
	cd $(GLS_TOP_DIR)/$(T) && $(GLS_TOP_DIR)/obj/Vtb_mh_bdm $(TOP_RUN_ARGS) +case=$(GLS_TOP_DIR)/$(T)/case \
	  $(TOP_SIM_ARGS) $$(test -d case/ref && echo +ref=$(GLS_TOP_DIR)/$(T)/ref_dump.txt) \
	  > sim.log 2>&1; echo $$? > exit_code; tail -8 sim.log
	@test "$$(cat $(GLS_TOP_DIR)/$(T)/exit_code)" = 0 && grep -q "^TEST PASSED" $(GLS_TOP_DIR)/$(T)/sim.log && \
	  ! grep -q -e "TEST FAILED" -e "%Error" $(GLS_TOP_DIR)/$(T)/sim.log

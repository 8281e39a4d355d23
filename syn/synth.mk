MH_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)
UNIT ?= mh_bdm
WORK := $(MH_ROOT)/build/syn/$(UNIT)
RESULTS := $(WORK)/results/asap7/$(UNIT)/base
export TMPDIR := /tmp

ORFS := $(MAKE) --no-print-directory -C $(FLOW_HOME) DESIGN_CONFIG=$(MH_ROOT)/syn/config.mk \
  WORK_HOME=$(WORK) UNIT=$(UNIT) MH_ROOT=$(MH_ROOT)

.PHONY: synth synth-netlist synth-libs synth-timing synth-clean

synth: synth-netlist
	$(MAKE) -f $(MH_ROOT)/syn/synth.mk UNIT=$(UNIT) synth-timing

synth-netlist:
	@mkdir -p $(WORK)
	$(ORFS) synth

synth-libs:
	@mkdir -p $(WORK)
	$(ORFS) -s print-WC_LIB_FILES | sed -n 's/^WC_LIB_FILES: //p' > $(WORK)/wc_libs.txt

# slow corner timing of the netlist as it stands
synth-timing: synth-libs
	rm -f $(WORK)/summary.txt
	cd $(WORK) && UNIT=$(UNIT) LIBS_FILE=wc_libs.txt NETLIST=$(RESULTS)/1_2_yosys.v \
	  SDC=$(MH_ROOT)/syn/constraints.sdc sta -no_init -no_splash -exit $(MH_ROOT)/syn/sta.tcl \
	  > $(WORK)/sta.log 2>&1 || (tail -20 $(WORK)/sta.log; exit 1)
	python3 $(FLOW_HOME)/scripts/mem_dump.py $(RESULTS)/mem.json > $(WORK)/memories.txt
	awk '/ cells$$/ { print "cells", $$1; printf "area_um2 %.0f\n", $$2 } \
	  / DFF/ { flops += $$1 } / fake/ { macros += $$1; macro_area += $$2 } \
	  END { print "flops", flops + 0; print "macros", macros + 0; printf "macro_area_um2 %.0f\n", macro_area }' \
	  $(WORK)/reports/asap7/$(UNIT)/base/synth_stat.txt >> $(WORK)/summary.txt
	@cat $(WORK)/summary.txt

synth-clean:
	rm -rf $(WORK)

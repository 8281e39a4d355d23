MH_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)
UNIT ?= mh_bdm
REDUCED ?=
WORK := $(MH_ROOT)/build/syn/$(UNIT)$(if $(REDUCED),_reduced)
RESULTS := $(WORK)/results/asap7/$(UNIT)/base
export TMPDIR := /tmp

ORFS := $(MAKE) --no-print-directory -C $(FLOW_HOME) DESIGN_CONFIG=$(MH_ROOT)/syn/config.mk \
  WORK_HOME=$(WORK) UNIT=$(UNIT) MH_ROOT=$(MH_ROOT) MH_REDUCED=$(REDUCED)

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
	# With a kept module the report ends with the whole hierarchy, which is the section counted.
	awk '/^=== / { cells = 0; area = 0; flops = 0; macros = 0; macro_area = 0 } \
	  / cells$$/ { cells = $$1; area = $$2 } / DFF/ { flops += $$1 } / fake/ { macros += $$1; macro_area += $$2 } \
	  END { print "cells", cells; printf "area_um2 %.0f\n", area; print "flops", flops; print "macros", macros; \
	  printf "macro_area_um2 %.0f\n", macro_area }' \
	  $(WORK)/reports/asap7/$(UNIT)/base/synth_stat.txt >> $(WORK)/summary.txt
	@cat $(WORK)/summary.txt

synth-clean:
	rm -rf $(WORK)

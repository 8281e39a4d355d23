MH_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)

ifeq ($(FLOW_HOME),)
$(error FLOW_HOME must name the flow folder of the OpenROAD flow scripts)
endif

UNIT ?= mh_bdm
export TMPDIR := /tmp

# full size unless MH_REDUCED=1 asks for the reduction of the layout (see config.mk)
MH_REDUCED ?= 0
MH_REDUCE := $(shell $(MAKE) -s --no-print-directory -C $(FLOW_HOME) DESIGN_CONFIG=$(MH_ROOT)/syn/config.mk \
  UNIT=$(UNIT) MH_ROOT=$(MH_ROOT) MH_REDUCED=$(MH_REDUCED) print-MH_REDUCE | sed -n 's/^MH_REDUCE: //p')
# MH_SYNTH_ARGS adds slang arguments (a top parameter such as -G N_ENGINES=4) and MH_SYNTH_TAG
# names the run's own folder
MH_SYNTH_TAG ?=
WORK := $(MH_ROOT)/build/syn/$(UNIT)$(if $(MH_REDUCE),_reduced)$(if $(STAGE),_$(STAGE))$(MH_SYNTH_TAG)
RESULTS := $(WORK)/results/asap7/$(UNIT)/base

ORFS := $(MAKE) --no-print-directory -C $(FLOW_HOME) DESIGN_CONFIG=$(MH_ROOT)/syn/config.mk \
  WORK_HOME=$(WORK) UNIT=$(UNIT) MH_ROOT=$(MH_ROOT) MH_REDUCED=$(MH_REDUCED)

.PHONY: synth synth-netlist synth-libs synth-timing synth-clean

synth: synth-netlist
	$(MAKE) -f $(MH_ROOT)/syn/synth.mk UNIT=$(UNIT) MH_REDUCED=$(MH_REDUCED) synth-timing

# A work folder keeps the reductions it was built with, because the flow would not rebuild for others.
synth-netlist:
	@mkdir -p $(WORK)
	@test ! -f $(WORK)/reduction.txt || test "$$(cat $(WORK)/reduction.txt)" = "$(MH_REDUCE)" || \
	  (echo "$(WORK) holds a build with the reductions '$$(cat $(WORK)/reduction.txt)'"; exit 1)
	echo "$(MH_REDUCE)" > $(WORK)/reduction.txt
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
	echo "build $(if $(MH_REDUCE),reduced $(MH_REDUCE),full size)" >> $(WORK)/summary.txt
	test "$$(cat $(WORK)/reduction.txt)" = "$(MH_REDUCE)"
	@cat $(WORK)/summary.txt

synth-clean:
	rm -rf $(WORK)

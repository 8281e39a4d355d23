MH_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)

ifeq ($(FLOW_HOME),)
$(error FLOW_HOME must name the flow folder of the OpenROAD flow scripts)
endif

UNIT ?= mh_bus
NUM_CORES ?= 2
export TMPDIR := /tmp

# A unit with a reduction in config.mk is laid out reduced, in a work folder of its own.
MH_REDUCED ?= 1
MH_REDUCE := $(shell $(MAKE) -s --no-print-directory -C $(FLOW_HOME) DESIGN_CONFIG=$(MH_ROOT)/syn/config.mk \
  UNIT=$(UNIT) MH_ROOT=$(MH_ROOT) MH_REDUCED=$(MH_REDUCED) print-MH_REDUCE | sed -n 's/^MH_REDUCE: //p')
MH_PARAMS := $(shell $(MAKE) -s --no-print-directory -C $(FLOW_HOME) DESIGN_CONFIG=$(MH_ROOT)/syn/config.mk \
  UNIT=$(UNIT) MH_ROOT=$(MH_ROOT) STAGE=$(STAGE) print-MH_PARAMS_$(UNIT) | sed -n 's/^MH_PARAMS_$(UNIT): //p')
WORK := $(MH_ROOT)/build/pnr/$(UNIT)$(if $(MH_REDUCE),_reduced)$(if $(STAGE),_$(STAGE))

ORFS := $(MAKE) --no-print-directory -C $(FLOW_HOME) DESIGN_CONFIG=$(MH_ROOT)/syn/config.mk \
  WORK_HOME=$(WORK) UNIT=$(UNIT) MH_ROOT=$(MH_ROOT) NUM_CORES=$(NUM_CORES) MH_LAYOUT=1 STAGE=$(STAGE) \
  MH_REDUCED=$(MH_REDUCED)

.PHONY: pnr pnr-report pnr-clean

# synthesis to the routed design with the stock flow, then the summary of its reports
pnr:
	@mkdir -p $(WORK)
	@test ! -f $(WORK)/reduction.txt || test "$$(cat $(WORK)/reduction.txt)" = "$(MH_REDUCE)" || \
	  (echo "$(WORK) holds a build with the reductions '$$(cat $(WORK)/reduction.txt)'"; exit 1)
	echo "$(MH_REDUCE)" > $(WORK)/reduction.txt
	$(ORFS) finish
	$(MAKE) -f $(MH_ROOT)/syn/pnr.mk UNIT=$(UNIT) MH_REDUCED=$(MH_REDUCED) pnr-report

# per-corner timing of the final database, then the summary
pnr-report:
	rm -f $(WORK)/reports/asap7/$(UNIT)/base/6_corners.rpt
	$(ORFS) run RUN_SCRIPT=$(MH_ROOT)/syn/pnr_corners.tcl RUN_LOG_NAME_STEM=6_corners > /dev/null
	MH_PARAMS='$(MH_PARAMS)' python3 $(MH_ROOT)/syn/pnr_report.py $(WORK) $(UNIT) $(MH_REDUCE)

pnr-clean:
	rm -rf $(WORK)

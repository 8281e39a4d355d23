MH_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)
UNIT ?= mh_bus
NUM_CORES ?= 2
WORK := $(MH_ROOT)/build/pnr/$(UNIT)$(if $(STAGE),_$(STAGE))
export TMPDIR := /tmp

ORFS := $(MAKE) --no-print-directory -C $(FLOW_HOME) DESIGN_CONFIG=$(MH_ROOT)/syn/config.mk \
  WORK_HOME=$(WORK) UNIT=$(UNIT) MH_ROOT=$(MH_ROOT) NUM_CORES=$(NUM_CORES) MH_LAYOUT=1

.PHONY: pnr pnr-report pnr-clean

# synthesis to the routed design with the stock flow, then the summary of its reports
pnr:
	@mkdir -p $(WORK)
	$(ORFS) finish
	$(MAKE) -f $(MH_ROOT)/syn/pnr.mk UNIT=$(UNIT) pnr-report

# per-corner timing of the final database, then the summary
pnr-report:
	rm -f $(WORK)/reports/asap7/$(UNIT)/base/6_corners.rpt
	$(ORFS) run RUN_SCRIPT=$(MH_ROOT)/syn/pnr_corners.tcl RUN_LOG_NAME_STEM=6_corners > /dev/null
	python3 $(MH_ROOT)/syn/pnr_report.py $(WORK) $(UNIT)

pnr-clean:
	rm -rf $(WORK)

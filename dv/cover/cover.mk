COVER_BUILD := $(BUILD)/cover
# the coverage tables are set up in one long cold function, so cold code is compiled without
# optimization to keep the build short
COVER_VFLAGS := $(filter-out -CFLAGS -O1,$(VFLAGS)) -j 2 -MAKEFLAGS OPT_FAST=-O1 -MAKEFLAGS OPT_SLOW=-O0 \
  --coverage-line --coverage-user
COVER_JOBS ?= $(JOBS)

.PHONY: coverage coverage-report

# every check of make test on builds with line, branch and cover-point coverage, apart from the
# test build, then the figures against their targets
coverage:
	$(PYTHON) dv/run_tests.py -j $(COVER_JOBS) --coverage $(COVER_BUILD) \
	  --vflags "$(COVER_VFLAGS)" --verilator dv/cover/verilator.sh

coverage-report:
	$(PYTHON) dv/cover/coverage.py report --build $(COVER_BUILD) --uncovered

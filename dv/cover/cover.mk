COVER_BUILD := $(BUILD)/cover
# the coverage tables are set up in one long cold function, so cold code is compiled without
# optimization to keep the build short
COVER_VFLAGS := $(filter-out -CFLAGS -O1,$(VFLAGS)) -j 2 -MAKEFLAGS OPT_FAST=-O1 -MAKEFLAGS OPT_SLOW=-O0 \
  --coverage-line --coverage-user
COVER_JOBS ?= $(JOBS)

.PHONY: coverage coverage-report

# the tests of make test with line, branch and cover-point coverage, built apart from the test build
coverage:
	@status=0; \
	$(PYTHON) dv/cover/coverage.py run -j $(COVER_JOBS) --build $(COVER_BUILD) \
	  --vflags "$(COVER_VFLAGS)" --verilator dv/cover/verilator.sh || status=1; \
	$(PYTHON) dv/cover/coverage.py report --build $(COVER_BUILD) --uncovered || status=1; \
	exit $$status

coverage-report:
	$(PYTHON) dv/cover/coverage.py report --build $(COVER_BUILD) --uncovered

# make model: both Murphi models to completion, then three deliberately
# broken copies (test bugs, never part of the design) that must fail
BUILD ?= ../../build/murphi
RUMUR ?= rumur
CC ?= cc

.PHONY: all models broken
all: models broken

$(BUILD):
	mkdir -p $@

$(BUILD)/%: %.m | $(BUILD)
	$(RUMUR) $< -o $@.c
	$(CC) -O2 -mcx16 -o $@ $@.c -lpthread

models: $(BUILD)/harq_life $(BUILD)/harq_pipe
	timeout 300 $(BUILD)/harq_life > $(BUILD)/harq_life.log 2>&1; tail -3 $(BUILD)/harq_life.log
	grep -q "No error found" $(BUILD)/harq_life.log
	timeout 300 $(BUILD)/harq_pipe > $(BUILD)/harq_pipe.log 2>&1; tail -3 $(BUILD)/harq_pipe.log
	grep -q "No error found" $(BUILD)/harq_pipe.log

# disable keeps the entry valid; flush ignores the owner; no bypass
broken: | $(BUILD)
	python3 broken.py $(BUILD)
	for m in disable_keeps_valid flush_ignores_owner no_bypass; do \
	  $(RUMUR) $(BUILD)/$$m.m -o $(BUILD)/$$m.c && $(CC) -O2 -mcx16 -o $(BUILD)/$$m $(BUILD)/$$m.c -lpthread || exit 1; \
	  timeout 300 $(BUILD)/$$m > $(BUILD)/$$m.log 2>&1; \
	  if grep -q "error(s) found" $(BUILD)/$$m.log; then echo "$$m: counterexample found as expected"; \
	  else echo "$$m: no counterexample"; exit 1; fi; \
	done

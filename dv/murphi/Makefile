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

# a checker that finds an error, crashes or runs past five minutes fails the target
models: $(BUILD)/harq_life $(BUILD)/harq_pipe
	@for m in harq_life harq_pipe; do \
	  timeout 300 $(BUILD)/$$m > $(BUILD)/$$m.log 2>&1; rc=$$?; tail -3 $(BUILD)/$$m.log; \
	  if [ $$rc -ne 0 ] || ! grep -q "No error found" $(BUILD)/$$m.log; then \
	    echo "$$m: checker returned $$rc without a clean run"; exit 1; fi; \
	done

# disable keeps the entry valid; flush ignores the owner; no bypass
broken: | $(BUILD)
	python3 broken.py $(BUILD)
	for m in disable_keeps_valid flush_ignores_owner no_bypass; do \
	  $(RUMUR) $(BUILD)/$$m.m -o $(BUILD)/$$m.c && $(CC) -O2 -mcx16 -o $(BUILD)/$$m $(BUILD)/$$m.c -lpthread || exit 1; \
	  timeout 300 $(BUILD)/$$m > $(BUILD)/$$m.log 2>&1; rc=$$?; \
	  if [ $$rc -eq 1 ] && grep -q "error(s) found" $(BUILD)/$$m.log; then \
	    echo "$$m: counterexample found as expected"; \
	  else echo "$$m: no counterexample (checker returned $$rc)"; exit 1; fi; \
	done

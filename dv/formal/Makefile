SHELL := /bin/bash
export TMPDIR := /tmp
SBY ?= sby
VERILATOR ?= verilator
BUILD := ../../build/formal
# the eight-process package sits where mh_harq_table.sby names it, whatever BUILD is
SMALL_PKG := ../../build/formal/mh_pkg_small.sv
SLOTS4_PKG := ../../build/formal/mh_pkg_slots4.sv
LOCK_PKG := ../../build/formal/mh_pkg_lock.sv
ROOT := $(abspath ../..)
RTL := ../../rtl
VFLAGS := --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style \
  --x-assign unique --x-initial unique -O2 -CFLAGS -O1

.PHONY: all bus harq_table ctl_fetch ctl_cpl ctl_cpl_ring2 ctl_enc ctl_lock ctl_lock_broken ctl_bound \
  ctl_bound_broken ctl_sweep_broken ctl_release_broken ctl_killed ctl_killed_broken ctl_cpl_step \
  ctl_write_broken tdec_input tdec_input_broken rrec_order clean

all: bus harq_table ctl_fetch ctl_cpl ctl_cpl_ring2 ctl_cpl_step ctl_write_broken ctl_enc ctl_lock \
  ctl_lock_broken ctl_bound ctl_bound_broken ctl_sweep_broken ctl_release_broken ctl_killed \
  ctl_killed_broken tdec_input tdec_input_broken rrec_order

# sby exits non-zero on a failed, unknown or errored task, so make stops there
bus:
	$(SBY) -f --prefix $(BUILD)/mh_bus mh_bus.sby

harq_table: $(SMALL_PKG)
	$(SBY) -f --prefix $(BUILD)/mh_harq_table mh_harq_table.sby

ctl_fetch:
	$(SBY) -f --prefix $(BUILD)/mh_ctl_fetch mh_ctl_fetch.sby

ctl_cpl:
	$(SBY) -f --prefix $(BUILD)/mh_ctl_cpl mh_ctl_cpl.sby prove progress cover

# the writer step bound at two and 4,096 ring entries, its five-cycle form, and its covers
ctl_cpl_step:
	$(SBY) -f --prefix $(BUILD)/mh_ctl_cpl_step mh_ctl_cpl_step.sby prove large tight cover

# a two-entry completion ring, the smallest the specification allows
ctl_cpl_ring2:
	$(SBY) -f --prefix $(BUILD)/mh_ctl_cpl mh_ctl_cpl.sby ring2

ctl_enc: $(SLOTS4_PKG)
	$(SBY) -f --prefix $(BUILD)/mh_ctl_enc mh_ctl_enc.sby

ctl_lock: $(LOCK_PKG)
	$(SBY) -f --prefix $(BUILD)/mh_ctl_lock mh_ctl_lock.sby prove

ctl_bound: $(LOCK_PKG)
	$(SBY) -f --prefix $(BUILD)/mh_ctl_bound mh_ctl_bound.sby sweep sweep_cover pick finish release

ctl_killed: $(LOCK_PKG)
	$(SBY) -f --prefix $(BUILD)/mh_ctl_bound mh_ctl_bound.sby killed

# the decoder input's word collection, in every state
tdec_input:
	$(SBY) -f --prefix $(BUILD)/mh_tdec_input mh_tdec_input.sby prove cover

# the drain order of mh_rrec, in every state reachable from reset, and its job queue with four
# job slots
rrec_order: $(SLOTS4_PKG)
	$(SBY) -f --prefix $(BUILD)/mh_rrec_order mh_rrec_order.sby

# deliberate test bugs on copies in the build folder: each proof must fail on its copy with a
# counterexample (sby status FAIL, return code 2) on the named property; a pass, an error, an
# undecided run or a failure of any other assertion stops make
BROKEN := $(abspath $(BUILD))/broken
BROKEN_TARGETS := ctl_lock_broken ctl_bound_broken ctl_sweep_broken ctl_release_broken \
  ctl_killed_broken ctl_write_broken tdec_input_broken

# a killed job leaves the finish stage without waiting for its release
ctl_lock_broken: BUG_FILE := ctl/mh_ctl_finish.sv
ctl_lock_broken: BUG_EDIT := s/B_REL:   if (rec_r.encode || i_rel_ready)/B_REL:   if (rec_r.encode || killed_r || i_rel_ready)/
ctl_lock_broken: BUG_PROOF := mh_ctl_lock.sby bmc
ctl_lock_broken: BUG_FAILS := mh_ctl_lock_formal.sv p_free_released

# the last dispatched slot stays locked, so its pending kill waits for the next dispatch
ctl_bound_broken: BUG_FILE := ctl/mh_ctl.sv
ctl_bound_broken: BUG_EDIT := s/if (dsp_state_r inside {D_READ, D_DATA, D_SEND}) lock\[dsp_slot_r\]/if (dsp_state_r != D_EVENT) lock[dsp_slot_r]/
ctl_bound_broken: BUG_PROOF := mh_ctl_bound.sby bmc
ctl_bound_broken: BUG_FAILS := mh_ctl_bound_formal.sv p_pick_bound

# the sweep checks deadlines only, so a waiting job whose subframe has left the re store is never
# killed
ctl_sweep_broken: BUG_FILE := ctl/mh_ctl.sv
ctl_sweep_broken: BUG_EDIT := s/sweep_hit = sweep_fresh_r \&\& occ_r\[sweep_slot_r\] \&\& (late || stale);/sweep_hit = sweep_fresh_r \&\& occ_r[sweep_slot_r] \&\& late;/
ctl_sweep_broken: BUG_PROOF := mh_ctl_bound.sby sweep_bmc
ctl_sweep_broken: BUG_FAILS := mh_ctl_bound_formal.sv p_overwrite_bound

# a killed job is never handed to the completion builder, so it waits in the unit-release stage
ctl_release_broken: BUG_FILE := ctl/mh_ctl.sv
ctl_release_broken: BUG_EDIT := s/assign fin = occ_r & (res_r | killed_r)/assign fin = occ_r \& res_r/
ctl_release_broken: BUG_PROOF := mh_ctl_bound.sby release_bmc
ctl_release_broken: BUG_FAILS := mh_ctl_bound_formal.sv p_release_bound

# a killed job finishes while a unit still holds it, so a new job can clear the kill under mh_crc
ctl_killed_broken: BUG_FILE := ctl/mh_ctl.sv
ctl_killed_broken: BUG_EDIT := s/& ~cmpl_r & ~i_busy & ~busy_r & ~lock;/\& ~cmpl_r \& ~lock;/
ctl_killed_broken: BUG_PROOF := mh_ctl_bound.sby killed_bmc
ctl_killed_broken: BUG_FAILS := mh_ctl_bound_formal.sv p_killed_held

# the writer never issues a completion again after an error response
ctl_write_broken: BUG_FILE := ctl/mh_ctl_cpl.sv
ctl_write_broken: BUG_EDIT := s/if ((state_r\[e\] == E_WAIT) && has_room\[e\])/if ((state_r[e] == E_WAIT) \&\& has_room[e] \&\& !retried_r[e])/
ctl_write_broken: BUG_PROOF := mh_ctl_cpl_step.sby bmc
ctl_write_broken: BUG_FAILS := mh_ctl_cpl_step_formal.sv p_write_step

# the copied .sby names the broken file and every other file by its absolute path; the failed
# property is found by the line of its assertion in the wrapper, which must be exactly one
$(BROKEN_TARGETS): %: $(LOCK_PKG)
	@mkdir -p $(BROKEN)/$*
	sed '$(BUG_EDIT)' $(RTL)/$(BUG_FILE) > $(BROKEN)/$*/$(notdir $(BUG_FILE))
	! cmp -s $(RTL)/$(BUG_FILE) $(BROKEN)/$*/$(notdir $(BUG_FILE))
	sed -e 's#^\.\./\.\./rtl/$(BUG_FILE)$$#$(BROKEN)/$*/$(notdir $(BUG_FILE))#' -e 's#\.\./\.\./#$(ROOT)/#g' \
	  -e 's#^\([a-z0-9_]*\.svh\?\)$$#$(CURDIR)/\1#' $(word 1,$(BUG_PROOF)) > $(BROKEN)/$*/$(word 1,$(BUG_PROOF))
	grep -qxF '$(BROKEN)/$*/$(notdir $(BUG_FILE))' $(BROKEN)/$*/$(word 1,$(BUG_PROOF))
	$(SBY) -f --prefix $(BROKEN)/$*/run $(BROKEN)/$*/$(BUG_PROOF); \
	  rc=$$?; if [ $$rc -ne 2 ]; then echo "$@: expected a counterexample, sby returned $$rc"; exit 1; fi
	line=$$(grep -n 'assert ($(word 2,$(BUG_FAILS)));' $(word 1,$(BUG_FAILS)) | cut -d: -f1); \
	  [ "$$(echo $$line | wc -w)" -eq 1 ] || { echo "$@: no single assertion of $(word 2,$(BUG_FAILS))"; exit 1; }; \
	  grep -q "failed assertion .*$(word 1,$(BUG_FAILS)):$$line\." $(BROKEN)/$*/run_$(word 2,$(BUG_PROOF))/logfile.txt \
	  || { echo "$@: the counterexample is not on $(word 2,$(BUG_FAILS))"; exit 1; }

# a beat away from a bank end adds three steps, so a partial word is kept
tdec_input_broken: BUG_FILE := tdec/mh_tdec_input.sv
tdec_input_broken: BUG_EDIT := s/assign n_cur     = bank_end ? 3.(remaining) : 3.(STEPS_PER_BEAT);/assign n_cur = bank_end ? 3'"'"'(remaining) : 3'"'"'(STEPS_PER_BEAT - 1);/
tdec_input_broken: BUG_PROOF := mh_tdec_input.sby prove
tdec_input_broken: BUG_FAILS := mh_tdec_input_formal.sv p_word_filled

# two job slots and four processes for the lock and bound proofs
$(LOCK_PKG): $(RTL)/common/mh_pkg.sv
	@mkdir -p $(dir $(LOCK_PKG))
	sed -e 's/N_JOB_SLOTS = 64;/N_JOB_SLOTS = 2;/' -e 's/SLOT_W = 6;/SLOT_W = 1;/' \
	  -e 's/N_PROCESSES = 2048;/N_PROCESSES = 4;/' -e 's/PROC_W = 11;/PROC_W = 2;/' $< > $@
	@grep -q 'N_JOB_SLOTS = 2;' $@ && grep -q 'SLOT_W = 1;' $@ && grep -q 'N_PROCESSES = 4;' $@ \
	  && grep -q 'PROC_W = 2;' $@

# table of eight processes for the runs from reset
$(SMALL_PKG): $(RTL)/common/mh_pkg.sv
	@mkdir -p $(dir $(SMALL_PKG))
	sed -e 's/N_PROCESSES = 2048;/N_PROCESSES = 8;/' -e 's/PROC_W = 11;/PROC_W = 3;/' $< > $@
	@grep -q 'N_PROCESSES = 8;' $@ && grep -q 'PROC_W = 3;' $@

# four job slots for the encoder hand-over
$(SLOTS4_PKG): $(RTL)/common/mh_pkg.sv
	@mkdir -p $(dir $(SLOTS4_PKG))
	sed -e 's/N_JOB_SLOTS = 64;/N_JOB_SLOTS = 4;/' -e 's/SLOT_W = 6;/SLOT_W = 2;/' $< > $@
	@grep -q 'N_JOB_SLOTS = 4;' $@ && grep -q 'SLOT_W = 2;' $@

# sources of the concurrent form of each wrapper
bus_SOURCES := $(RTL)/common/mh_pkg.sv $(RTL)/common/mh_fifo.sv $(RTL)/bus/mh_bus_arb.sv \
  $(RTL)/bus/mh_bus.sv mh_bus_formal.sv
harq_table_SOURCES := $(RTL)/common/mh_pkg.sv $(RTL)/common/mh_fifo.sv $(RTL)/common/mh_ram_check.sv \
  $(RTL)/common/mh_ram_sp.sv $(RTL)/harq/mh_harq_table.sv mh_harq_table_formal.sv
ctl_fetch_SOURCES := $(RTL)/common/mh_pkg.sv $(RTL)/ctl/mh_ctl_pkg.sv mh_formal_ring_pkg.sv \
  $(RTL)/common/mh_fifo.sv $(RTL)/ctl/mh_ctl_fetch.sv mh_ctl_fetch_formal.sv
ctl_cpl_SOURCES := $(RTL)/common/mh_pkg.sv $(RTL)/ctl/mh_ctl_pkg.sv mh_formal_ring_pkg.sv \
  $(RTL)/common/mh_fifo.sv $(RTL)/ctl/mh_ctl_cpl.sv mh_ctl_cpl_formal.sv
ctl_cpl_FLAGS := +define+PROGRESS
ctl_enc_SOURCES := $(RTL)/common/mh_pkg.sv $(RTL)/ctl/mh_ctl_pkg.sv $(RTL)/ctl/mh_ctl_enc.sv \
  mh_ctl_enc_formal.sv
ctl_cpl_step_SOURCES := $(RTL)/common/mh_pkg.sv $(RTL)/ctl/mh_ctl_pkg.sv $(RTL)/common/mh_fifo.sv \
  $(RTL)/ctl/mh_ctl_cpl.sv mh_ctl_cpl_step_formal.sv

# concurrent forms of the properties under random stimulus
SIM_TARGETS := sim_bus sim_harq_table sim_ctl_cpl_step
.PHONY: sim $(SIM_TARGETS)

sim: $(SIM_TARGETS)

$(SIM_TARGETS): sim_%:
	@mkdir -p $(BUILD)/$@
	$(VERILATOR) $(VFLAGS) $($*_SOURCES) tb_mh_$*_formal.sv --top-module tb_mh_$*_formal \
	  -Mdir $(BUILD)/$@/obj > $(BUILD)/$@/build.log 2>&1 || (tail -30 $(BUILD)/$@/build.log; exit 1)
	cd $(BUILD)/$@ && ./obj/Vtb_mh_$*_formal +verilator+rand+reset+2 +verilator+seed+1 | tee sim.log
	@grep -q "TEST PASSED" $(BUILD)/$@/sim.log && ! grep -q -e "TEST FAILED" -e "%Error" $(BUILD)/$@/sim.log

# the concurrent forms of every wrapper must at least build
LINT_TARGETS := lint_bus lint_harq_table lint_ctl_fetch lint_ctl_cpl lint_ctl_enc lint_ctl_cpl_step
.PHONY: lint $(LINT_TARGETS)

lint: $(LINT_TARGETS)

$(LINT_TARGETS): lint_%:
	$(VERILATOR) --lint-only -Wall $(RTL)/lint.vlt $($*_SOURCES) $($*_FLAGS) --top-module mh_$*_formal

clean:
	rm -rf $(BUILD)

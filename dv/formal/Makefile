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
  ctl_bound_broken ctl_release_broken ctl_killed ctl_killed_broken ctl_cpl_step ctl_write_broken \
  tdec_input tdec_input_broken rrec_order sim \
  sim_bus sim_harq_table sim_ctl_cpl_step lint clean

all: bus harq_table ctl_fetch ctl_cpl ctl_cpl_ring2 ctl_cpl_step ctl_write_broken ctl_enc ctl_lock \
  ctl_lock_broken ctl_bound ctl_bound_broken ctl_release_broken ctl_killed ctl_killed_broken \
  tdec_input tdec_input_broken rrec_order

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
	$(SBY) -f --prefix $(BUILD)/mh_ctl_bound mh_ctl_bound.sby sweep pick finish release

ctl_killed: $(LOCK_PKG)
	$(SBY) -f --prefix $(BUILD)/mh_ctl_killed mh_ctl_killed.sby prove

# the decoder input's word collection, in every state
tdec_input:
	$(SBY) -f --prefix $(BUILD)/mh_tdec_input mh_tdec_input.sby prove cover

# the drain order of mh_rrec, in every state reachable from reset
rrec_order:
	$(SBY) -f --prefix $(BUILD)/mh_rrec_order mh_rrec_order.sby

# deliberate test bugs on copies in the build folder: each proof must fail on its copy with a
# counterexample (sby status FAIL, return code 2); a pass, an error or an undecided run stops make
BROKEN := $(abspath $(BUILD))/broken

# a killed job leaves the finish stage without waiting for its release
ctl_lock_broken: $(LOCK_PKG)
	@mkdir -p $(BROKEN)
	sed 's/B_REL:   if (rec_r.encode || i_rel_ready)/B_REL:   if (rec_r.encode || killed_r || i_rel_ready)/' \
	  $(RTL)/ctl/mh_ctl_finish.sv > $(BROKEN)/mh_ctl_finish.sv
	! cmp -s $(RTL)/ctl/mh_ctl_finish.sv $(BROKEN)/mh_ctl_finish.sv
	sed -e 's#\.\./\.\./rtl/ctl/mh_ctl_finish.sv#$(BROKEN)/mh_ctl_finish.sv#' -e 's#\.\./\.\./#$(ROOT)/#g' \
	  -e 's#^mh_ram_sp.sv#$(CURDIR)/mh_ram_sp.sv#' -e 's#^mh_ctl_lock_formal.sv#$(CURDIR)/mh_ctl_lock_formal.sv#' -e 's#^mh_ctl_dut.svh#$(CURDIR)/mh_ctl_dut.svh#' \
	  mh_ctl_lock.sby > $(BROKEN)/mh_ctl_lock_broken.sby
	grep -q 'broken/mh_ctl_finish.sv' $(BROKEN)/mh_ctl_lock_broken.sby
	$(SBY) -f --prefix $(BROKEN)/mh_ctl_lock $(BROKEN)/mh_ctl_lock_broken.sby bmc; \
	  rc=$$?; if [ $$rc -ne 2 ]; then echo "ctl_lock_broken: expected a counterexample, sby returned $$rc"; exit 1; fi

# the last dispatched slot stays locked, so its pending kill waits for the next dispatch
ctl_bound_broken: $(LOCK_PKG)
	@mkdir -p $(BROKEN)
	sed 's/if (dsp_state_r inside {D_READ, D_DATA, D_SEND}) lock\[dsp_slot_r\]/if (dsp_state_r != D_EVENT) lock[dsp_slot_r]/' \
	  $(RTL)/ctl/mh_ctl.sv > $(BROKEN)/mh_ctl.sv
	! cmp -s $(RTL)/ctl/mh_ctl.sv $(BROKEN)/mh_ctl.sv
	sed -e 's#\.\./\.\./rtl/ctl/mh_ctl.sv#$(BROKEN)/mh_ctl.sv#' -e 's#\.\./\.\./#$(ROOT)/#g' \
	  -e 's#^mh_ctl_bound_formal.sv#$(CURDIR)/mh_ctl_bound_formal.sv#' -e 's#^mh_ctl_dut.svh#$(CURDIR)/mh_ctl_dut.svh#' \
	  mh_ctl_bound.sby > $(BROKEN)/mh_ctl_bound_broken.sby
	grep -q 'broken/mh_ctl.sv' $(BROKEN)/mh_ctl_bound_broken.sby
	$(SBY) -f --prefix $(BROKEN)/mh_ctl_bound $(BROKEN)/mh_ctl_bound_broken.sby bmc; \
	  rc=$$?; if [ $$rc -ne 2 ]; then echo "ctl_bound_broken: expected a counterexample, sby returned $$rc"; exit 1; fi

# a killed job is never handed to the completion builder, so it waits in the unit-release stage
ctl_release_broken: $(LOCK_PKG)
	@mkdir -p $(BROKEN)/release
	sed 's/assign fin = occ_r & (res_r | killed_r)/assign fin = occ_r \& res_r/' \
	  $(RTL)/ctl/mh_ctl.sv > $(BROKEN)/release/mh_ctl.sv
	! cmp -s $(RTL)/ctl/mh_ctl.sv $(BROKEN)/release/mh_ctl.sv
	sed -e 's#^\.\./\.\./rtl/ctl/mh_ctl\.sv$$#$(BROKEN)/release/mh_ctl.sv#' -e 's#\.\./\.\./#$(ROOT)/#g' \
	  -e 's#^mh_ctl_bound_formal.sv#$(CURDIR)/mh_ctl_bound_formal.sv#' -e 's#^mh_ctl_dut.svh#$(CURDIR)/mh_ctl_dut.svh#' \
	  mh_ctl_bound.sby > $(BROKEN)/release/mh_ctl_bound_broken.sby
	grep -q 'broken/release/mh_ctl.sv' $(BROKEN)/release/mh_ctl_bound_broken.sby
	$(SBY) -f --prefix $(BROKEN)/release/mh_ctl_bound $(BROKEN)/release/mh_ctl_bound_broken.sby release_bmc; \
	  rc=$$?; if [ $$rc -ne 2 ]; then echo "ctl_release_broken: expected a counterexample, sby returned $$rc"; exit 1; fi
	grep -q "failed assertion .*mh_ctl_bound_formal.sv:$$(grep -n 'assert (p_release_bound)' mh_ctl_bound_formal.sv | cut -d: -f1)\." \
	  $(BROKEN)/release/mh_ctl_bound_release_bmc/logfile.txt

# a killed job finishes while a unit still holds it, so a new job can clear the kill under mh_crc
ctl_killed_broken: $(LOCK_PKG)
	@mkdir -p $(BROKEN)/killed
	sed 's/& ~cmpl_r & ~i_busy & ~busy_r & ~lock;/\& ~cmpl_r \& ~lock;/' \
	  $(RTL)/ctl/mh_ctl.sv > $(BROKEN)/killed/mh_ctl.sv
	! cmp -s $(RTL)/ctl/mh_ctl.sv $(BROKEN)/killed/mh_ctl.sv
	sed -e 's#^\.\./\.\./rtl/ctl/mh_ctl\.sv$$#$(BROKEN)/killed/mh_ctl.sv#' -e 's#\.\./\.\./#$(ROOT)/#g' \
	  -e 's#^mh_ctl_\(.*\)_formal.sv#$(CURDIR)/mh_ctl_\1_formal.sv#' -e 's#^mh_ctl_dut.svh#$(CURDIR)/mh_ctl_dut.svh#' \
	  mh_ctl_killed.sby > $(BROKEN)/killed/mh_ctl_killed_broken.sby
	grep -q 'broken/killed/mh_ctl.sv' $(BROKEN)/killed/mh_ctl_killed_broken.sby
	$(SBY) -f --prefix $(BROKEN)/killed/mh_ctl_killed $(BROKEN)/killed/mh_ctl_killed_broken.sby bmc; \
	  rc=$$?; if [ $$rc -ne 2 ]; then echo "ctl_killed_broken: expected a counterexample, sby returned $$rc"; exit 1; fi
	grep -q "failed assertion .*mh_ctl_killed_formal.sv:$$(grep -n 'assert (p_killed_held)' mh_ctl_killed_formal.sv | cut -d: -f1)\." \
	  $(BROKEN)/killed/mh_ctl_killed_bmc/logfile.txt

# the writer never issues a completion again after an error response
ctl_write_broken:
	@mkdir -p $(BROKEN)/write
	sed 's/if ((state_r\[e\] == E_WAIT) && has_room\[e\])/if ((state_r[e] == E_WAIT) \&\& has_room[e] \&\& !retried_r[e])/' \
	  $(RTL)/ctl/mh_ctl_cpl.sv > $(BROKEN)/write/mh_ctl_cpl.sv
	! cmp -s $(RTL)/ctl/mh_ctl_cpl.sv $(BROKEN)/write/mh_ctl_cpl.sv
	sed -e 's#^\.\./\.\./rtl/ctl/mh_ctl_cpl\.sv$$#$(BROKEN)/write/mh_ctl_cpl.sv#' -e 's#\.\./\.\./#$(ROOT)/#g' \
	  -e 's#^mh_ctl_cpl_step_formal.sv#$(CURDIR)/mh_ctl_cpl_step_formal.sv#' \
	  mh_ctl_cpl_step.sby > $(BROKEN)/write/mh_ctl_cpl_step_broken.sby
	grep -q 'broken/write/mh_ctl_cpl.sv' $(BROKEN)/write/mh_ctl_cpl_step_broken.sby
	$(SBY) -f --prefix $(BROKEN)/write/mh_ctl_cpl_step $(BROKEN)/write/mh_ctl_cpl_step_broken.sby bmc; \
	  rc=$$?; if [ $$rc -ne 2 ]; then echo "ctl_write_broken: expected a counterexample, sby returned $$rc"; exit 1; fi
	grep -q "failed assertion .*mh_ctl_cpl_step_formal.sv:$$(grep -n 'assert (p_write_step)' mh_ctl_cpl_step_formal.sv | cut -d: -f1)\." \
	  $(BROKEN)/write/mh_ctl_cpl_step_bmc/logfile.txt

# a beat away from a bank end adds three steps, so a partial word is kept
tdec_input_broken:
	@mkdir -p $(BROKEN)/tdec_input
	sed 's/assign n_cur     = bank_end ? 3.(remaining) : 3.(STEPS_PER_BEAT);/assign n_cur = bank_end ? 3'"'"'(remaining) : 3'"'"'(STEPS_PER_BEAT - 1);/' \
	  $(RTL)/tdec/mh_tdec_input.sv > $(BROKEN)/tdec_input/mh_tdec_input.sv
	! cmp -s $(RTL)/tdec/mh_tdec_input.sv $(BROKEN)/tdec_input/mh_tdec_input.sv
	sed -e 's#^\.\./\.\./rtl/tdec/mh_tdec_input\.sv$$#$(BROKEN)/tdec_input/mh_tdec_input.sv#' -e 's#\.\./\.\./#$(ROOT)/#g' \
	  -e 's#^mh_ram_sp.sv#$(CURDIR)/mh_ram_sp.sv#' -e 's#^mh_tdec_input_formal.sv#$(CURDIR)/mh_tdec_input_formal.sv#' \
	  mh_tdec_input.sby > $(BROKEN)/tdec_input/mh_tdec_input_broken.sby
	grep -q 'broken/tdec_input/mh_tdec_input.sv' $(BROKEN)/tdec_input/mh_tdec_input_broken.sby
	$(SBY) -f --prefix $(BROKEN)/tdec_input/mh_tdec_input $(BROKEN)/tdec_input/mh_tdec_input_broken.sby prove; \
	  rc=$$?; if [ $$rc -ne 2 ]; then echo "tdec_input_broken: expected a counterexample, sby returned $$rc"; exit 1; fi
	grep -q "failed assertion .*mh_tdec_input_formal.sv:$$(grep -n 'assert (p_word_filled)' mh_tdec_input_formal.sv | cut -d: -f1)\." \
	  $(BROKEN)/tdec_input/mh_tdec_input_prove/logfile.txt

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

# concurrent forms of the properties under random stimulus
sim: sim_bus sim_harq_table sim_ctl_cpl_step

sim_bus:
	@mkdir -p $(BUILD)/sim_bus
	$(VERILATOR) $(VFLAGS) $(RTL)/common/mh_pkg.sv $(RTL)/common/mh_fifo.sv \
	  $(RTL)/bus/mh_bus_arb.sv $(RTL)/bus/mh_bus.sv mh_bus_formal.sv tb_mh_bus_formal.sv \
	  --top-module tb_mh_bus_formal -Mdir $(BUILD)/sim_bus/obj > $(BUILD)/sim_bus/build.log 2>&1 \
	  || (tail -30 $(BUILD)/sim_bus/build.log; exit 1)
	cd $(BUILD)/sim_bus && ./obj/Vtb_mh_bus_formal +verilator+rand+reset+2 +verilator+seed+1 | tee sim.log
	@grep -q "TEST PASSED" $(BUILD)/sim_bus/sim.log && ! grep -q -e "TEST FAILED" -e "%Error" $(BUILD)/sim_bus/sim.log

sim_harq_table:
	@mkdir -p $(BUILD)/sim_harq_table
	$(VERILATOR) $(VFLAGS) $(RTL)/common/mh_pkg.sv $(RTL)/common/mh_fifo.sv \
	  $(RTL)/common/mh_ram_check.sv $(RTL)/common/mh_ram_sp.sv $(RTL)/harq/mh_harq_table.sv mh_harq_table_formal.sv \
	  tb_mh_harq_table_formal.sv --top-module tb_mh_harq_table_formal \
	  -Mdir $(BUILD)/sim_harq_table/obj > $(BUILD)/sim_harq_table/build.log 2>&1 \
	  || (tail -30 $(BUILD)/sim_harq_table/build.log; exit 1)
	cd $(BUILD)/sim_harq_table && ./obj/Vtb_mh_harq_table_formal +verilator+rand+reset+2 +verilator+seed+1 | tee sim.log
	@grep -q "TEST PASSED" $(BUILD)/sim_harq_table/sim.log && ! grep -q -e "TEST FAILED" -e "%Error" $(BUILD)/sim_harq_table/sim.log

sim_ctl_cpl_step:
	@mkdir -p $(BUILD)/sim_ctl_cpl_step
	$(VERILATOR) $(VFLAGS) $(RTL)/common/mh_pkg.sv $(RTL)/ctl/mh_ctl_pkg.sv $(RTL)/common/mh_fifo.sv \
	  $(RTL)/ctl/mh_ctl_cpl.sv mh_ctl_cpl_step_formal.sv tb_mh_ctl_cpl_step_formal.sv \
	  --top-module tb_mh_ctl_cpl_step_formal -Mdir $(BUILD)/sim_ctl_cpl_step/obj \
	  > $(BUILD)/sim_ctl_cpl_step/build.log 2>&1 || (tail -30 $(BUILD)/sim_ctl_cpl_step/build.log; exit 1)
	cd $(BUILD)/sim_ctl_cpl_step && ./obj/Vtb_mh_ctl_cpl_step_formal +verilator+rand+reset+2 +verilator+seed+1 | tee sim.log
	@grep -q "TEST PASSED" $(BUILD)/sim_ctl_cpl_step/sim.log && ! grep -q -e "TEST FAILED" -e "%Error" $(BUILD)/sim_ctl_cpl_step/sim.log

# the concurrent forms of every wrapper must at least build
lint:
	$(VERILATOR) --lint-only -Wall $(RTL)/lint.vlt $(RTL)/common/mh_pkg.sv $(RTL)/common/mh_fifo.sv \
	  $(RTL)/bus/mh_bus_arb.sv $(RTL)/bus/mh_bus.sv mh_bus_formal.sv --top-module mh_bus_formal
	$(VERILATOR) --lint-only -Wall $(RTL)/lint.vlt $(RTL)/common/mh_pkg.sv $(RTL)/common/mh_fifo.sv \
	  $(RTL)/common/mh_ram_check.sv $(RTL)/common/mh_ram_sp.sv $(RTL)/harq/mh_harq_table.sv mh_harq_table_formal.sv \
	  --top-module mh_harq_table_formal
	$(VERILATOR) --lint-only -Wall $(RTL)/lint.vlt $(RTL)/common/mh_pkg.sv $(RTL)/ctl/mh_ctl_pkg.sv \
	  $(RTL)/common/mh_fifo.sv $(RTL)/ctl/mh_ctl_fetch.sv mh_ctl_fetch_formal.sv \
	  --top-module mh_ctl_fetch_formal
	$(VERILATOR) --lint-only -Wall $(RTL)/lint.vlt $(RTL)/common/mh_pkg.sv $(RTL)/ctl/mh_ctl_pkg.sv \
	  $(RTL)/common/mh_fifo.sv $(RTL)/ctl/mh_ctl_cpl.sv mh_ctl_cpl_formal.sv +define+PROGRESS \
	  --top-module mh_ctl_cpl_formal
	$(VERILATOR) --lint-only -Wall $(RTL)/lint.vlt $(RTL)/common/mh_pkg.sv $(RTL)/ctl/mh_ctl_pkg.sv \
	  $(RTL)/ctl/mh_ctl_enc.sv mh_ctl_enc_formal.sv --top-module mh_ctl_enc_formal
	$(VERILATOR) --lint-only -Wall $(RTL)/lint.vlt $(RTL)/common/mh_pkg.sv $(RTL)/ctl/mh_ctl_pkg.sv \
	  $(RTL)/common/mh_fifo.sv $(RTL)/ctl/mh_ctl_cpl.sv mh_ctl_cpl_step_formal.sv \
	  --top-module mh_ctl_cpl_step_formal
	$(VERILATOR) --lint-only -Wall $(RTL)/lint.vlt $(RTL)/common/mh_pkg.sv $(RTL)/tdec/mh_tdec_pkg.sv \
	  $(RTL)/common/mh_ram_check.sv $(RTL)/common/mh_ram_sp.sv $(RTL)/tdec/mh_tdec_input.sv \
	  mh_tdec_input_formal.sv --top-module mh_tdec_input_formal
	$(VERILATOR) --lint-only -Wall $(RTL)/lint.vlt $(RTL)/common/mh_pkg.sv $(RTL)/rrec/mh_rrec_pkg.sv \
	  $(RTL)/common/mh_ram_check.sv $(RTL)/common/mh_ram_sp.sv $(RTL)/rrec/mh_seg.sv \
	  $(RTL)/rrec/mh_rrec_slot_ram.sv $(RTL)/rrec/mh_rrec_acc.sv $(RTL)/rrec/mh_rrec_drain.sv \
	  $(RTL)/rrec/mh_rrec.sv mh_rrec_order_formal.sv --top-module mh_rrec_order_formal

clean:
	rm -rf $(BUILD)

[tasks]
sweep
pick
finish
release
bmc
release_bmc
killed
killed_bmc
sweep_bmc
sweep_cover

[options]
sweep: mode prove
sweep: depth 7
pick: mode prove
pick: depth 12
finish: mode prove
finish: depth 6
release: mode prove
bmc: mode bmc
bmc: depth 40
release_bmc: mode bmc
release_bmc: depth 40
killed: mode prove
killed: depth 6
killed_bmc: mode bmc
killed_bmc: depth 30
sweep_bmc: mode bmc
sweep_bmc: depth 40
sweep_cover: mode cover
sweep_cover: depth 30

[engines]
sweep: smtbmc yices
pick: smtbmc yices
finish: smtbmc yices
release: abc pdr
bmc: abc bmc3
release_bmc: abc bmc3
killed: smtbmc yices
killed_bmc: smtbmc yices
sweep_bmc: abc bmc3
sweep_cover: smtbmc yices

[script]
sweep: read_slang -D FORMAL -D SYNTHESIS -D STAGE_SWEEP mh_pkg.sv mh_ctl_pkg.sv mh_fifo.sv mh_ram_1r1w.sv mh_ctl_fetch.sv mh_ctl_admit.sv mh_ctl_ready.sv mh_ctl_finish.sv mh_ctl_cpl.sv mh_ctl_enc.sv mh_ctl.sv mh_ctl_bound_formal.sv --top mh_ctl_bound_formal
sweep_cover: read_slang -D FORMAL -D SYNTHESIS -D STAGE_SWEEP_COVER mh_pkg.sv mh_ctl_pkg.sv mh_fifo.sv mh_ram_1r1w.sv mh_ctl_fetch.sv mh_ctl_admit.sv mh_ctl_ready.sv mh_ctl_finish.sv mh_ctl_cpl.sv mh_ctl_enc.sv mh_ctl.sv mh_ctl_bound_formal.sv --top mh_ctl_bound_formal
sweep_bmc: read_slang -D FORMAL -D SYNTHESIS -D STAGE_SWEEP mh_pkg.sv mh_ctl_pkg.sv mh_fifo.sv mh_ram_1r1w.sv mh_ctl_fetch.sv mh_ctl_admit.sv mh_ctl_ready.sv mh_ctl_finish.sv mh_ctl_cpl.sv mh_ctl_enc.sv mh_ctl.sv mh_ctl_bound_formal.sv --top mh_ctl_bound_formal
pick: read_slang -D FORMAL -D SYNTHESIS -D STAGE_PICK mh_pkg.sv mh_ctl_pkg.sv mh_fifo.sv mh_ram_1r1w.sv mh_ctl_fetch.sv mh_ctl_admit.sv mh_ctl_ready.sv mh_ctl_finish.sv mh_ctl_cpl.sv mh_ctl_enc.sv mh_ctl.sv mh_ctl_bound_formal.sv --top mh_ctl_bound_formal
finish: read_slang -D FORMAL -D SYNTHESIS -D STAGE_FINISH mh_pkg.sv mh_ctl_pkg.sv mh_fifo.sv mh_ram_1r1w.sv mh_ctl_fetch.sv mh_ctl_admit.sv mh_ctl_ready.sv mh_ctl_finish.sv mh_ctl_cpl.sv mh_ctl_enc.sv mh_ctl.sv mh_ctl_bound_formal.sv --top mh_ctl_bound_formal
release: read_slang -D FORMAL -D SYNTHESIS -D STAGE_RELEASE mh_pkg.sv mh_ctl_pkg.sv mh_fifo.sv mh_ram_1r1w.sv mh_ctl_fetch.sv mh_ctl_admit.sv mh_ctl_ready.sv mh_ctl_finish.sv mh_ctl_cpl.sv mh_ctl_enc.sv mh_ctl.sv mh_ctl_bound_formal.sv --top mh_ctl_bound_formal
bmc: read_slang -D FORMAL -D SYNTHESIS -D STAGE_PICK mh_pkg.sv mh_ctl_pkg.sv mh_fifo.sv mh_ram_1r1w.sv mh_ctl_fetch.sv mh_ctl_admit.sv mh_ctl_ready.sv mh_ctl_finish.sv mh_ctl_cpl.sv mh_ctl_enc.sv mh_ctl.sv mh_ctl_bound_formal.sv --top mh_ctl_bound_formal
release_bmc: read_slang -D FORMAL -D SYNTHESIS -D STAGE_RELEASE mh_pkg.sv mh_ctl_pkg.sv mh_fifo.sv mh_ram_1r1w.sv mh_ctl_fetch.sv mh_ctl_admit.sv mh_ctl_ready.sv mh_ctl_finish.sv mh_ctl_cpl.sv mh_ctl_enc.sv mh_ctl.sv mh_ctl_bound_formal.sv --top mh_ctl_bound_formal
killed: read_slang -D FORMAL -D SYNTHESIS mh_pkg.sv mh_ctl_pkg.sv mh_fifo.sv mh_ram_1r1w.sv mh_ctl_fetch.sv mh_ctl_admit.sv mh_ctl_ready.sv mh_ctl_finish.sv mh_ctl_cpl.sv mh_ctl_enc.sv mh_ctl.sv mh_ctl_bound_formal.sv --top mh_ctl_bound_formal -G KILL_RULE=1 -G HAND_BOUND=256 -G BUSY_BOUND=256 -G REL_BOUND=256
killed_bmc: read_slang -D FORMAL -D SYNTHESIS -D KILLED_RULE_ONLY mh_pkg.sv mh_ctl_pkg.sv mh_fifo.sv mh_ram_1r1w.sv mh_ctl_fetch.sv mh_ctl_admit.sv mh_ctl_ready.sv mh_ctl_finish.sv mh_ctl_cpl.sv mh_ctl_enc.sv mh_ctl.sv mh_ctl_bound_formal.sv --top mh_ctl_bound_formal -G KILL_RULE=1 -G HAND_BOUND=256 -G BUSY_BOUND=256 -G REL_BOUND=256
prep -top mh_ctl_bound_formal

[files]
mh_pkg.sv ../../build/formal/mh_pkg_lock.sv
../../rtl/ctl/mh_ctl_pkg.sv
../../rtl/common/mh_fifo.sv
../../rtl/common/mh_ram_1r1w.sv
../../rtl/ctl/mh_ctl_fetch.sv
../../rtl/ctl/mh_ctl_admit.sv
../../rtl/ctl/mh_ctl_ready.sv
../../rtl/ctl/mh_ctl_finish.sv
../../rtl/ctl/mh_ctl_cpl.sv
../../rtl/ctl/mh_ctl_enc.sv
../../rtl/ctl/mh_ctl.sv
mh_ctl_dut.svh
mh_ctl_bound_formal.sv

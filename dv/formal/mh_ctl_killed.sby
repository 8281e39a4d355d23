[tasks]
prove
bmc

[options]
prove: mode prove
prove: depth 6
bmc: mode bmc
bmc: depth 30

[engines]
smtbmc yices

[script]
prove: read_slang -D FORMAL -D SYNTHESIS mh_pkg.sv mh_ctl_pkg.sv mh_fifo.sv mh_ram_1r1w.sv mh_ctl_fetch.sv mh_ctl_admit.sv mh_ctl_ready.sv mh_ctl_finish.sv mh_ctl_cpl.sv mh_ctl_enc.sv mh_ctl.sv mh_ctl_bound_formal.sv mh_ctl_killed_formal.sv --top mh_ctl_killed_formal
bmc: read_slang -D FORMAL -D KILLED_RULE_ONLY -D SYNTHESIS mh_pkg.sv mh_ctl_pkg.sv mh_fifo.sv mh_ram_1r1w.sv mh_ctl_fetch.sv mh_ctl_admit.sv mh_ctl_ready.sv mh_ctl_finish.sv mh_ctl_cpl.sv mh_ctl_enc.sv mh_ctl.sv mh_ctl_bound_formal.sv mh_ctl_killed_formal.sv --top mh_ctl_killed_formal
prep -top mh_ctl_killed_formal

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
mh_ctl_killed_formal.sv

[tasks]
prove
cover
bmc

[options]
prove: mode prove
cover: mode cover
cover: depth 30
bmc: mode bmc
bmc: depth 30

[engines]
prove: abc pdr
cover: smtbmc yices
bmc: abc bmc3

[script]
read_slang -D FORMAL -D SYNTHESIS mh_pkg.sv mh_ctl_pkg.sv mh_fifo.sv mh_ram_1r1w.sv mh_ram_sp.sv mh_ctl_fetch.sv mh_ctl_admit.sv mh_ctl_ready.sv mh_ctl_finish.sv mh_ctl_cpl.sv mh_ctl_enc.sv mh_ctl.sv mh_harq_table.sv mh_ctl_lock_formal.sv --top mh_ctl_lock_formal
prep -top mh_ctl_lock_formal

[files]
mh_pkg.sv ../../build/formal/mh_pkg_lock.sv
../../rtl/ctl/mh_ctl_pkg.sv
../../rtl/common/mh_fifo.sv
../../rtl/common/mh_ram_1r1w.sv
mh_ram_sp.sv
../../rtl/ctl/mh_ctl_fetch.sv
../../rtl/ctl/mh_ctl_admit.sv
../../rtl/ctl/mh_ctl_ready.sv
../../rtl/ctl/mh_ctl_finish.sv
../../rtl/ctl/mh_ctl_cpl.sv
../../rtl/ctl/mh_ctl_enc.sv
../../rtl/ctl/mh_ctl.sv
../../rtl/harq/mh_harq_table.sv
mh_ctl_dut.svh
mh_ctl_lock_formal.sv

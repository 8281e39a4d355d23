[tasks]
prove
large
tight
cover
bmc

[options]
prove: mode prove
prove: depth 4
large: mode prove
large: depth 4
tight: mode prove
tight: depth 4
cover: mode cover
cover: depth 16
bmc: mode bmc
bmc: depth 20

[engines]
~bmc: smtbmc bitwuzla
bmc: abc bmc3

[script]
prove: read_slang -D FORMAL -D SYNTHESIS mh_pkg.sv mh_ctl_pkg.sv mh_fifo.sv mh_ctl_cpl.sv mh_ctl_cpl_step_formal.sv --top mh_ctl_cpl_step_formal
large: read_slang -D FORMAL -D SYNTHESIS -G CPL_SIZE=12 mh_pkg.sv mh_ctl_pkg.sv mh_fifo.sv mh_ctl_cpl.sv mh_ctl_cpl_step_formal.sv --top mh_ctl_cpl_step_formal
tight: read_slang -D FORMAL -D SYNTHESIS -G WRITE_STEP=5 mh_pkg.sv mh_ctl_pkg.sv mh_fifo.sv mh_ctl_cpl.sv mh_ctl_cpl_step_formal.sv --top mh_ctl_cpl_step_formal
cover: read_slang -D FORMAL -D SYNTHESIS -G MAX_WRITES=2 mh_pkg.sv mh_ctl_pkg.sv mh_fifo.sv mh_ctl_cpl.sv mh_ctl_cpl_step_formal.sv --top mh_ctl_cpl_step_formal
bmc: read_slang -D FORMAL -D SYNTHESIS -D NO_HELPERS mh_pkg.sv mh_ctl_pkg.sv mh_fifo.sv mh_ctl_cpl.sv mh_ctl_cpl_step_formal.sv --top mh_ctl_cpl_step_formal
prep -top mh_ctl_cpl_step_formal

[files]
../../rtl/common/mh_pkg.sv
../../rtl/ctl/mh_ctl_pkg.sv
../../rtl/common/mh_fifo.sv
../../rtl/ctl/mh_ctl_cpl.sv
mh_ctl_cpl_step_formal.sv

[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 12
cover: mode cover
cover: depth 24

[engines]
smtbmc bitwuzla

[script]
read_slang -D FORMAL -D SYNTHESIS mh_pkg.sv mh_ctl_pkg.sv mh_formal_ring_pkg.sv mh_fifo.sv mh_ctl_fetch.sv mh_ctl_fetch_formal.sv --top mh_ctl_fetch_formal
prep -top mh_ctl_fetch_formal

[files]
../../rtl/common/mh_pkg.sv
../../rtl/ctl/mh_ctl_pkg.sv
mh_formal_ring_pkg.sv
../../rtl/common/mh_fifo.sv
../../rtl/ctl/mh_ctl_fetch.sv
mh_ctl_fetch_formal.sv

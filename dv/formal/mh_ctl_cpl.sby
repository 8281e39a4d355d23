[tasks]
prove
ring2
progress
cover

[options]
prove: mode prove
prove: depth 8
ring2: mode bmc
ring2: depth 12
progress: mode prove
progress: depth 12
cover: mode cover
cover: depth 16

[engines]
prove: smtbmc bitwuzla
ring2: smtbmc bitwuzla
progress: smtbmc bitwuzla
cover: smtbmc bitwuzla

[script]
prove: read_slang -D FORMAL -D SYNTHESIS -D RING_N=2 mh_pkg.sv mh_ctl_pkg.sv mh_formal_ring_pkg.sv mh_fifo.sv mh_ctl_cpl.sv mh_ctl_cpl_formal.sv --top mh_ctl_cpl_formal
ring2: read_slang -D FORMAL -D SYNTHESIS -D RING_N=1 -D NO_HELPERS mh_pkg.sv mh_ctl_pkg.sv mh_formal_ring_pkg.sv mh_fifo.sv mh_ctl_cpl.sv mh_ctl_cpl_formal.sv --top mh_ctl_cpl_formal
cover: read_slang -D FORMAL -D SYNTHESIS -D RING_N=2 mh_pkg.sv mh_ctl_pkg.sv mh_formal_ring_pkg.sv mh_fifo.sv mh_ctl_cpl.sv mh_ctl_cpl_formal.sv --top mh_ctl_cpl_formal
progress: read_slang -D FORMAL -D SYNTHESIS -D RING_N=2 -D PROGRESS mh_pkg.sv mh_ctl_pkg.sv mh_formal_ring_pkg.sv mh_fifo.sv mh_ctl_cpl.sv mh_ctl_cpl_formal.sv --top mh_ctl_cpl_formal
prep -top mh_ctl_cpl_formal

[files]
../../rtl/common/mh_pkg.sv
../../rtl/ctl/mh_ctl_pkg.sv
mh_formal_ring_pkg.sv
../../rtl/common/mh_fifo.sv
../../rtl/ctl/mh_ctl_cpl.sv
mh_ctl_cpl_formal.sv

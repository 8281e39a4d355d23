[tasks]
prove
progress
cover

[options]
prove: mode prove
prove: depth 8
progress: mode prove
progress: depth 8
cover: mode cover
cover: depth 20

[engines]
smtbmc bitwuzla

[script]
~progress: read_slang -D FORMAL -D SYNTHESIS mh_pkg.sv mh_ctl_pkg.sv mh_ctl_enc.sv mh_ctl_enc_formal.sv --top mh_ctl_enc_formal
progress: read_slang -D FORMAL -D SYNTHESIS -D PROGRESS mh_pkg.sv mh_ctl_pkg.sv mh_ctl_enc.sv mh_ctl_enc_formal.sv --top mh_ctl_enc_formal
prep -top mh_ctl_enc_formal

[files]
mh_pkg.sv ../../build/formal/mh_pkg_slots4.sv
../../rtl/ctl/mh_ctl_pkg.sv
../../rtl/ctl/mh_ctl_enc.sv
mh_ctl_enc_formal.sv

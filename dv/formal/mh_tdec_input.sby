[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 2
cover: mode cover
cover: depth 24

[engines]
smtbmc bitwuzla

[script]
read_slang -D FORMAL -D SYNTHESIS mh_pkg.sv mh_tdec_pkg.sv mh_ram_sp.sv mh_tdec_input.sv mh_tdec_input_formal.sv --top mh_tdec_input_formal
prep -top mh_tdec_input_formal

[files]
../../rtl/common/mh_pkg.sv
../../rtl/tdec/mh_tdec_pkg.sv
mh_ram_sp.sv
../../rtl/tdec/mh_tdec_input.sv
mh_tdec_input_formal.sv

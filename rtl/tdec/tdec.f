rtl/tdec/mh_tdec_pkg.sv
rtl/tdec/mh_tdec_siso.sv
rtl/tdec/mh_tdec_input.sv
rtl/tdec/mh_tdec_hard.sv
rtl/tdec/mh_tdec.sv

rtl/tdec/mh_tdec_pkg.sv
rtl/tdec/mh_tdec_lane.sv
rtl/tdec/mh_tdec_qpp.sv
rtl/tdec/mh_tdec_seq.sv
rtl/tdec/mh_tdec_core.sv
rtl/tdec/mh_tdec_setup.sv
rtl/tdec/mh_tdec_input.sv
rtl/tdec/mh_tdec_hard.sv
rtl/tdec/mh_tdec.sv

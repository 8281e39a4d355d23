[options]
mode prove
depth 3

[engines]
smtbmc bitwuzla

[script]
read_slang -D FORMAL -D SYNTHESIS mh_pkg.sv mh_rrec_pkg.sv mh_seg.sv mh_ram_sp.sv mh_rrec_slot_ram.sv mh_rrec_acc.sv mh_rrec_drain.sv mh_rrec.sv mh_rrec_order_formal.sv --top mh_rrec_order_formal
prep -top mh_rrec_order_formal

[files]
../../rtl/common/mh_pkg.sv
../../rtl/rrec/mh_rrec_pkg.sv
../../rtl/rrec/mh_seg.sv
mh_ram_sp.sv
../../rtl/rrec/mh_rrec_slot_ram.sv
../../rtl/rrec/mh_rrec_acc.sv
../../rtl/rrec/mh_rrec_drain.sv
../../rtl/rrec/mh_rrec.sv
mh_rrec_order_formal.sv

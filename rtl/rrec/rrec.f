rtl/rrec/mh_rrec_pkg.sv
rtl/rrec/mh_seg.sv
rtl/rrec/mh_rrec_slot_ram.sv
rtl/rrec/mh_rrec_acc.sv
rtl/rrec/mh_rrec_drain.sv
rtl/rrec/mh_rrec.sv

[tasks]
order
queue

[options]
mode prove
order: depth 3
queue: depth 2

[engines]
smtbmc bitwuzla

[script]
order: read_slang -D FORMAL -D SYNTHESIS mh_pkg.sv mh_rrec_pkg.sv mh_seg.sv mh_ram_sp.sv mh_ram_1r1w.sv mh_rrec_slot_ram.sv mh_rrec_acc.sv mh_rrec_drain.sv mh_rrec.sv mh_rrec_order_formal.sv --top mh_rrec_order_formal
queue: read_slang -D FORMAL -D SYNTHESIS -D QUEUE_PROOF mh_pkg.sv mh_rrec_pkg.sv mh_seg.sv mh_ram_sp.sv mh_ram_1r1w.sv mh_rrec_slot_ram.sv mh_rrec_acc.sv mh_rrec_drain.sv mh_rrec.sv mh_rrec_order_formal.sv --top mh_rrec_order_formal
prep -top mh_rrec_order_formal

[files]
order: ../../rtl/common/mh_pkg.sv
queue: mh_pkg.sv ../../build/formal/mh_pkg_slots4.sv
../../rtl/rrec/mh_rrec_pkg.sv
../../rtl/rrec/mh_seg.sv
mh_ram_sp.sv
../../rtl/common/mh_ram_1r1w.sv
../../rtl/rrec/mh_rrec_slot_ram.sv
../../rtl/rrec/mh_rrec_acc.sv
../../rtl/rrec/mh_rrec_drain.sv
../../rtl/rrec/mh_rrec.sv
mh_rrec_order_formal.sv

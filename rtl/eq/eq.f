rtl/eq/mh_eq_table_pkg.sv
rtl/eq/mh_slot_fifo.sv
rtl/eq/mh_eq.sv

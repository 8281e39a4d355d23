rtl/common/mh_pkg.sv
rtl/common/mh_trig_pkg.sv
rtl/common/mh_ram_check.sv
rtl/common/mh_ram_sp.sv
rtl/common/mh_ram_1r1w.sv
rtl/common/mh_fifo.sv

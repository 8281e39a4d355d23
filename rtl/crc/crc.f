rtl/crc/mh_crc_pkg.sv
rtl/crc/mh_crc_matrix.sv
rtl/crc/mh_crc_engine.sv
rtl/crc/mh_crc.sv

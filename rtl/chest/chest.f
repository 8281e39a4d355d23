rtl/chest/mh_chest_table_pkg.sv
rtl/chest/mh_chest_pkg.sv
rtl/chest/mh_chest_zc.sv
rtl/chest/mh_chest_store.sv
rtl/chest/mh_chest_reader.sv
rtl/chest/mh_chest_est.sv
rtl/chest/mh_chest_stream.sv
rtl/chest/mh_chest.sv

rtl/demap/mh_demap_pkg.sv
rtl/demap/mh_demap_table_pkg.sv
rtl/demap/mh_demap_recip.sv
rtl/demap/mh_demap.sv

rtl/idft/mh_idft_pkg.sv
rtl/idft/mh_idft_table_pkg.sv
rtl/idft/mh_idft_twiddle.sv
rtl/idft/mh_idft_bfly.sv
rtl/idft/mh_idft_buf.sv
rtl/idft/mh_idft_stage.sv
rtl/idft/mh_idft_out.sv
rtl/idft/mh_idft.sv

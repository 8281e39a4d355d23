rtl/fft/mh_fft_pkg.sv
rtl/fft/mh_fft_twiddle_pkg.sv
rtl/fft/mh_fft_bf.sv
rtl/fft/mh_fft_bf_last.sv
rtl/fft/mh_fft_twiddle.sv
rtl/fft/mh_fft_reorder.sv
rtl/fft/mh_fft.sv

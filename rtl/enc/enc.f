rtl/enc/mh_enc_pkg.sv
rtl/enc/mh_enc_reader.sv
rtl/enc/mh_enc_fill.sv
rtl/enc/mh_enc_queue.sv
rtl/enc/mh_enc_turbo.sv
rtl/enc/mh_enc_select.sv
rtl/enc/mh_enc_writer.sv
rtl/enc/mh_enc.sv

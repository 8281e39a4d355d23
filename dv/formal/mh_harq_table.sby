[tasks]
prove
small_bmc small
small_cover small

[options]
prove: mode prove
prove: depth 6
small_bmc: mode bmc
small_bmc: depth 40
small_cover: mode cover
small_cover: depth 24

[engines]
smtbmc bitwuzla

[script]
read_slang -D FORMAL -D SYNTHESIS mh_pkg.sv mh_fifo.sv mh_ram_sp.sv mh_harq_table.sv mh_harq_table_formal.sv --top mh_harq_table_formal
prep -top mh_harq_table_formal

[files]
~prove: mh_pkg.sv ../../build/formal/mh_pkg_small.sv
prove: ../../rtl/common/mh_pkg.sv
../../rtl/common/mh_fifo.sv
mh_ram_sp.sv
../../rtl/harq/mh_harq_table.sv
mh_harq_table_formal.sv

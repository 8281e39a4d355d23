[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 4
cover: mode cover
cover: depth 16

[engines]
smtbmc bitwuzla

[script]
read_slang -D FORMAL -D SYNTHESIS mh_pkg.sv mh_fifo.sv mh_bus_arb.sv mh_bus.sv mh_bus_formal.sv --top mh_bus_formal
prep -top mh_bus_formal

[files]
../../rtl/common/mh_pkg.sv
../../rtl/common/mh_fifo.sv
../../rtl/bus/mh_bus_arb.sv
../../rtl/bus/mh_bus.sv
mh_bus_formal.sv

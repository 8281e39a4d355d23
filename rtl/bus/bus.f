rtl/bus/mh_bus_arb.sv
rtl/bus/mh_bus.sv

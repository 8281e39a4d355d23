rtl/regs/mh_regs_pkg.sv
rtl/regs/mh_regs.sv

rtl/top/mh_bdm.sv

rtl/harq/mh_harq_table.sv
rtl/harq/mh_harq_fetch.sv
rtl/harq/mh_harq_comb.sv
rtl/harq/mh_harq.sv

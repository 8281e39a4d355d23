`define TB_DEMAP_NAME tb_demap_no256
`define TB_DEMAP_256QAM 1'b0
`include "dv/unit/demap/tb_demap.sv"

`include "dv/unit/tdec/tb_tdec.sv"

module tb_tdec4;

  tb_tdec #(.ENGINES(4)) u_tb ();

endmodule

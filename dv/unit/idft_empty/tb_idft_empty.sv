`include "dv/unit/idft/tb_idft.sv"

module tb_idft_empty;

  tb_idft u_tb ();

endmodule

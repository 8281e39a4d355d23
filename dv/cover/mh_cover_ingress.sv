module mh_cover_ingress
  import mh_pkg::*;
(
    input logic                  i_clk,
    input logic                  i_rst_n,
    input logic [N_CARRIERS-1:0] o_overrun,
    input logic [N_CARRIERS-1:0] o_underrun
);

  c_overrun_0 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) o_overrun[0]);
  c_overrun_1 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) o_overrun[1]);
  c_overrun_2 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) o_overrun[2]);
  c_overrun_3 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) o_overrun[3]);
  c_underrun_0 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) o_underrun[0]);
  c_underrun_1 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) o_underrun[1]);
  c_underrun_2 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) o_underrun[2]);
  c_underrun_3 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) o_underrun[3]);

endmodule

bind mh_ingress mh_cover_ingress u_cover_ingress (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .o_overrun(o_overrun),
    .o_underrun(o_underrun)
);

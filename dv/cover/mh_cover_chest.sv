module mh_cover_chest
  import mh_pkg::*;
(
    input logic    i_clk,
    input logic    i_rst_n,
    input logic    i_fe_job_valid,
    input logic    o_fe_job_ready,
    input fe_job_t i_fe_job
);

  logic start;

  assign start = i_fe_job_valid && o_fe_job_ready;

  c_modulation_qpsk :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) start && (i_fe_job.modulation == MOD_QPSK));
  c_modulation_16qam :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) start && (i_fe_job.modulation == MOD_16QAM));
  c_modulation_64qam :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) start && (i_fe_job.modulation == MOD_64QAM));
  c_modulation_256qam :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) start && (i_fe_job.modulation == MOD_256QAM));
  c_radix_2 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) start && (i_fe_job.num_rb % 2 == 0));
  c_radix_3 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) start && (i_fe_job.num_rb % 3 == 0));
  c_radix_5 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) start && (i_fe_job.num_rb % 5 == 0));

endmodule

bind mh_chest mh_cover_chest u_cover_chest (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_fe_job_valid(i_fe_job_valid),
    .o_fe_job_ready(o_fe_job_ready),
    .i_fe_job(i_fe_job)
);

module mh_cover_harq
  import mh_pkg::*;
(
    input logic          i_clk,
    input logic          i_rst_n,
    input logic          o_ar_valid,
    input logic          i_ar_ready,
    input logic          i_r_valid,
    input logic          i_r_last,
    input logic          o_acq_rsp_valid,
    input harq_acq_rsp_t o_acq_rsp,
    input logic          i_cmd_valid,
    input proc_cmd_e     i_cmd_op
);

  // read bursts between the address handshake and the last beat
  logic [5:0] reads_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) reads_r <= '0;
    else reads_r <= reads_r + 6'(o_ar_valid && i_ar_ready) - 6'(i_r_valid && i_r_last);
  end

  c_harq_16_reads :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) reads_r == 6'd16);

  // process modes and host commands
  c_harq_mode_new :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) o_acq_rsp_valid && (o_acq_rsp.result == ACQ_GRANTED) && (o_acq_rsp.mode == HM_NEW));
  c_harq_mode_retx :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) o_acq_rsp_valid && (o_acq_rsp.result == ACQ_GRANTED) && (o_acq_rsp.mode == HM_RETX));
  c_harq_mode_disabled :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) o_acq_rsp_valid && (o_acq_rsp.result == ACQ_GRANTED) && (o_acq_rsp.mode == HM_DISABLED));
  c_host_cmd_read :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_cmd_valid && (i_cmd_op == PC_READ));
  c_host_cmd_flush :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_cmd_valid && (i_cmd_op == PC_FLUSH));
  c_host_cmd_disable :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_cmd_valid && (i_cmd_op == PC_DISABLE));
  c_host_cmd_enable :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_cmd_valid && (i_cmd_op == PC_ENABLE));

endmodule

bind mh_harq mh_cover_harq u_cover_harq (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .o_ar_valid(o_ar_valid),
    .i_ar_ready(i_ar_ready),
    .i_r_valid(i_r_valid),
    .i_r_last(i_r_last),
    .o_acq_rsp_valid(o_acq_rsp_valid),
    .o_acq_rsp(o_acq_rsp),
    .i_cmd_valid(i_cmd_valid),
    .i_cmd_op(i_cmd_op)
);

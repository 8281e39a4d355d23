module mh_cover_cpl
  import mh_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_cpl_valid,
    input logic o_cpl_ready,
    input cpl_t i_cpl
);

  logic queued;

  assign queued = i_cpl_valid && o_cpl_ready;

  c_status_ok :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) queued && (i_cpl.status == 4'(ST_OK)));
  c_status_crc_fail :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) queued && (i_cpl.status == 4'(ST_CRC_FAIL)));
  c_status_illegal :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) queued && (i_cpl.status == 4'(ST_ILLEGAL)));
  c_status_process_busy :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) queued && (i_cpl.status == 4'(ST_PROCESS_BUSY)));
  c_status_desc_error :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) queued && (i_cpl.status == 4'(ST_DESC_ERROR)));
  c_status_front_end_error :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) queued && (i_cpl.status == 4'(ST_FRONT_END_ERROR)));
  c_status_late :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) queued && (i_cpl.status == 4'(ST_LATE)));
  c_status_decoder_timeout :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) queued && (i_cpl.status == 4'(ST_DECODER_TIMEOUT)));
  c_status_parity_error :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) queued && (i_cpl.status == 4'(ST_PARITY_ERROR)));
  c_status_output_error :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) queued && (i_cpl.status == 4'(ST_OUTPUT_ERROR)));
  c_status_aborted :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) queued && (i_cpl.status == 4'(ST_ABORTED)));
  c_status_input_error :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) queued && (i_cpl.status == 4'(ST_INPUT_ERROR)));

endmodule

bind mh_ctl_cpl mh_cover_cpl u_cover_cpl (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_cpl_valid(i_cpl_valid),
    .o_cpl_ready(o_cpl_ready),
    .i_cpl(i_cpl)
);

module mh_cover_bus
  import mh_pkg::*;
#(
    parameter int N_REQ = N_REQUESTERS
) (
    input logic             i_clk,
    input logic             i_rst_n,
    input logic [N_REQ-1:0] o_r_valid,
    input logic [      1:0] o_r_resp,
    input logic [N_REQ-1:0] o_b_valid,
    input logic [      1:0] o_b_resp,
    input logic             o_axi_awvalid,
    input logic             i_axi_awready,
    input logic             o_axi_wvalid,
    input logic             i_axi_wready,
    input logic             o_axi_arvalid,
    input logic             i_axi_arready
);

  logic [N_REQUESTERS-1:0] read_error;
  logic [N_REQUESTERS-1:0] write_error;

  always_comb begin
    read_error = '0;
    write_error = '0;
    for (int q = 0; q < N_REQ && q < N_REQUESTERS; q++) begin
      read_error[q] = o_r_valid[q] && (o_r_resp != 2'b00);
      write_error[q] = o_b_valid[q] && (o_b_resp != 2'b00);
    end
  end

  // error responses per requester; mh_crc has no read channel
  c_read_error_ctl :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) read_error[REQ_CTL]);
  c_write_error_ctl :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) write_error[REQ_CTL]);
  c_read_error_harq :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) read_error[REQ_HARQ]);
  c_write_error_harq :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) write_error[REQ_HARQ]);
  c_write_error_crc :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) write_error[REQ_CRC]);
  c_read_error_enc :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) read_error[REQ_ENC]);
  c_write_error_enc :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) write_error[REQ_ENC]);

  // slave backpressure; rready and bready stay high out of reset
  c_stall_aw :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) o_axi_awvalid && !i_axi_awready);
  c_stall_w :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) o_axi_wvalid && !i_axi_wready);
  c_stall_ar :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) o_axi_arvalid && !i_axi_arready);

endmodule

bind mh_bus mh_cover_bus #(
    .N_REQ(N_REQ)
) u_cover_bus (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .o_r_valid(o_r_valid),
    .o_r_resp(o_r_resp),
    .o_b_valid(o_b_valid),
    .o_b_resp(o_b_resp),
    .o_axi_awvalid(o_axi_awvalid),
    .i_axi_awready(i_axi_awready),
    .o_axi_wvalid(o_axi_wvalid),
    .i_axi_wready(i_axi_wready),
    .o_axi_arvalid(o_axi_arvalid),
    .i_axi_arready(i_axi_arready)
);

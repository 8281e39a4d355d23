module mh_cover_regs (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_axil_awvalid,
    input logic o_axil_awready,
    input logic i_axil_wvalid,
    input logic o_axil_wready,
    input logic o_axil_bvalid,
    input logic i_axil_bready,
    input logic i_axil_arvalid,
    input logic o_axil_arready,
    input logic o_axil_rvalid,
    input logic i_axil_rready
);

  c_stall_lite_aw :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_axil_awvalid && !o_axil_awready);
  c_stall_lite_w :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_axil_wvalid && !o_axil_wready);
  c_stall_lite_b :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) o_axil_bvalid && !i_axil_bready);
  c_stall_lite_ar :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_axil_arvalid && !o_axil_arready);
  c_stall_lite_r :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) o_axil_rvalid && !i_axil_rready);

endmodule

bind mh_regs mh_cover_regs u_cover_regs (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_axil_awvalid(i_axil_awvalid),
    .o_axil_awready(o_axil_awready),
    .i_axil_wvalid(i_axil_wvalid),
    .o_axil_wready(o_axil_wready),
    .o_axil_bvalid(o_axil_bvalid),
    .i_axil_bready(i_axil_bready),
    .i_axil_arvalid(i_axil_arvalid),
    .o_axil_arready(o_axil_arready),
    .o_axil_rvalid(o_axil_rvalid),
    .i_axil_rready(i_axil_rready)
);

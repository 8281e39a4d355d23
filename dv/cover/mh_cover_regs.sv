module mh_cover_regs
  import mh_regs_pkg::*;
(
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
    input logic i_axil_rready,
    input logic parity_arm_r,
    input logic [1:0] parity_mem_r,
    input logic o_parity_clear,
    input logic [N_PARITY_MEMS-1:0] o_parity_inject,
    input logic i_parity_done
);

  logic [N_PARITY_MEMS-1:0] parity_held_mem;

  assign parity_held_mem = N_PARITY_MEMS'(1) << parity_mem_r;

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

  // PARITY_INJECT written while an injection is held
  c_parity_cancel :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      o_parity_clear && parity_arm_r && o_parity_inject == '0);
  c_parity_move :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      o_parity_clear && parity_arm_r && o_parity_inject != '0 && o_parity_inject != parity_held_mem);
  c_parity_rearm :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      o_parity_clear && parity_arm_r && o_parity_inject == parity_held_mem);
  c_parity_write_with_store :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) o_parity_clear && i_parity_done);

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
    .i_axil_rready(i_axil_rready),
    .parity_arm_r(parity_arm_r),
    .parity_mem_r(parity_mem_r),
    .o_parity_clear(o_parity_clear),
    .o_parity_inject(o_parity_inject),
    .i_parity_done(i_parity_done)
);

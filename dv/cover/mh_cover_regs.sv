module mh_cover_regs
  import mh_regs_pkg::*;
(
    input logic                     i_clk,
    input logic                     i_rst_n,
    input logic                     i_axil_awvalid,
    input logic                     o_axil_awready,
    input logic                     i_axil_wvalid,
    input logic                     o_axil_wready,
    input logic                     o_axil_bvalid,
    input logic                     i_axil_bready,
    input logic                     i_axil_arvalid,
    input logic                     o_axil_arready,
    input logic                     o_axil_rvalid,
    input logic                     i_axil_rready,
    input logic                     o_parity_clear,
    input logic [N_PARITY_MEMS-1:0] o_parity_inject,
    input logic                     i_parity_done
);

  // memory that holds the injection, from the hand-over to its store or the next write
  logic [N_PARITY_MEMS-1:0] parity_held_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) parity_held_r <= '0;
    else if (o_parity_clear) parity_held_r <= o_parity_inject;
    else if (i_parity_done) parity_held_r <= '0;
  end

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

  // PARITY_INJECT written while a memory holds an injection
  c_parity_cancel :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      o_parity_clear && parity_held_r != '0 && o_parity_inject == '0);
  c_parity_move :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      o_parity_clear && parity_held_r != '0 && o_parity_inject != '0 &&
      o_parity_inject != parity_held_r);
  c_parity_rearm :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      o_parity_clear && parity_held_r != '0 && o_parity_inject == parity_held_r);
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
    .o_parity_clear(o_parity_clear),
    .o_parity_inject(o_parity_inject),
    .i_parity_done(i_parity_done)
);

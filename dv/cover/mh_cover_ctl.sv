module mh_cover_ctl
  import mh_ctl_pkg::*;
(
    input logic                   i_clk,
    input logic                   i_rst_n,
    input logic [RING_SIZE_W-1:0] i_desc_size,
    input logic [ RING_IDX_W-1:0] o_desc_cons,
    input logic [RING_SIZE_W-1:0] i_cpl_size,
    input logic [ RING_IDX_W-1:0] o_cpl_prod
);

  // an index that moves onto entry zero has wrapped
  logic [RING_IDX_W-1:0] desc_cons_r;
  logic [RING_IDX_W-1:0] cpl_prod_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      desc_cons_r <= '0;
      cpl_prod_r <= '0;
    end else begin
      desc_cons_r <= o_desc_cons;
      cpl_prod_r <= o_cpl_prod;
    end
  end

  c_desc_ring_wrap :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) (o_desc_cons != desc_cons_r)
      && ((o_desc_cons & RING_IDX_W'((32'd1 << i_desc_size) - 32'd1)) == '0));
  c_cpl_ring_wrap :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) (o_cpl_prod != cpl_prod_r)
      && ((o_cpl_prod & RING_IDX_W'((32'd1 << i_cpl_size) - 32'd1)) == '0));

endmodule

bind mh_ctl mh_cover_ctl u_cover_ctl (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_desc_size(i_desc_size),
    .o_desc_cons(o_desc_cons),
    .i_cpl_size(i_cpl_size),
    .o_cpl_prod(o_cpl_prod)
);

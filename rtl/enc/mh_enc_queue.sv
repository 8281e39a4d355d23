module mh_enc_queue
  import mh_pkg::*;
  import mh_enc_pkg::*;
(
    input  logic                       i_clk,
    input  logic                       i_rst_n,
    input  logic     [N_JOB_SLOTS-1:0] i_dead,
    input  logic                       i_blk_valid,
    input  enc_blk_t                   i_blk,
    input  logic                       i_release,
    output logic     [            1:0] o_full,
    output enc_blk_t                   o_hdr      [2],
    output logic                       o_wr_sel,
    output logic                       o_rd_sel
);

  logic     [1:0] full_r;
  enc_blk_t       hdr_r      [2];
  logic           wr_sel_r;
  logic           rd_sel_r;
  logic           drop_young;

  // a killed block behind the head leaves without waiting for it
  assign drop_young = full_r[!rd_sel_r] && i_dead[hdr_r[!rd_sel_r].slot];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      full_r   <= '0;
      wr_sel_r <= 1'b0;
      rd_sel_r <= 1'b0;
    end else begin
      if (i_blk_valid && !full_r[wr_sel_r]) begin
        full_r[wr_sel_r] <= 1'b1;
        wr_sel_r <= !wr_sel_r;
      end
      if (i_release) begin
        full_r[rd_sel_r] <= 1'b0;
        rd_sel_r <= !rd_sel_r;
      end
      if (drop_young) begin
        full_r[!rd_sel_r] <= 1'b0;
        wr_sel_r <= !rd_sel_r;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_blk_valid && !full_r[wr_sel_r]) hdr_r[wr_sel_r] <= i_blk;
  end

  assign o_full   = full_r;
  assign o_hdr    = hdr_r;
  assign o_wr_sel = wr_sel_r;
  assign o_rd_sel = rd_sel_r;

`ifndef SYNTHESIS
  a_push_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_blk_valid |-> !full_r[wr_sel_r]);
  a_release_full :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_release |-> full_r[rd_sel_r]);
  a_queue_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) full_r[!rd_sel_r] |-> full_r[rd_sel_r]);
`endif

endmodule

module mh_fft_bf_last
  import mh_fft_pkg::*;
(
    input  logic  i_clk,
    input  logic  i_rst_n,
    input  logic  i_valid,
    input  cplx_t i_data,
    output logic  o_valid,
    output cplx_t o_data
);

  logic  pos_r;
  logic  pending_r;
  logic  pending_nxt;
  cplx_t stored_r;
  cplx_t diff_r;
  cplx_t sum;
  cplx_t diff;

  logic  out_valid_nxt;
  logic  out_valid_r;
  cplx_t out_nxt;
  cplx_t out_r;

  // butterfly
  assign sum.re  = half_sat((DATA_W + 2)'(stored_r.re) + (DATA_W + 2)'(i_data.re));
  assign sum.im  = half_sat((DATA_W + 2)'(stored_r.im) + (DATA_W + 2)'(i_data.im));
  assign diff.re = half_sat((DATA_W + 2)'(stored_r.re) - (DATA_W + 2)'(i_data.re));
  assign diff.im = half_sat((DATA_W + 2)'(stored_r.im) - (DATA_W + 2)'(i_data.im));

  // sum at once, difference on the next free cycle
  always_comb begin
    out_valid_nxt = 1'b0;
    out_nxt = diff_r;
    pending_nxt = pending_r;
    if (i_valid && pos_r) begin
      out_valid_nxt = 1'b1;
      out_nxt = sum;
      pending_nxt = 1'b1;
    end else if (pending_r) begin
      out_valid_nxt = 1'b1;
      pending_nxt   = 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pos_r <= 1'b0;
      pending_r <= 1'b0;
      out_valid_r <= 1'b0;
    end else begin
      if (i_valid) pos_r <= !pos_r;
      pending_r   <= pending_nxt;
      out_valid_r <= out_valid_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_valid && !pos_r) stored_r <= i_data;
    if (i_valid && pos_r) diff_r <= diff;
    out_r <= out_nxt;
  end

  assign o_valid = out_valid_r;
  assign o_data  = out_r;

`ifndef SYNTHESIS
  a_difference_drained :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid && pos_r |-> !pending_r);
`endif

endmodule

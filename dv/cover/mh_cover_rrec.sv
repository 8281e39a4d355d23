module mh_cover_rrec
  import mh_pkg::*;
(
    input logic            i_clk,
    input logic            i_rst_n,
    input logic            i_be_job_valid,
    input logic            o_be_job_ready,
    input be_job_t         i_be_job,
    input logic [3:0][6:0] i_rv_col
);

  // more soft values than the 3 (K + 4) non-null positions of the buffer
  function automatic logic longer(input logic [G_W-1:0] e, input logic [K_W-1:0] k);
    return int'(e) > 3 * (int'(k) + 4);
  endfunction

  // more soft values than positions, nulls included, from the start column of the rv to the
  // end of the buffer, so a hit always wraps
  function automatic logic wraps(input logic [G_W-1:0] e, input logic [K_W-1:0] k,
                                 input logic [6:0] start_col);
    return int'(e) > ((int'(k) + 4 + 31) / 32) * (96 - int'(start_col));
  endfunction

  // code block groups as the segmentation orders them: the first n_small blocks take e_small,
  // the first c_minus blocks have k_minus
  logic start;
  logic small_minus;
  logic small_plus;
  logic large_minus;
  logic large_plus;
  logic [6:0] start_col;
  logic is_longer;
  logic is_wrap;
  seg_t seg;

  assign start = i_be_job_valid && o_be_job_ready;
  assign seg = i_be_job.seg;
  assign small_minus = (seg.n_small != '0) && (seg.c_minus != '0);
  assign small_plus = seg.n_small > seg.c_minus;
  assign large_minus = seg.c_minus > seg.n_small;
  assign large_plus = seg.c > seg.n_small;
  assign start_col = i_rv_col[i_be_job.rv];
  assign is_longer = (small_minus && longer(seg.e_small, seg.k_minus))
      || (small_plus && longer(seg.e_small, seg.k_plus))
      || (large_minus && longer(seg.e_large, seg.k_minus))
      || (large_plus && longer(seg.e_large, seg.k_plus));
  assign is_wrap = (small_minus && wraps(seg.e_small, seg.k_minus, start_col))
      || (small_plus && wraps(seg.e_small, seg.k_plus, start_col))
      || (large_minus && wraps(seg.e_large, seg.k_minus, start_col))
      || (large_plus && wraps(seg.e_large, seg.k_plus, start_col));

  c_req_cb_longer_than_buffer :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) start && is_longer);
  c_cb_wrap :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) start && is_wrap);
  c_rv_0 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) start && (i_be_job.rv == 2'd0));
  c_rv_1 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) start && (i_be_job.rv == 2'd1));
  c_rv_2 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) start && (i_be_job.rv == 2'd2));
  c_rv_3 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) start && (i_be_job.rv == 2'd3));

endmodule

bind mh_rrec mh_cover_rrec u_cover_rrec (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_be_job_valid(i_be_job_valid),
    .o_be_job_ready(o_be_job_ready),
    .i_be_job(i_be_job),
    .i_rv_col(i_rv_col)
);

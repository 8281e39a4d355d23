module mh_cover_tdec_seq (
    input logic i_clk,
    input logic i_rst_n,
    input logic rd_active_r,
    input logic slot_ok,
    input logic flag_ok
);

  // the extrinsic reader waits for an offset the previous half-iteration has not written
  c_reader_stall :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) rd_active_r && slot_ok && !flag_ok);

endmodule

bind mh_tdec_seq mh_cover_tdec_seq u_cover_tdec_seq (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .rd_active_r(rd_active_r),
    .slot_ok(slot_ok),
    .flag_ok(flag_ok)
);

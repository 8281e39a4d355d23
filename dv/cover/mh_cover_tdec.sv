module mh_cover_tdec
  import mh_pkg::*;
(
    input logic       i_clk,
    input logic       i_rst_n,
    input logic       i_dec_valid,
    input logic       o_dec_ready,
    input cb_hdr_t    i_dec_hdr,
    input dec_beat_t  i_dec,
    input dec_cfg_t   i_dec_cfg,
    input logic       o_bits_valid,
    input logic       i_bits_ready,
    input cb_hdr_t    o_bits_hdr,
    input dec_bits_t  o_bits,
    input cb_result_t o_result,
    input logic       o_err_valid,
    input kill_reason_e o_err_reason
);

  // engines at block size k: the largest power of two up to 16 that divides k and leaves at
  // least 32 trellis steps to each engine
  function automatic int engines_of(input int k);
    for (int p = 16; p > 1; p = p / 2) if ((k % p == 0) && (k / p >= 32)) return p;
    return 1;
  endfunction

  logic block_in;
  logic block_out;
  logic early;

  assign block_in = i_dec_valid && o_dec_ready && i_dec.last;
  assign block_out = o_bits_valid && i_bits_ready && o_bits.last;
  assign early = i_dec_cfg.early_stop && o_result.crc_ok
      && (o_result.iterations < i_dec_cfg.iter_cap);

  c_engines_1 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) block_in && (engines_of(int'(i_dec_hdr.k)) == 1));
  c_engines_2 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) block_in && (engines_of(int'(i_dec_hdr.k)) == 2));
  c_engines_4 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) block_in && (engines_of(int'(i_dec_hdr.k)) == 4));
  c_engines_8 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) block_in && (engines_of(int'(i_dec_hdr.k)) == 8));
  c_engines_16 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) block_in && (engines_of(int'(i_dec_hdr.k)) == 16));

  c_k40_filler :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      block_in && (i_dec_hdr.k == K_W'(40)) && (i_dec_hdr.filler != '0));

  // a single code block carries only the tb crc
  c_early_stop_cb_crc :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) block_out && early && (o_bits_hdr.c > 1));
  c_early_stop_tb_crc :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) block_out && early && (o_bits_hdr.c == 1));
  c_iteration_cap :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      block_out && !o_result.crc_ok && (o_result.iterations == i_dec_cfg.iter_cap));
  c_watchdog :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) o_err_valid && (o_err_reason == KILL_TIMEOUT));

endmodule

bind mh_tdec mh_cover_tdec u_cover_tdec (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_dec_valid(i_dec_valid),
    .o_dec_ready(o_dec_ready),
    .i_dec_hdr(i_dec_hdr),
    .i_dec(i_dec),
    .i_dec_cfg(i_dec_cfg),
    .o_bits_valid(o_bits_valid),
    .i_bits_ready(i_bits_ready),
    .o_bits_hdr(o_bits_hdr),
    .o_bits(o_bits),
    .o_result(o_result),
    .o_err_valid(o_err_valid),
    .o_err_reason(o_err_reason)
);

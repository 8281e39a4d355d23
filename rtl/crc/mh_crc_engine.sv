module mh_crc_engine
  import mh_crc_pkg::*;
(
    input  logic                     i_clk,
    input  logic                     i_rst_n,
    // the filler start values are taken by the instance that needs them
    /* verilator lint_off UNUSEDSIGNAL */
    input  crc_mats_t                i_mats,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                     i_clear,
    input  logic                     i_valid,
    input  logic                     i_half,
    input  logic      [CRC_STEP-1:0] i_data,
    output logic      [   CRC_W-1:0] o_crc,
    output logic                     o_zero
);

  logic     [CRC_W-1:0] crc_r;
  logic     [CRC_W-1:0] crc_nxt;
  logic     [CRC_W-1:0] state;
  crc_mat_t             mat;

  // bit 0 of i_data is the first bit; a half word uses bits 7:0
  assign mat   = i_half ? i_mats.half : i_mats.full;

  // a clear with valid starts a new message with this word
  assign state = i_clear ? i_mats.init : crc_r;

  always_comb begin
    for (int r = 0; r < CRC_W; r++) crc_nxt[r] = ^(mat[r] &{i_data, state});
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) crc_r <= '0;
    else if (i_valid) crc_r <= crc_nxt;
    else if (i_clear) crc_r <= i_mats.init;
  end

  assign o_crc  = crc_r;
  assign o_zero = (crc_r == '0);

`ifndef SYNTHESIS
  a_clear_init :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_clear && !i_valid |=> o_crc == $past(i_mats.init));
`endif

endmodule

module mh_tdec_hard
  import mh_pkg::*;
  import mh_crc_pkg::*;
  import mh_tdec_pkg::*;
(
    input  logic                      i_clk,
    input  logic                      i_rst_n,
    input  logic                      i_flush,
    input  logic                      i_wr_valid,
    input  logic                      i_wr_buf,
    input  logic      [      K_W-1:0] i_wr_addr,
    input  logic                      i_wr_bit,
    input  crc_mats_t                 i_mats,
    input  logic                      i_scan_start,
    input  logic                      i_scan_buf,
    input  logic                      i_scan_out,
    input  logic      [HARD_ADDR_W:0] i_scan_words,
    input  logic                      i_scan_half_last,
    output logic                      o_scan_busy,
    output logic                      o_scan_done,
    output logic                      o_scan_pass,
    output logic                      o_out_valid,
    input  logic                      i_out_ready,
    output dec_bits_t                 o_out
);

  localparam int N_BUFS = 2;
  localparam int OUT_DEPTH = 4;
  localparam int OUT_CNT_W = $clog2(OUT_DEPTH + 1);

  // one bit per bank, a read returns 16 bits in natural order
  logic [     N_BUFS-1:0][HARD_BANKS-1:0] rdata;
  logic [HARD_ADDR_W-1:0]                 scan_addr_r;

  for (genvar b = 0; b < N_BUFS; b++) begin : g_buf
    for (genvar n = 0; n < HARD_BANKS; n++) begin : g_bank
      mh_ram_1r1w #(
          .WIDTH(1),
          .DEPTH(HARD_WORDS)
      ) u_bank (
          .i_clk  (i_clk),
          .i_we   (i_wr_valid && i_wr_buf == 1'(b) && i_wr_addr[3:0] == 4'(n)),
          .i_waddr(i_wr_addr[K_W-1:4]),
          .i_wdata(i_wr_bit),
          .i_re   (1'b1),
          .i_raddr(scan_addr_r),
          .o_rdata(rdata[b][n])
      );
    end
  end

  // scan sequencing
  logic                 scan_active_r;
  logic                 scan_buf_r;
  logic                 scan_out_r;
  logic [HARD_ADDR_W:0] scan_left_r;
  logic                 scan_half_r;
  logic                 read_valid_r;
  logic                 read_last_r;
  logic                 crc_last_r;
  logic                 issue;
  logic                 out_ready;
  logic [OUT_CNT_W-1:0] out_count;
  logic                 out_room;

  // a read is issued only when the fifo can take it
  assign out_room = !scan_out_r || (32'(out_count) + 32'(read_valid_r) < OUT_DEPTH);
  assign issue = scan_active_r && out_room;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      scan_active_r <= 1'b0;
      read_valid_r <= 1'b0;
      crc_last_r <= 1'b0;
    end else begin
      if (i_scan_start) scan_active_r <= 1'b1;
      else if (issue && scan_left_r == 1) scan_active_r <= 1'b0;
      read_valid_r <= issue;
      crc_last_r   <= read_valid_r && read_last_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_scan_start) begin
      scan_buf_r  <= i_scan_buf;
      scan_out_r  <= i_scan_out;
      scan_left_r <= i_scan_words;
      scan_half_r <= i_scan_half_last;
      scan_addr_r <= '0;
    end else if (issue) begin
      scan_left_r <= scan_left_r - 1'b1;
      scan_addr_r <= scan_addr_r + 1'b1;
    end
    read_last_r <= issue && scan_left_r == 1;
  end

  // crc over the decisions, a half word at the end when K is an odd multiple of 8
  logic [HARD_BANKS-1:0] word;
  logic                  crc_zero;
  logic [     CRC_W-1:0] crc_value;

  assign word = rdata[scan_buf_r];

  mh_crc_engine u_crc (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_mats (i_mats),
      .i_clear(i_scan_start),
      .i_valid(read_valid_r),
      .i_half (read_last_r && scan_half_r),
      .i_data (word),
      .o_crc  (crc_value),
      .o_zero (crc_zero)
  );

  assign o_scan_busy = scan_active_r || read_valid_r || crc_last_r;
  assign o_scan_done = crc_last_r;
  assign o_scan_pass = crc_zero;

  // output beats
  dec_bits_t out_in;
  logic      out_push;

  assign out_in = '{
          bits:
          read_last_r
          &&
          scan_half_r
          ?
          {(CRC_STEP - CRC_HALF)'(0), word[CRC_HALF-1:0]}
          :
          word,
          last: read_last_r
      };
  assign out_push = read_valid_r && scan_out_r;

  mh_fifo #(
      .WIDTH($bits(dec_bits_t)),
      .DEPTH(OUT_DEPTH)
  ) u_out (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n && !i_flush),
      .i_valid(out_push),
      .o_ready(out_ready),
      .i_data (out_in),
      .o_valid(o_out_valid),
      .i_ready(i_out_ready),
      .o_data (o_out),
      .o_count(out_count)
  );

`ifndef SYNTHESIS
  a_out_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) out_push |-> out_ready);
  a_start_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_scan_start |-> !o_scan_busy);
  a_crc_zero_flag :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) crc_zero == (crc_value == '0));
  a_scan_words :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_scan_start |-> i_scan_words != '0);
`endif

endmodule

module mh_tdec_hard
  import mh_pkg::*;
  import mh_crc_pkg::*;
  import mh_tdec_pkg::*;
#(
    parameter int N_LANES = 16,
    parameter int SEG_MAX = 384
) (
    input  logic                    i_clk,
    input  logic                    i_rst_n,
    input  logic                    i_wr_valid,
    input  logic      [        1:0] i_wr_buf,
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic      [  OFF_W-1:0] i_wr_off,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic      [N_LANES-1:0] i_wr_bits,
    input  crc_mats_t               i_mats_a,
    input  crc_mats_t               i_mats_b,
    input  logic      [    K_W-1:0] i_k,
    input  logic      [  OFF_W-1:0] i_m,
    input  logic                    i_tb_crc,
    input  logic      [    K_W-1:0] i_filler,
    input  logic                    i_es_req,
    input  logic      [        1:0] i_es_buf,
    input  logic      [ HALF_W-1:0] i_es_half,
    input  logic                    i_es_drop,
    output logic                    o_es_done,
    output logic      [ HALF_W-1:0] o_es_half,
    output logic      [        1:0] o_es_buf,
    output logic                    o_es_pass,
    input  logic                    i_out_req,
    input  logic      [        1:0] i_out_buf,
    input  logic                    i_out_drop,
    output logic                    o_out_valid,
    input  logic                    i_out_ready,
    output dec_bits_t               o_out,
    output logic                    o_out_crc_valid,
    output logic                    o_out_crc_pass,
    output logic      [        2:0] o_buf_free
);

  localparam int N_BUFS = 3;
  localparam int OUT_DEPTH = 4;
  localparam int OUT_CNT_W = $clog2(OUT_DEPTH + 1);
  localparam int ES_DEPTH = 4;
  localparam int WORDS_W = K_W - 3;
  localparam int SEG_ADDR_W = $clog2(SEG_MAX);

  // decision buffers, one flop array of SEG_MAX bits per bank
  logic [N_BUFS-1:0][N_LANES-1:0][SEG_MAX-1:0] dec_r;

  always_ff @(posedge i_clk) begin
    if (i_wr_valid) begin
      for (int b = 0; b < N_LANES; b++) dec_r[i_wr_buf][b][SEG_ADDR_W'(i_wr_off)] <= i_wr_bits[b];
    end
  end

  // scan requests, early-stop checks in order and one output read
  typedef struct packed {
    logic [1:0] buf_idx;
    logic [HALF_W-1:0] half;
  } es_req_t;

  logic    es_valid;
  logic    es_ready;
  logic [N_BUFS-1:0][1:0] es_waiting_r;
  es_req_t es_head;
  logic    es_pop;
  /* verilator lint_off UNUSEDSIGNAL */
  logic [$clog2(ES_DEPTH+1)-1:0] es_count;
  /* verilator lint_on UNUSEDSIGNAL */

  mh_fifo #(
      .WIDTH($bits(es_req_t)),
      .DEPTH(ES_DEPTH)
  ) u_es_queue (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n && !i_es_drop),
      .i_valid(i_es_req),
      .o_ready(es_ready),
      .i_data (es_req_t'{buf_idx: i_es_buf, half: i_es_half}),
      .o_valid(es_valid),
      .i_ready(es_pop),
      .o_data (es_head),
      .o_count(es_count)
  );

  // output geometry is held for the whole read, the checks use the decoding block's
  logic                 out_pending_r;
  logic [          1:0] out_buf_r;
  logic [      K_W-1:0] out_k_r;
  logic [    OFF_W-1:0] out_m_r;
  logic                 out_tb_crc_r;
  logic [      K_W-1:0] out_filler_r;

  // scanner
  logic                 scan_active_r;
  logic                 scan_out_r;
  logic [          1:0] scan_buf_r;
  logic [   HALF_W-1:0] scan_half_r;
  /* verilator lint_off UNUSEDSIGNAL */
  logic [      K_W-1:0] scan_k_r;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [    OFF_W-1:0] scan_m_r;
  logic                 scan_tb_crc_r;
  logic [      K_W-1:0] scan_filler_r;
  logic [   LANE_W-1:0] scan_bank_r;
  logic [    OFF_W-1:0] scan_off_r;
  logic [      K_W-1:0] scan_base_r;
  logic [  WORDS_W-1:0] scan_left_r;
  logic                 scan_start;
  logic                 scan_start_out;
  logic                 issue;
  logic                 out_room;
  logic [OUT_CNT_W-1:0] out_count;
  logic                 s1_valid_r;
  logic                 s2_valid_r;
  logic                 crc_done_r;
  logic                 abort;

  assign scan_start_out = !scan_active_r && !s1_valid_r && !s2_valid_r && !crc_done_r && out_pending_r;
  assign scan_start = scan_start_out || (!scan_active_r && !s1_valid_r && !s2_valid_r &&
                                         !crc_done_r && es_valid && !i_es_drop);
  assign es_pop = scan_start && !scan_start_out;
  assign abort = (i_es_drop && !scan_out_r) || (i_out_drop && scan_out_r);
  assign out_room = !scan_out_r || (32'(out_count) + 32'(s1_valid_r) + 32'(s2_valid_r) < OUT_DEPTH);
  assign issue = scan_active_r && out_room;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      out_pending_r <= 1'b0;
    end else if (i_out_req) begin
      out_pending_r <= 1'b1;
    end else if (scan_start_out || i_out_drop) begin
      out_pending_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_out_req) begin
      out_buf_r <= i_out_buf;
      out_k_r <= i_k;
      out_m_r <= i_m;
      out_tb_crc_r <= i_tb_crc;
      out_filler_r <= i_filler;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || abort) begin
      scan_active_r <= 1'b0;
    end else if (scan_start) begin
      scan_active_r <= 1'b1;
    end else if (issue && scan_left_r == WORDS_W'(1)) begin
      scan_active_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (scan_start) begin
      scan_out_r <= scan_start_out;
      scan_buf_r <= scan_start_out ? out_buf_r : es_head.buf_idx;
      scan_half_r <= es_head.half;
      scan_k_r <= scan_start_out ? out_k_r : i_k;
      scan_m_r <= scan_start_out ? out_m_r : i_m;
      scan_tb_crc_r <= scan_start_out ? out_tb_crc_r : i_tb_crc;
      scan_filler_r <= scan_start_out ? out_filler_r : i_filler;
      scan_left_r <= WORDS_W'(((scan_start_out ? out_k_r : i_k) + K_W'(15)) >> 4);
      scan_bank_r <= '0;
      scan_off_r <= '0;
      scan_base_r <= '0;
    end else if (issue) begin
      scan_left_r <= scan_left_r - 1'b1;
      scan_base_r <= scan_base_r + K_W'(16);
      if (scan_off_r + OFF_W'(16) >= scan_m_r) begin
        scan_bank_r <= scan_bank_r + 1'b1;
        scan_off_r  <= scan_off_r + OFF_W'(16) - scan_m_r;
      end else begin
        scan_off_r <= scan_off_r + OFF_W'(16);
      end
    end
  end

  // sixteen bits from the end of one bank and the start of the next
  logic [        CRC_STEP-1:0] s2_word_r;
  logic                        s2_last_r;
  logic                        s2_half_r;
  logic [        CRC_STEP-1:0] s1_low_r;
  logic [        CRC_STEP-1:0] s1_high_r;
  logic [           OFF_W-1:0] s1_rest_r;
  logic [             K_W-1:0] s1_base_r;
  logic                        s1_last_r;
  logic                        s1_half_r;
  logic [SEG_MAX+CRC_STEP-1:0] bank_bits;
  logic [          LANE_W-1:0] next_bank;

  assign bank_bits = {{CRC_STEP{1'b0}}, dec_r[scan_buf_r][scan_bank_r]};
  assign next_bank = scan_bank_r + 1'b1;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || abort) begin
      s1_valid_r <= 1'b0;
      s2_valid_r <= 1'b0;
      crc_done_r <= 1'b0;
    end else begin
      s1_valid_r <= issue;
      s2_valid_r <= s1_valid_r;
      crc_done_r <= s2_valid_r && s2_last_r;
    end
  end

  always_ff @(posedge i_clk) begin
    s1_low_r  <= bank_bits[SEG_ADDR_W'(scan_off_r)+:CRC_STEP];
    s1_high_r <= (32'(next_bank) < N_LANES) ? dec_r[scan_buf_r][next_bank][CRC_STEP-1:0] : '0;
    s1_rest_r <= scan_m_r - scan_off_r;
    s1_base_r <= scan_base_r;
    s1_last_r <= scan_left_r == WORDS_W'(1);
    s1_half_r <= scan_k_r[3];
  end


  always_ff @(posedge i_clk) begin
    for (int n = 0; n < CRC_STEP; n++) begin
      logic bit_value;
      bit_value = (OFF_W'(n) < s1_rest_r) ? s1_low_r[n] : s1_high_r[4'(OFF_W'(n)-s1_rest_r)];
      // fillers lead the block and are read as zero by the transport-block check
      if (scan_tb_crc_r && (s1_base_r + K_W'(n) < scan_filler_r)) bit_value = 1'b0;
      if (s1_last_r && s1_half_r && n >= CRC_HALF) bit_value = 1'b0;
      s2_word_r[n] <= bit_value;
    end
    s2_last_r <= s1_last_r;
    s2_half_r <= s1_last_r && s1_half_r;
  end

  logic crc_zero;
  logic [CRC_W-1:0] crc_value;
  logic crc_clear_r;

  always_ff @(posedge i_clk) begin
    crc_clear_r <= scan_start;
  end

  // the transport-block check reads the fillers as zero, so it starts from the value that
  // reaches the start value after them
  crc_mats_t check_mats;

  always_comb begin
    check_mats = scan_tb_crc_r ? i_mats_a : i_mats_b;
    if (scan_tb_crc_r) check_mats.init = i_mats_a.filler_init[scan_filler_r[3+:CRC_FILLER_IDX_W]];
  end

  mh_crc_engine u_crc (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_mats (check_mats),
      .i_clear(crc_clear_r),
      .i_valid(s2_valid_r),
      .i_half (s2_half_r),
      .i_data (s2_word_r),
      .o_crc  (crc_value),
      .o_zero (crc_zero)
  );

  assign o_es_done = crc_done_r && !scan_out_r;
  assign o_es_half = scan_half_r;
  assign o_es_buf = scan_buf_r;
  assign o_es_pass = crc_zero;
  assign o_out_crc_valid = crc_done_r && scan_out_r;
  assign o_out_crc_pass = crc_zero;

  // output beats
  logic out_push;
  logic out_ready;

  assign out_push = s2_valid_r && scan_out_r;

  mh_fifo #(
      .WIDTH($bits(dec_bits_t)),
      .DEPTH(OUT_DEPTH)
  ) u_out (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n && !i_out_drop),
      .i_valid(out_push),
      .o_ready(out_ready),
      .i_data (dec_bits_t'{bits: s2_word_r, last: s2_last_r}),
      .o_valid(o_out_valid),
      .i_ready(i_out_ready),
      .o_data (o_out),
      .o_count(out_count)
  );

  // a buffer is free when no check or output read needs it
  always_comb begin
    o_buf_free = '1;
    if (out_pending_r) o_buf_free[out_buf_r] = 1'b0;
    if (scan_active_r || s1_valid_r || s2_valid_r) o_buf_free[scan_buf_r] = 1'b0;
    for (int n = 0; n < N_BUFS; n++) if (es_waiting_r[n] != '0) o_buf_free[n] = 1'b0;
  end

  // queued checks per buffer
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_es_drop) begin
      es_waiting_r <= '0;
    end else begin
      for (int n = 0; n < N_BUFS; n++) begin
        es_waiting_r[n] <= es_waiting_r[n] + 2'(i_es_req && i_es_buf == 2'(n)) -
            2'(es_pop && es_head.buf_idx == 2'(n));
      end
    end
  end

`ifndef SYNTHESIS
  a_out_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_out_drop) out_push |-> out_ready);
  a_es_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_es_drop) i_es_req |-> es_ready);
  a_out_req_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_out_req |-> !out_pending_r && !(scan_out_r && scan_active_r));
  a_no_write_under_scan :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_wr_valid && (scan_active_r || s1_valid_r) |-> i_wr_buf != scan_buf_r);
  a_crc_zero_flag :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) crc_zero == (crc_value == '0));
`endif

endmodule

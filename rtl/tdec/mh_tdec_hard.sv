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
    input  logic      [  OFF_W-1:0] i_wr_off,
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
  localparam int SEG_ADDR_W = $clog2(SEG_MAX);
  localparam int WORD_OFFS = CRC_STEP;
  localparam int WORD_W = $clog2(WORD_OFFS);
  localparam int COUNT_W = WORD_W + 1;
  localparam int BANK_WORDS = SEG_MAX / WORD_OFFS;
  localparam int DEC_DEPTH = N_BUFS * BANK_WORDS;
  localparam int DEC_WIDTH = N_LANES * WORD_OFFS;
  localparam int DEC_ADDR_W = $clog2(DEC_DEPTH);

  // decision buffers, one word per 16 offsets with the sixteen banks side by side
  function automatic logic [DEC_ADDR_W-1:0] buf_base(input logic [1:0] buf_idx);
    return DEC_ADDR_W'(buf_idx) * DEC_ADDR_W'(BANK_WORDS);
  endfunction

  logic [DEC_ADDR_W-1:0] wr_addr;
  logic [ DEC_WIDTH-1:0] wr_data;
  logic [ DEC_WIDTH-1:0] wr_mask;
  logic                  wr_pad;
  logic                  rd_en;
  logic [DEC_ADDR_W-1:0] rd_addr;
  logic [ DEC_WIDTH-1:0] rd_data;

  // The last offset of a bank also writes zeros over the rest of its word, so that every word
  // the scanner reads has been written in full.
  assign wr_pad  = i_wr_off == i_m - 1'b1;
  assign wr_addr = buf_base(i_wr_buf) + DEC_ADDR_W'(i_wr_off[SEG_ADDR_W-1:WORD_W]);

  always_comb begin
    for (int b = 0; b < N_LANES; b++) begin
      for (int n = 0; n < WORD_OFFS; n++) begin
        wr_data[b*WORD_OFFS+n] = (WORD_W'(n) == i_wr_off[WORD_W-1:0]) && i_wr_bits[b];
        wr_mask[b*WORD_OFFS+n] = (WORD_W'(n) == i_wr_off[WORD_W-1:0]) ||
            (wr_pad && WORD_W'(n) > i_wr_off[WORD_W-1:0]);
      end
    end
  end

  mh_ram_1r1w #(
      .WIDTH(DEC_WIDTH),
      .DEPTH(DEC_DEPTH),
      .MASK (1'b1)
  ) u_dec (
      .i_clk  (i_clk),
      .i_we   (i_wr_valid),
      .i_waddr(wr_addr),
      .i_wdata(wr_data),
      .i_wmask(wr_mask),
      .i_re   (rd_en),
      .i_raddr(rd_addr),
      .o_rdata(rd_data)
  );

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
      // the fill level is not needed, a_es_room checks that the queue never overflows
      /* verilator lint_off PINCONNECTEMPTY */
      .o_count()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  // output geometry is held for the whole read, the checks use the decoding block's
  logic                  out_pending_r;
  logic [           1:0] out_buf_r;
  logic [       K_W-1:0] out_k_r;
  logic [     OFF_W-1:0] out_m_r;
  logic                  out_tb_crc_r;
  logic [       K_W-1:0] out_filler_r;

  // scanner
  logic                  scan_active_r;
  logic                  scan_out_r;
  logic [           1:0] scan_buf_r;
  logic [    HALF_W-1:0] scan_half_r;
  logic                  scan_half_step_r;
  logic [     OFF_W-1:0] scan_m_r;
  logic                  scan_tb_crc_r;
  logic [       K_W-1:0] scan_filler_r;
  logic [    LANE_W-1:0] scan_bank_r;
  logic [     OFF_W-1:0] scan_rest_r;
  logic [       K_W-1:0] scan_left_r;
  logic [DEC_ADDR_W-1:0] scan_addr_r;
  logic [DEC_ADDR_W-1:0] scan_first_r;
  logic [   COUNT_W-1:0] scan_count;
  logic                  scan_last;
  logic                  scan_start;
  logic                  scan_start_out;
  logic                  issue;
  logic                  out_room;
  logic [ OUT_CNT_W-1:0] out_count;
  logic                  s1_valid_r;
  logic                  s2_valid_r;
  logic                  crc_done_r;
  logic                  flush_r;
  logic                  abort;

  logic                  scan_idle;

  assign scan_idle = !scan_active_r && !s1_valid_r && !s2_valid_r && !flush_r && !crc_done_r;
  assign scan_start_out = scan_idle && out_pending_r;
  assign scan_start = scan_start_out || (scan_idle && es_valid && !i_es_drop);
  assign es_pop = scan_start && !scan_start_out;
  assign abort = (i_es_drop && !scan_out_r) || (i_out_drop && scan_out_r);

  // the last read of a block can give two output words
  assign out_room = !scan_out_r || (32'(out_count) + 32'(s1_valid_r) + 32'(s2_valid_r) +
                                    32'(scan_last) < OUT_DEPTH);
  assign issue = scan_active_r && out_room;

  // one aligned word of one bank per read, 16 offsets or the rest of the bank
  assign scan_count = (scan_rest_r >= OFF_W'(WORD_OFFS)) ? COUNT_W'(WORD_OFFS) : COUNT_W'(scan_rest_r);
  assign scan_last = scan_left_r <= K_W'(WORD_OFFS);
  assign rd_en = issue;
  assign rd_addr = scan_addr_r;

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
    end else if (issue && scan_last) begin
      scan_active_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (scan_start) begin
      logic [1:0] buf_idx;
      buf_idx = scan_start_out ? out_buf_r : es_head.buf_idx;
      scan_out_r <= scan_start_out;
      scan_buf_r <= buf_idx;
      scan_half_r <= es_head.half;
      scan_half_step_r <= scan_start_out ? out_k_r[3] : i_k[3];
      scan_m_r <= scan_start_out ? out_m_r : i_m;
      scan_tb_crc_r <= scan_start_out ? out_tb_crc_r : i_tb_crc;
      scan_filler_r <= scan_start_out ? out_filler_r : i_filler;
      scan_left_r <= scan_start_out ? out_k_r : i_k;
      scan_rest_r <= scan_start_out ? out_m_r : i_m;
      scan_bank_r <= '0;
      scan_addr_r <= buf_base(buf_idx);
      scan_first_r <= buf_base(buf_idx);
    end else if (issue) begin
      scan_left_r <= scan_left_r - K_W'(scan_count);
      if (scan_rest_r <= OFF_W'(WORD_OFFS)) begin
        scan_bank_r <= scan_bank_r + 1'b1;
        scan_rest_r <= scan_m_r;
        scan_addr_r <= scan_first_r;
      end else begin
        scan_rest_r <= scan_rest_r - OFF_W'(WORD_OFFS);
        scan_addr_r <= scan_addr_r + 1'b1;
      end
    end
  end

  // read data in, sixteen natural-order bits out, across the bank boundaries
  logic [   CRC_STEP-1:0] s2_word_r;
  logic                   s2_last_r;
  logic                   s2_half_r;
  logic [     LANE_W-1:0] s1_bank_r;
  logic [    COUNT_W-1:0] s1_count_r;
  logic                   s1_last_r;
  logic [2*WORD_OFFS-1:0] pack_r;
  logic [     WORD_W-1:0] pack_fill_r;
  logic [        K_W-1:0] out_base_r;
  logic [  WORD_OFFS-1:0] slice;
  logic [2*WORD_OFFS-1:0] merged;
  logic [    COUNT_W-1:0] total;
  logic                   emit;
  logic                   emit_last;
  logic [  WORD_OFFS-1:0] emit_word;
  logic [2*WORD_OFFS-1:0] pack_nxt;
  logic [     WORD_W-1:0] pack_fill_nxt;
  logic                   flush_nxt;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || abort) begin
      s1_valid_r <= 1'b0;
      s2_valid_r <= 1'b0;
      crc_done_r <= 1'b0;
      flush_r <= 1'b0;
    end else begin
      s1_valid_r <= issue;
      s2_valid_r <= emit;
      crc_done_r <= s2_valid_r && s2_last_r;
      flush_r <= flush_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (issue) begin
      s1_bank_r  <= scan_bank_r;
      s1_count_r <= scan_count;
      s1_last_r  <= scan_last;
    end
  end

  // bits of the bank past the count are cleared before the merge
  assign slice  = rd_data[s1_bank_r*WORD_OFFS+:WORD_OFFS] & ~({WORD_OFFS{1'b1}} << s1_count_r);
  assign merged = pack_r | ((2 * WORD_OFFS)'(slice) << pack_fill_r);
  assign total  = COUNT_W'(pack_fill_r) + s1_count_r;

  always_comb begin
    emit = 1'b0;
    emit_last = 1'b0;
    emit_word = pack_r[WORD_OFFS-1:0];
    pack_nxt = pack_r;
    pack_fill_nxt = pack_fill_r;
    flush_nxt = 1'b0;
    if (flush_r) begin
      emit = 1'b1;
      emit_last = 1'b1;
    end else if (s1_valid_r) begin
      emit_word = merged[WORD_OFFS-1:0];
      if (total >= COUNT_W'(WORD_OFFS)) begin
        emit = 1'b1;
        emit_last = s1_last_r && total == COUNT_W'(WORD_OFFS);
        flush_nxt = s1_last_r && total != COUNT_W'(WORD_OFFS);
        pack_nxt = merged >> WORD_OFFS;
        pack_fill_nxt = WORD_W'(total - COUNT_W'(WORD_OFFS));
      end else begin
        emit = s1_last_r;
        emit_last = s1_last_r;
        pack_nxt = merged;
        pack_fill_nxt = WORD_W'(total);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (scan_start) begin
      pack_r <= '0;
      pack_fill_r <= '0;
      out_base_r <= '0;
    end else begin
      pack_r <= pack_nxt;
      pack_fill_r <= pack_fill_nxt;
      if (emit) out_base_r <= out_base_r + K_W'(WORD_OFFS);
    end
  end

  always_ff @(posedge i_clk) begin
    for (int n = 0; n < CRC_STEP; n++) begin
      // fillers lead the block and are read as zero by the transport-block check
      s2_word_r[n] <= emit_word[n] && !(scan_tb_crc_r && (out_base_r + K_W'(n) < scan_filler_r));
    end
    s2_last_r <= emit_last;
    s2_half_r <= emit_last && scan_half_step_r;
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
  a_read_write_apart :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      rd_en && i_wr_valid |-> rd_addr != wr_addr);
  a_flush_alone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) flush_r |-> !s1_valid_r && !scan_active_r);
  a_crc_zero_flag :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) crc_zero == (crc_value == '0));
`endif

endmodule

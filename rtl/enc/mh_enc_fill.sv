module mh_enc_fill
  import mh_pkg::*;
  import mh_crc_pkg::*;
  import mh_enc_pkg::*;
(
    input  logic                            i_clk,
    input  logic                            i_rst_n,
    input  logic                            i_job_valid,
    output logic                            o_job_ready,
    input  enc_fill_job_t                   i_job,
    input  logic          [N_JOB_SLOTS-1:0] i_dead,
    input  logic                            i_beat_avail,
    input  logic          [     SLOT_W-1:0] i_beat_slot,
    output logic                            o_beat_req,
    input  logic                            i_beat_valid,
    input  logic          [ AXI_DATA_W-1:0] i_beat_data,
    input  crc_mats_t                       i_mats_a,
    input  crc_mats_t                       i_mats_b,
    input  logic                            i_buf_ready,
    output logic                            o_wr_en,
    output logic          [  CB_ADDR_W-1:0] o_wr_addr,
    output logic          [  CB_WORD_W-1:0] o_wr_data,
    output logic                            o_blk_valid,
    output enc_blk_t                        o_blk,
    output logic          [N_JOB_SLOTS-1:0] o_busy
);

  localparam int LANE_W = $clog2(AXI_STRB_W);
  localparam int TB_BYTE_W = TB_W - 3;
  localparam int BEATS_W = TB_BYTE_W - LANE_W + 1;
  localparam int CRC_BYTES = CRC_W / 8;

  typedef enum logic [2:0] {
    S_IDLE,
    S_SETUP,
    S_WAIT,
    S_BYTES,
    S_END
  } state_e;

  typedef enum logic [1:0] {
    B_ZERO,
    B_DATA,
    B_TB_CRC,
    B_CB_CRC
  } kind_e;

  state_e                         state_r;
  // the transport block size is taken from the job port when the job starts
  /* verilator lint_off UNUSEDSIGNAL */
  enc_fill_job_t                  job_r;
  /* verilator lint_on UNUSEDSIGNAL */
  logic          [       C_W-1:0] cb_r;
  enc_blk_t                       blk_r;
  logic          [BYTE_IDX_W-1:0] byte_idx_r;
  logic          [BYTE_IDX_W-1:0] filler_end_r;
  logic          [BYTE_IDX_W-1:0] data_end_r;
  logic          [BYTE_IDX_W-1:0] last_byte_r;
  logic          [ TB_BYTE_W-1:0] tb_left_r;
  logic          [           1:0] tb_crc_idx_r;
  logic                           tb_first_r;
  logic                           dead;

  // transport block beats
  logic          [AXI_DATA_W-1:0] beat_r;
  logic                           beat_valid_r;
  logic                           req_inflight_r;
  logic          [   BEATS_W-1:0] beats_left_r;
  logic          [    LANE_W-1:0] lane_r;

  // token stage
  kind_e                          kind;
  logic                           token_ready;
  logic                           advance;
  logic                           in_filler;
  logic                           in_data;

  // write stage
  logic                           s2_valid_r;
  kind_e                          s2_kind_r;
  logic          [           7:0] s2_byte_r;
  logic          [           1:0] s2_crc_idx_r;
  logic          [BYTE_IDX_W-1:0] s2_idx_r;
  logic                           s2_first_r;
  logic                           s2_last_r;
  logic                           s2_tb_first_r;
  logic          [           7:0] s2_byte;
  logic          [           7:0] s2_rev;
  logic          [           7:0] word_lo_r;
  logic          [     CRC_W-1:0] tb_crc;
  logic          [     CRC_W-1:0] cb_crc;
  logic                           multi_cb;

  assign dead = (state_r != S_IDLE) && i_dead[job_r.slot];
  assign multi_cb = (job_r.seg.c > C_W'(1));
  assign o_job_ready = (state_r == S_IDLE);

  // block parameters
  logic [    K_W-1:0] setup_k;
  logic [K_IDX_W-1:0] setup_k_idx;
  logic [    K_W-1:0] setup_rows;
  logic [    K_W-1:0] setup_span;

  always_comb begin
    if (cb_r < job_r.seg.c_minus) begin
      setup_k = job_r.seg.k_minus;
      setup_k_idx = job_r.seg.k_minus_idx;
    end else begin
      setup_k = job_r.seg.k_plus;
      setup_k_idx = job_r.seg.k_plus_idx;
    end
    setup_rows = (setup_k + K_W'(4 + N_COLS - 1)) >> COL_W;
    setup_span = setup_rows << COL_W;
  end

  // token selection
  assign in_filler = byte_idx_r < filler_end_r;
  assign in_data   = byte_idx_r < data_end_r;

  always_comb begin
    if (in_filler) begin
      kind = B_ZERO;
      token_ready = 1'b1;
    end else if (in_data && tb_left_r != '0) begin
      kind = B_DATA;
      token_ready = beat_valid_r;
    end else if (in_data) begin
      kind = B_TB_CRC;
      token_ready = 1'b1;
    end else begin
      kind = B_CB_CRC;
      token_ready = 1'b1;
    end
  end

  assign advance = (state_r == S_BYTES) && token_ready && !dead;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= S_IDLE;
      job_r <= '0;
      cb_r <= '0;
      blk_r <= '0;
      byte_idx_r <= '0;
      filler_end_r <= '0;
      data_end_r <= '0;
      last_byte_r <= '0;
      tb_left_r <= '0;
      tb_crc_idx_r <= '0;
      tb_first_r <= 1'b0;
    end else if (dead) begin
      state_r <= S_IDLE;
    end else begin
      case (state_r)
        S_IDLE: begin
          if (i_job_valid) begin
            state_r <= S_SETUP;
            job_r <= i_job;
            cb_r <= '0;
            tb_left_r <= TB_BYTE_W'(i_job.tb_size >> 3);
            tb_crc_idx_r <= '0;
            tb_first_r <= 1'b1;
          end
        end
        S_SETUP: begin
          state_r <= S_WAIT;
          blk_r.slot <= job_r.slot;
          blk_r.first_cb <= (cb_r == '0);
          blk_r.last_cb <= (cb_r == job_r.seg.c - 1'b1);
          blk_r.k <= setup_k;
          blk_r.k_idx <= setup_k_idx;
          blk_r.rows <= ROW_W'(setup_rows);
          blk_r.nulls <= COL_W'(setup_span - setup_k - K_W'(4));
          blk_r.e <= (cb_r < job_r.seg.n_small) ? job_r.seg.e_small : job_r.seg.e_large;
          blk_r.start_col <= job_r.start_col;
          blk_r.out_addr <= job_r.out_addr;
          byte_idx_r <= '0;
          filler_end_r <= (cb_r == '0) ? BYTE_IDX_W'(job_r.seg.filler >> 3) : '0;
          data_end_r <= BYTE_IDX_W'(setup_k >> 3) - (multi_cb ? BYTE_IDX_W'(CRC_BYTES) : '0);
          last_byte_r <= BYTE_IDX_W'(setup_k >> 3) - 1'b1;
        end
        S_WAIT: begin
          if (i_buf_ready) state_r <= S_BYTES;
        end
        S_BYTES: begin
          if (advance) begin
            byte_idx_r <= byte_idx_r + 1'b1;
            if (byte_idx_r == last_byte_r) state_r <= S_END;
            if (kind == B_DATA) begin
              tb_left_r  <= tb_left_r - 1'b1;
              tb_first_r <= 1'b0;
            end
            if (kind == B_TB_CRC) tb_crc_idx_r <= tb_crc_idx_r + 1'b1;
          end
        end
        S_END: begin
          if (blk_r.last_cb) begin
            state_r <= S_IDLE;
          end else begin
            state_r <= S_SETUP;
            cb_r <= cb_r + 1'b1;
          end
        end
        default: state_r <= S_IDLE;
      endcase
    end
  end

  // beat register, refilled one beat at a time
  assign o_beat_req = (state_r != S_IDLE) && !dead && !beat_valid_r && !req_inflight_r &&
      (beats_left_r != '0) && i_beat_avail && (i_beat_slot == job_r.slot);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      beat_valid_r <= 1'b0;
      req_inflight_r <= 1'b0;
      beats_left_r <= '0;
      lane_r <= '0;
    end else if (state_r == S_IDLE || dead) begin
      beat_valid_r <= 1'b0;
      req_inflight_r <= 1'b0;
      lane_r <= '0;
      beats_left_r <= BEATS_W'((i_job.tb_size + TB_W'(AXI_DATA_W - 1)) >> (LANE_W + 3));
    end else begin
      if (o_beat_req) begin
        req_inflight_r <= 1'b1;
        beats_left_r   <= beats_left_r - 1'b1;
      end
      if (i_beat_valid && req_inflight_r) begin
        req_inflight_r <= 1'b0;
        beat_valid_r <= 1'b1;
        lane_r <= '0;
      end
      if (advance && kind == B_DATA) begin
        lane_r <= lane_r + 1'b1;
        if (lane_r == LANE_W'(AXI_STRB_W - 1)) beat_valid_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_beat_valid && req_inflight_r) beat_r <= i_beat_data;
  end

  // write stage
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s2_valid_r <= 1'b0;
    end else begin
      s2_valid_r <= advance;
    end
  end

  always_ff @(posedge i_clk) begin
    if (advance) begin
      s2_kind_r <= kind;
      s2_byte_r <= beat_r[{lane_r, 3'b000}+:8];
      s2_crc_idx_r <= (kind == B_TB_CRC) ? tb_crc_idx_r : 2'(byte_idx_r - data_end_r);
      s2_idx_r <= byte_idx_r;
      s2_first_r <= (byte_idx_r == '0);
      s2_last_r <= (byte_idx_r == last_byte_r);
      s2_tb_first_r <= tb_first_r;
    end
  end

  always_comb begin
    case (s2_kind_r)
      B_ZERO:   s2_byte = '0;
      B_DATA:   s2_byte = s2_byte_r;
      B_TB_CRC: s2_byte = tb_crc[(CRC_W-8)-8*s2_crc_idx_r+:8];
      default:  s2_byte = cb_crc[(CRC_W-8)-8*s2_crc_idx_r+:8];
    endcase
    // bus bytes carry the first bit in bit 7, the buffer and crc engines in bit 0
    for (int b = 0; b < 8; b++) s2_rev[b] = s2_byte[7-b];
  end

  // the encoder forms crc values and never checks a remainder
  /* verilator lint_off UNUSEDSIGNAL */
  logic tb_crc_zero;
  logic cb_crc_zero;
  /* verilator lint_on UNUSEDSIGNAL */

  mh_crc_engine u_tb_crc (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_mats (i_mats_a),
      .i_clear(s2_valid_r && s2_kind_r == B_DATA && s2_tb_first_r),
      .i_valid(s2_valid_r && s2_kind_r == B_DATA),
      .i_half (1'b1),
      .i_data ({8'd0, s2_rev}),
      .o_crc  (tb_crc),
      .o_zero (tb_crc_zero)
  );

  mh_crc_engine u_cb_crc (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_mats (i_mats_b),
      .i_clear(s2_valid_r && s2_first_r),
      .i_valid(s2_valid_r && s2_kind_r != B_CB_CRC),
      .i_half (1'b1),
      .i_data ({8'd0, s2_rev}),
      .o_crc  (cb_crc),
      .o_zero (cb_crc_zero)
  );

  always_ff @(posedge i_clk) begin
    if (s2_valid_r && !s2_idx_r[0]) word_lo_r <= s2_rev;
  end

  assign o_wr_en = s2_valid_r && (s2_idx_r[0] || s2_last_r);
  assign o_wr_addr = CB_ADDR_W'(s2_idx_r >> 1);
  assign o_wr_data = s2_idx_r[0] ? {s2_rev, word_lo_r} : {8'd0, s2_rev};

  assign o_blk_valid = (state_r == S_END) && !dead;
  assign o_blk = blk_r;

  always_comb begin
    o_busy = '0;
    if (state_r != S_IDLE) o_busy[job_r.slot] = 1'b1;
  end

`ifndef SYNTHESIS
  a_tb_consumed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_blk_valid && blk_r.last_cb |-> tb_left_r == '0 && tb_crc_idx_r == 2'(CRC_BYTES));
  a_crc_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      advance && kind == B_TB_CRC |-> tb_crc_idx_r < 2'(CRC_BYTES));
  a_beat_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_beat_valid && state_r != S_IDLE |-> req_inflight_r);
  a_write_stage_end :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_blk_valid |-> s2_valid_r && s2_last_r);
`endif

endmodule

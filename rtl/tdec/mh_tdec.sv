module mh_tdec
  import mh_pkg::*;
  import mh_crc_pkg::*;
  import mh_tdec_pkg::*;
#(
    // the build sets the engine count here, mh_pkg holds the full-size figure
    /* verilator lint_off VARHIDDEN */
    parameter int N_ENGINES = 16
    /* verilator lint_on VARHIDDEN */
) (
    input  logic                           i_clk,
    input  logic                           i_rst_n,
    input  logic                           i_dec_valid,
    output logic                           o_dec_ready,
    input  cb_hdr_t                        i_dec_hdr,
    input  dec_beat_t                      i_dec,
    input  logic                           i_dec_restart,
    output logic         [    K_IDX_W-1:0] o_qpp_idx,
    input  qpp_t                           i_qpp,
    input  dec_cfg_t                       i_dec_cfg,
    input  crc_mats_t                      i_mats_a,
    input  crc_mats_t                      i_mats_b,
    output logic                           o_bits_valid,
    input  logic                           i_bits_ready,
    output cb_hdr_t                        o_bits_hdr,
    output dec_bits_t                      o_bits,
    output cb_result_t                     o_result,
    output logic                           o_err_valid,
    output logic         [     SLOT_W-1:0] o_err_slot,
    output kill_reason_e                   o_err_reason,
    input  logic                           i_inject_input,
    input  logic                           i_inject_ext,
    input  logic                           i_inject_clear = 1'b0,
    output logic                           o_injected_input,
    output logic                           o_injected_ext,
    input  logic                           i_kill_valid,
    input  logic         [     SLOT_W-1:0] i_kill_slot,
    input  logic         [N_JOB_SLOTS-1:0] i_killed,
    output logic         [N_JOB_SLOTS-1:0] o_busy,
    output logic         [            1:0] o_inbuf_used
);

  localparam int N_LANES = N_ENGINES;
  localparam int SEG_MAX = K_MAX / N_ENGINES;
  localparam int N_WIN_MAX = (SEG_MAX + WIN - 1) / WIN;
  localparam int IN_DEPTH = (SEG_MAX + STEPS_PER_BEAT - 1) / STEPS_PER_BEAT;
  localparam int IN_ADDR_W = $clog2(IN_DEPTH);
  localparam int WD_W = $bits(i_dec_cfg.watchdog);
  localparam int CAP_W = $bits(i_dec_cfg.iter_cap);

  typedef enum logic [1:0] {
    S_IDLE,
    S_QPP,
    S_RUN,
    S_END
  } state_e;

`ifndef SYNTHESIS
  initial begin
    if (N_ENGINES < 1 || N_ENGINES > N_LANES_MAX || (N_ENGINES & (N_ENGINES - 1)) != 0) begin
      $fatal(1, "mh_tdec: N_ENGINES must be a power of two up to 16");
    end
  end
`endif

  // input buffers
  logic    [            1:0]                          in_full;
  cb_hdr_t [            1:0]                          in_hdr;
  logic    [            1:0]                          in_nonzero;
  logic    [            1:0]                          in_killed;
  llr_t    [            1:0][STEPS_PER_BEAT-1:0][2:0] in_tail;
  logic                                               in_dec_buf;
  logic                                               in_release;
  logic                                               in_rd_en;
  logic    [  IN_ADDR_W-1:0]                          in_addr;
  logic    [    N_LANES-1:0][            IN_W:0]      in_word;
  logic    [N_JOB_SLOTS-1:0]                          input_busy;
  logic    [     LANE_W-1:0]                          mask_r;

  mh_tdec_input #(
      .N_LANES (N_LANES),
      .IN_DEPTH(IN_DEPTH)
  ) u_input (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_dec_valid   (i_dec_valid),
      .o_dec_ready   (o_dec_ready),
      .i_dec_hdr     (i_dec_hdr),
      .i_dec         (i_dec),
      .i_dec_restart (i_dec_restart),
      .i_inject      (i_inject_input),
      .i_inject_clear(i_inject_clear),
      .o_injected    (o_injected_input),
      .i_kill_valid  (i_kill_valid),
      .i_kill_slot   (i_kill_slot),
      .i_killed      (i_killed),
      .o_full        (in_full),
      .o_hdr         (in_hdr),
      .o_nonzero     (in_nonzero),
      .o_killed      (in_killed),
      .o_tail        (in_tail),
      .o_dec_buf     (in_dec_buf),
      .i_release     (in_release),
      .i_rd_en       (in_rd_en),
      .i_rd_mask     (mask_r),
      .i_rd_addr     (in_addr),
      .o_word        (in_word),
      .o_busy        (input_busy),
      .o_used        (o_inbuf_used)
  );

  // block setup, overlapped with the decode of the previous block
  state_e                    state_r;
  logic                      setup_buf_r;
  logic                      setup_valid;
  logic                      setup_take;
  logic      [    OFF_W-1:0] setup_m;
  logic      [          2:0] setup_lg;
  logic      [WIN_IDX_W-1:0] setup_n_win;
  qpp_addr_t                 setup_pi0;
  qpp_addr_t                 setup_g0;
  qpp_addr_t                 setup_step;
  sm_vec_t   [  N_TYPES-1:0] setup_tail;

  mh_tdec_setup #(
      .N_LANES(N_LANES)
  ) u_setup (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_blk_valid(in_full[setup_buf_r]),
      .i_blk_hdr  (in_hdr[setup_buf_r]),
      .i_tail     (in_tail[setup_buf_r]),
      .o_qpp_idx  (o_qpp_idx),
      .i_qpp      (i_qpp),
      .o_valid    (setup_valid),
      .i_take     (setup_take),
      .o_m        (setup_m),
      .o_lanes_lg (setup_lg),
      .o_n_win    (setup_n_win),
      .o_pi0      (setup_pi0),
      .o_g0       (setup_g0),
      .o_step     (setup_step),
      .o_tail_beta(setup_tail)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) setup_buf_r <= 1'b0;
    else if (setup_take) setup_buf_r <= ~setup_buf_r;
  end

  // block registers
  cb_hdr_t               hdr_r;
  logic                  nonzero_r;
  logic    [  OFF_W-1:0] m_r;
  logic    [ HALF_W-1:0] last_half_r;
  logic                  early_stop_r;
  logic    [SCALE_W-1:0] scale_r;
  sm_vec_t [N_TYPES-1:0] tail_r;
  logic    [   WD_W-1:0] watchdog_r;
  logic    [   WD_W-1:0] watchdog_limit_r;
  logic                  start;
  logic    [  CAP_W-1:0] cap;

  assign start = (state_r == S_QPP);
  assign cap   = (i_dec_cfg.iter_cap == '0) ? CAP_W'(1) : i_dec_cfg.iter_cap;

  always_ff @(posedge i_clk) begin
    if (start) begin
      hdr_r <= in_hdr[setup_buf_r];
      nonzero_r <= in_nonzero[setup_buf_r];
      m_r <= setup_m;
      mask_r <= LANE_W'((1 << setup_lg) - 1);
      last_half_r <= {cap, 1'b0};
      early_stop_r <= i_dec_cfg.early_stop;
      scale_r <= i_dec_cfg.ext_scale;
      tail_r <= setup_tail;
      watchdog_limit_r <= i_dec_cfg.watchdog;
    end
  end

  // sequencer and datapath
  rd_ctl_t rd;
  fw_ctl_t fw;
  bw_ctl_t bw;
  wr_ctl_t wr;
  wr_ctl_t wr_done;
  logic    [N_LANES-1:0] wr_bits;
  logic    [2:0] buf_free;
  logic    parity_error;
  logic    flush;

  mh_tdec_seq #(
      .N_LANES  (N_LANES),
      .SEG_MAX  (SEG_MAX),
      .N_WIN_MAX(N_WIN_MAX)
  ) u_seq (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_flush    (flush),
      .i_start    (start),
      .i_m        (setup_m),
      .i_mask     (LANE_W'((1 << setup_lg) - 1)),
      .i_n_win    (setup_n_win),
      .i_last_half({cap, 1'b0}),
      .i_pi0      (setup_pi0),
      .i_g0       (setup_g0),
      .i_step     (setup_step),
      .i_dbuf_free(buf_free),
      .o_rd       (rd),
      .o_rd_en    (in_rd_en),
      .o_fw       (fw),
      .o_bw       (bw),
      .o_wr       (wr),
      .i_wr_done  (wr_done)
  );

  mh_tdec_core #(
      .N_LANES  (N_LANES),
      .SEG_MAX  (SEG_MAX),
      .N_WIN_MAX(N_WIN_MAX),
      .IN_DEPTH (IN_DEPTH)
  ) u_core (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_flush       (flush),
      .i_mask        (mask_r),
      .i_scale       (scale_r),
      .i_tail_beta   (tail_r),
      .i_rd          (rd),
      .o_in_addr     (in_addr),
      .i_in          (in_word),
      .i_fw          (fw),
      .i_bw          (bw),
      .i_wr          (wr),
      .o_wr_done     (wr_done),
      .o_wr_bits     (wr_bits),
      .o_parity_error(parity_error),
      .i_inject_ext  (i_inject_ext),
      .i_inject_clear(i_inject_clear),
      .o_injected_ext(o_injected_ext)
  );

  // decisions, checks and output
  logic                   half_done;
  logic                   last_done_r;
  logic      [       1:0] final_buf_r;
  logic      [ CAP_W-1:0] iterations_r;
  logic      [       2:0] es_open_r;
  logic                   stop_pass;
  logic                   all_done;
  logic      [SLOT_W-1:0] blk_slot;
  logic                   kill_hit;
  logic                   setup_killed;
  logic                   timeout;
  logic                   abort;
  logic                   out_active_r;
  logic                   out_result_valid_r;
  logic                   es_req;
  logic                   es_drop;
  logic                   es_done;
  logic      [HALF_W-1:0] es_half;
  logic      [       1:0] es_buf;
  logic                   es_pass;
  logic                   out_req;
  logic                   out_drop;
  logic                   out_valid;
  dec_bits_t              out_word;
  logic                   out_crc_valid;
  logic                   out_crc_pass;

  mh_tdec_hard #(
      .N_LANES(N_LANES),
      .SEG_MAX(SEG_MAX)
  ) u_hard (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_wr_valid     (wr_done.valid),
      .i_wr_buf       (wr_done.dbuf),
      .i_wr_off       (wr_done.addr.off),
      .i_wr_bits      (wr_bits),
      .i_mats_a       (i_mats_a),
      .i_mats_b       (i_mats_b),
      .i_k            (hdr_r.k),
      .i_m            (m_r),
      .i_tb_crc       (hdr_r.c <= C_W'(1)),
      .i_filler       ((hdr_r.cb == '0) ? hdr_r.filler : '0),
      .i_es_req       (es_req),
      .i_es_buf       (wr_done.dbuf),
      .i_es_half      (wr_done.half),
      .i_es_drop      (es_drop),
      .o_es_done      (es_done),
      .o_es_half      (es_half),
      .o_es_buf       (es_buf),
      .o_es_pass      (es_pass),
      .i_out_req      (out_req),
      .i_out_buf      (final_buf_r),
      .i_out_drop     (out_drop),
      .o_out_valid    (out_valid),
      .i_out_ready    (i_bits_ready && (!out_word.last || out_result_valid_r)),
      .o_out          (out_word),
      .o_out_crc_valid(out_crc_valid),
      .o_out_crc_pass (out_crc_pass),
      .o_buf_free     (buf_free)
  );

  // end of the decode: a passing check, or the last half-iteration and every check done

  assign half_done = wr_done.valid && wr_done.half_last;
  assign es_req = half_done && (wr_done.half != last_half_r) && early_stop_r && nonzero_r &&
      (state_r == S_RUN);
  assign stop_pass = (state_r == S_RUN) && es_done && es_pass;
  assign all_done = (state_r == S_RUN) && last_done_r && (es_open_r == '0) && !es_done;
  // hdr_r is loaded at the end of S_QPP, so until then the block's slot is read from its buffer
  assign blk_slot = (state_r == S_QPP) ? in_hdr[setup_buf_r].slot : hdr_r.slot;
  assign kill_hit = i_kill_valid && (state_r != S_IDLE) && (blk_slot == i_kill_slot);
  assign timeout = (state_r == S_RUN || state_r == S_END) && (watchdog_r >= watchdog_limit_r);
  assign abort = kill_hit || timeout || ((state_r == S_RUN) && parity_error);
  assign flush = abort || stop_pass || all_done;
  assign es_drop = flush;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || flush || start) begin
      last_done_r <= 1'b0;
      es_open_r   <= '0;
    end else begin
      if (half_done && wr_done.half == last_half_r) last_done_r <= 1'b1;
      es_open_r <= es_open_r + 3'(es_req) - 3'(es_done);
    end
  end

  always_ff @(posedge i_clk) begin
    if (stop_pass) begin
      final_buf_r  <= es_buf;
      iterations_r <= CAP_W'((es_half + 1'b1) >> 1);
    end else if (half_done && wr_done.half == last_half_r) begin
      final_buf_r  <= wr_done.dbuf;
      iterations_r <= CAP_W'(last_half_r >> 1);
    end
  end

  // block state
  // A kill in the cycle a block is set up marks its buffer one cycle late, so the kill itself
  // must also keep the block from starting.
  assign setup_killed = in_killed[in_dec_buf] ||
      (i_kill_valid && (in_hdr[in_dec_buf].slot == i_kill_slot));
  assign setup_take = (state_r == S_QPP) || ((state_r == S_IDLE) && setup_valid && setup_killed);
  assign out_req = (state_r == S_END) && !out_active_r && !kill_hit && !timeout;
  assign in_release = ((state_r == S_IDLE) && setup_valid && setup_killed) ||
      ((state_r != S_IDLE) && abort) || out_req;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= S_IDLE;
      watchdog_r <= '0;
    end else begin
      if (state_r == S_RUN || state_r == S_END) watchdog_r <= watchdog_r + 1'b1;
      else watchdog_r <= '0;
      if (abort) begin
        state_r <= S_IDLE;
      end else begin
        case (state_r)
          S_IDLE:  if (setup_valid && !setup_killed) state_r <= S_QPP;
          S_QPP:   state_r <= S_RUN;
          S_RUN:   if (stop_pass || all_done) state_r <= S_END;
          S_END:   if (out_req) state_r <= S_IDLE;
          default: state_r <= S_IDLE;
        endcase
      end
    end
  end

  // output of the finished block, overlapped with the decode of the next
  cb_hdr_t             out_hdr_r;
  logic                out_nonzero_r;
  logic    [CAP_W-1:0] out_iterations_r;
  logic                out_crc_ok_r;
  logic                out_last;

  assign out_drop = i_kill_valid && out_active_r && (out_hdr_r.slot == i_kill_slot);
  assign out_last = o_bits_valid && i_bits_ready && out_word.last;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || out_drop) begin
      out_active_r <= 1'b0;
      out_result_valid_r <= 1'b0;
    end else begin
      if (out_req) begin
        out_active_r <= 1'b1;
        out_result_valid_r <= 1'b0;
      end else if (out_last) begin
        out_active_r <= 1'b0;
        out_result_valid_r <= 1'b0;
      end else if (out_crc_valid) begin
        out_result_valid_r <= 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (out_req) begin
      out_hdr_r <= hdr_r;
      out_nonzero_r <= nonzero_r;
      out_iterations_r <= iterations_r;
    end
    if (out_crc_valid) out_crc_ok_r <= out_crc_pass && out_nonzero_r;
  end

  assign o_bits_valid = out_active_r && out_valid && (!out_word.last || out_result_valid_r);
  assign o_bits = out_word;
  assign o_bits_hdr = out_hdr_r;
  assign o_result = '{
          crc_ok: out_crc_ok_r,
          all_zero: !out_nonzero_r,
          iterations: out_iterations_r
      };

  // errors
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) o_err_valid <= 1'b0;
    else o_err_valid <= !kill_hit && (timeout || ((state_r == S_RUN) && parity_error));
  end

  always_ff @(posedge i_clk) begin
    o_err_slot   <= hdr_r.slot;
    o_err_reason <= timeout ? KILL_TIMEOUT : KILL_PARITY;
  end

  always_comb begin
    o_busy = input_busy;
    if (state_r != S_IDLE) o_busy[blk_slot] = 1'b1;
    if (out_active_r) o_busy[out_hdr_r.slot] = 1'b1;
  end

`ifndef SYNTHESIS
  a_bits_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_kill_valid)
      o_bits_valid && !i_bits_ready |=> o_bits_valid && $stable(
      o_bits
  ));
  a_setup_in_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      state_r == S_IDLE |-> setup_buf_r == in_dec_buf);
  a_checks_balanced :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) es_open_r <= 3'(N_SLOTS));
  a_kill_stops_block :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_kill_valid |=> !((state_r != S_IDLE) && (blk_slot == $past(
      i_kill_slot
  ))));
  a_release_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) in_release |-> in_full[in_dec_buf]);

  // sequencer-to-core order, with the forward step delayed to the core's metric write
  fw_ctl_t                        order_fw_r;
  logic                           order_known_r;
  logic                           order_prologue_r;
  logic    [N_SLOTS-1:0][WIN-1:0] order_written_r;
  logic    [N_TYPES-1:0]          order_handoff_r;
  logic                           order_clean;

  assign order_clean = order_fw_r.valid && (order_known_r || order_fw_r.first) &&
      (mask_r == '0 || order_prologue_r || order_fw_r.pro_first);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || flush) order_fw_r.valid <= 1'b0;
    else order_fw_r <= fw;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || flush) begin
      order_known_r <= 1'b0;
      order_prologue_r <= 1'b0;
      order_written_r <= '0;
      order_handoff_r <= '0;
    end else begin
      if (order_fw_r.valid && order_fw_r.first) order_known_r <= 1'b1;
      if (order_fw_r.valid && order_fw_r.pro_first) order_prologue_r <= 1'b1;
      if (order_clean) order_written_r[order_fw_r.slot][order_fw_r.pos] <= 1'b1;
      if (order_clean && order_fw_r.handoff) order_handoff_r[order_fw_r.interleaved] <= 1'b1;
    end
  end

  a_order_slots :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (!rd.valid || rd.slot < 2'(N_SLOTS)) && (!fw.valid || fw.slot < 2'(N_SLOTS)) &&
      (!bw.valid || bw.slot < 2'(N_SLOTS)) && bw.trained_slot < 2'(N_SLOTS));
  a_order_forward_first :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      bw.valid |-> bw.slot < 2'(N_SLOTS) && order_written_r[bw.slot][bw.pos]);
  a_order_handoff_first :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      order_fw_r.valid && order_fw_r.pro_first && !order_fw_r.first_iter && mask_r != '0
      |-> order_handoff_r[order_fw_r.interleaved]);
  a_order_idle_in_reset :
  assert property (@(posedge i_clk) !i_rst_n |=> !bw.valid);
`endif

endmodule

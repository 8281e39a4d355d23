module mh_tdec
  import mh_pkg::*;
  import mh_crc_pkg::*;
  import mh_tdec_pkg::*;
#(
    // the build sets the engine count here, mh_pkg holds the full-size figure
    /* verilator lint_off VARHIDDEN */
    parameter int N_ENGINES = 1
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
    output logic                           o_injected_input,
    output logic                           o_injected_ext,
    input  logic                           i_kill_valid,
    input  logic         [     SLOT_W-1:0] i_kill_slot,
    output logic         [N_JOB_SLOTS-1:0] o_busy
);

  localparam int WD_W = $bits(i_dec_cfg.watchdog);
  localparam int CAP_W = $bits(i_dec_cfg.iter_cap);
  localparam int WIN_OUT_MAX = N_SLOTS_WBUF - 1;
  localparam int WIN_OUT_W = $clog2(N_SLOTS_WBUF + 1);
  localparam int TAIL_CNT_W = 2;

  typedef enum logic [2:0] {
    S_IDLE,
    S_QPP,
    S_SEED,
    S_TAIL_READ,
    S_TAIL,
    S_RUN,
    S_OUT_WAIT,
    S_OUT
  } state_e;

  // block control
  state_e                              state_r;
  cb_hdr_t                             hdr_r;
  logic                                nonzero_r;
  qpp_t                                qpp_r;
  logic      [           K_W-1:0]      g0_r;
  logic      [           K_W-1:0]      g_step_r;
  logic      [        HALF_W-1:0]      last_half_r;
  logic      [    TAIL_CNT_W-1:0]      tail_cnt_r;
  llr_t      [STEPS_PER_BEAT-1:0][2:0] tail_r;
  sm_vec_t   [       N_TYPES-1:0]      beta_tail_r;
  logic      [          WD_W-1:0]      watchdog_r;
  logic                                final_buf_r;
  logic      [         CAP_W-1:0]      iterations_r;
  logic                                result_valid_r;
  logic                                crc_ok_r;

  // forward issue
  logic                                fwd_active_r;
  logic      [        HALF_W-1:0]      half_r;
  logic      [           K_W-1:0]      t_r;
  logic      [           K_W-1:0]      pi_r;
  logic      [           K_W-1:0]      g_r;
  logic      [     WIN_OUT_W-1:0]      win_out_r;
  logic      [           K_W-1:0]      sys_index;
  logic                                flag_ok;
  logic                                credit_ok;
  logic                                issue;
  logic                                half_start;
  logic                                first_half_start;
  logic                                early_stop;

  // half-iteration bookkeeping
  logic      [        HALF_W-1:0]      halves_done_r;
  logic      [        HALF_W-1:0]      scans_done_r;
  logic                                scan_req_r;
  logic      [        HALF_W-1:0]      scan_req_half_r;
  logic      [        HALF_W-1:0]      scan_half_r;
  logic                                scan_run_r;

  // per-offset written flags of the two most recent half-iterations
  logic      [         K_MAX-1:0]      written_r        [2];

  // datapath
  logic                                blk_valid;
  cb_hdr_t                             blk_hdr;
  logic                                blk_nonzero;
  logic                                blk_killed;
  logic                                blk_release;
  logic                                rd_en;
  logic      [     IN_ADDR_W-1:0]      sys_addr;
  logic      [     IN_ADDR_W-1:0]      par_addr;
  logic      [         SYS_W-1:0]      sys_word;
  logic      [         PAR_W-1:0]      par_word;
  logic                                sys_bad;
  logic                                par_bad;
  logic      [   N_JOB_SLOTS-1:0]      input_busy;
  logic                                flush;
  logic                                wr_valid;
  wr_t                                 wr;
  logic                                win_done;
  logic                                scan_busy;
  logic                                scan_done;
  logic                                scan_pass;
  logic                                scan_start;
  logic                                scan_out;
  logic                                scan_buf;
  logic                                out_valid;
  dec_bits_t                           out_word;
  logic                                kill_hit;
  logic                                parity_error;
  logic                                timeout;
  logic                                stop_pass;
  logic                                all_done;

`ifndef SYNTHESIS
  initial begin
    if (N_ENGINES != 1) $fatal(1, "mh_tdec: only N_ENGINES = 1 is built");
  end
`endif

  function automatic logic [K_W-1:0] mod_add(input logic [K_W-1:0] a, input logic [K_W-1:0] b,
                                             input logic [K_W-1:0] k);
    logic [K_W:0] sum;
    logic [K_W:0] wrapped;
    sum = {1'b0, a} + {1'b0, b};
    wrapped = sum - {1'b0, k};
    return wrapped[K_W] ? sum[K_W-1:0] : wrapped[K_W-1:0];
  endfunction

  mh_tdec_input u_input (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_dec_valid  (i_dec_valid),
      .o_dec_ready  (o_dec_ready),
      .i_dec_hdr    (i_dec_hdr),
      .i_dec        (i_dec),
      .i_dec_restart(i_dec_restart),
      .i_inject     (i_inject_input),
      .o_injected   (o_injected_input),
      .i_kill_valid (i_kill_valid),
      .i_kill_slot  (i_kill_slot),
      .o_blk_valid  (blk_valid),
      .o_blk_hdr    (blk_hdr),
      .o_blk_nonzero(blk_nonzero),
      .o_blk_killed (blk_killed),
      .i_blk_release(blk_release),
      .i_rd_en      (rd_en),
      .i_sys_addr   (sys_addr),
      .i_par_addr   (par_addr),
      .o_sys        (sys_word),
      .o_par        (par_word),
      .o_sys_bad    (sys_bad),
      .o_par_bad    (par_bad),
      .o_busy       (input_busy)
  );

  assign o_qpp_idx = hdr_r.k_idx;
  assign early_stop = i_dec_cfg.early_stop;

  // forward issue, one trellis step per cycle
  assign sys_index = half_r[0] ? pi_r : t_r;
  assign flag_ok = (half_r == '0) || written_r[~half_r[0]][sys_index];
  assign credit_ok = (t_r[WIN_W-1:0] != '0) || (win_out_r < WIN_OUT_W'(WIN_OUT_MAX));
  assign issue = (state_r == S_RUN) && fwd_active_r && flag_ok && credit_ok;

  assign rd_en = issue || (state_r == S_SEED);
  assign sys_addr = (state_r == S_SEED) ? IN_ADDR_W'(hdr_r.k >> 2) : IN_ADDR_W'(sys_index >> 2);
  assign par_addr = (state_r == S_SEED) ? IN_ADDR_W'(hdr_r.k >> 2) : IN_ADDR_W'(t_r >> 2);

  assign first_half_start = (state_r == S_TAIL) && (tail_cnt_r == TAIL_CNT_W'(TAIL_STEPS - 1));
  assign half_start = first_half_start ||
      ((state_r == S_RUN) && !fwd_active_r && (half_r < last_half_r) && !stop_pass &&
       (!early_stop || scans_done_r >= half_r));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || flush) begin
      fwd_active_r <= 1'b0;
      win_out_r <= '0;
    end else begin
      if (half_start) fwd_active_r <= 1'b1;
      else if (issue && t_r == hdr_r.k - 1'b1) fwd_active_r <= 1'b0;
      case ({
        issue && t_r[WIN_W-1:0] == '0, win_done
      })
        2'b10:   win_out_r <= win_out_r + 1'b1;
        2'b01:   win_out_r <= win_out_r - 1'b1;
        default: ;
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    if (half_start) begin
      half_r <= first_half_start ? '0 : half_r + 1'b1;
      t_r <= '0;
      pi_r <= '0;
      g_r <= g0_r;
    end else if (issue) begin
      t_r  <= t_r + 1'b1;
      pi_r <= mod_add(pi_r, g_r, hdr_r.k);
      g_r  <= mod_add(g_r, g_step_r, hdr_r.k);
    end
  end

  // written flags, the new half clears the set of the half two back
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      written_r[0] <= '0;
      written_r[1] <= '0;
    end else begin
      if (first_half_start) begin
        written_r[0] <= '0;
        written_r[1] <= '0;
      end else if (half_start) written_r[~half_r[0]] <= '0;
      if (wr_valid) written_r[wr.half.parity][wr.addr] <= 1'b1;
    end
  end

  // read stage
  typedef struct packed {
    logic [1:0] sys_lane;
    logic [1:0] par_lane;
    logic use_ext;
    logic [K_W-1:0] addr;
    logic [WIN_IDX_W-1:0] win;
    logic [WIN_W-1:0] pos;
    logic first;
    logic win_last;
    logic half_last;
    half_info_t half;
  } fetch_t;

  logic             f1_valid_r;
  fetch_t           f1_r;
  logic             f2_valid_r;
  step_t            f2_r;
  logic   [EXT_W:0] ext_rdata;
  llr_t             sys_llr;
  llr_t             par_llr;
  ext_t             apriori;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || flush) f1_valid_r <= 1'b0;
    else f1_valid_r <= issue;
  end

  always_ff @(posedge i_clk) begin
    f1_r <= '{
        sys_lane: sys_index[1:0],
        par_lane: t_r[1:0],
        use_ext: half_r != '0,
        addr: sys_index,
        win: t_r[K_W-1:WIN_W],
        pos: t_r[WIN_W-1:0],
        first: t_r == '0,
        win_last: (t_r[WIN_W-1:0] == '1) || (t_r == hdr_r.k - 1'b1),
        half_last: t_r == hdr_r.k - 1'b1,
        half: '{interleaved: half_r[0], first_iter: half_r < 2, parity: half_r[0]}
    };
  end

  assign sys_llr = sys_word[f1_r.sys_lane*LLR_W+:LLR_W];
  assign par_llr = f1_r.half.interleaved ? par_word[(2*f1_r.par_lane+1)*LLR_W+:LLR_W] :
      par_word[2*f1_r.par_lane*LLR_W+:LLR_W];
  assign apriori = f1_r.use_ext ? ext_rdata[EXT_W-1:0] : '0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || flush) f2_valid_r <= 1'b0;
    else f2_valid_r <= f1_valid_r;
  end

  always_ff @(posedge i_clk) begin
    f2_r <= '{
        sys_apriori: SUM_W'(sys_llr) + SUM_W'(apriori),
        parity: par_llr,
        addr: f1_r.addr,
        win: f1_r.win,
        pos: f1_r.pos,
        first: f1_r.first,
        win_last: f1_r.win_last,
        half_last: f1_r.half_last,
        half: f1_r.half
    };
  end

  mh_tdec_siso u_siso (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_flush     (flush),
      .i_step_valid(f2_valid_r),
      .i_step      (f2_r),
      .i_beta_tail (beta_tail_r),
      .i_scale     (i_dec_cfg.ext_scale),
      .o_win_done  (win_done),
      .o_wr_valid  (wr_valid),
      .o_wr        (wr)
  );

  // extrinsic memory with parity
  logic inject_ext_r;
  logic ext_bad;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) inject_ext_r <= 1'b0;
    else if (i_inject_ext) inject_ext_r <= 1'b1;
    else if (wr_valid) inject_ext_r <= 1'b0;
  end

  assign o_injected_ext = wr_valid && inject_ext_r;

  mh_ram_1r1w #(
      .WIDTH(EXT_W + 1),
      .DEPTH(K_MAX)
  ) u_ext (
      .i_clk  (i_clk),
      .i_we   (wr_valid),
      .i_waddr(wr.addr),
      .i_wdata({(^wr.ext) ^ inject_ext_r, wr.ext}),
      .i_re   (issue && half_r != '0),
      .i_raddr(sys_index),
      .o_rdata(ext_rdata)
  );

  assign ext_bad = ^ext_rdata;
  assign parity_error = f1_valid_r && (sys_bad || par_bad || (f1_r.use_ext && ext_bad));

  // hard decisions and crc
  mh_tdec_hard u_hard (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_flush         (flush && state_r == S_OUT),
      .i_wr_valid      (wr_valid),
      .i_wr_buf        (wr.half.parity),
      .i_wr_addr       (wr.addr),
      .i_wr_bit        (wr.hard),
      .i_mats          (hdr_r.c > C_W'(1) ? i_mats_b : i_mats_a),
      .i_scan_start    (scan_start),
      .i_scan_buf      (scan_buf),
      .i_scan_out      (scan_out),
      .i_scan_words    ((HARD_ADDR_W + 1)'((hdr_r.k + K_W'(HARD_BANKS - 1)) >> 4)),
      .i_scan_half_last(hdr_r.k[3]),
      .o_scan_busy     (scan_busy),
      .o_scan_done     (scan_done),
      .o_scan_pass     (scan_pass),
      .o_out_valid     (out_valid),
      .i_out_ready     (i_bits_ready && (!out_word.last || result_valid_r)),
      .o_out           (out_word)
  );

  // early stop scans of finished halves, and the final scan that also drives the output
  assign scan_start = !scan_busy && (((state_r == S_RUN) && scan_req_r) || (state_r == S_OUT_WAIT));
  assign scan_out = (state_r == S_OUT_WAIT);
  assign scan_buf = (state_r == S_OUT_WAIT) ? final_buf_r : scan_req_half_r[0];
  assign stop_pass = (state_r == S_RUN) && scan_run_r && scan_done && scan_pass && nonzero_r;
  assign all_done = (state_r == S_RUN) && (halves_done_r == last_half_r + 1'b1);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || state_r == S_IDLE) begin
      halves_done_r <= '0;
      scans_done_r <= '0;
      scan_req_r <= 1'b0;
      scan_run_r <= 1'b0;
    end else begin
      if (wr_valid && wr.half_last) halves_done_r <= halves_done_r + 1'b1;
      if (wr_valid && wr.half_last && early_stop && halves_done_r != last_half_r) begin
        scan_req_r <= 1'b1;
        scan_req_half_r <= halves_done_r;
      end else if (scan_start) begin
        scan_req_r <= 1'b0;
      end
      if (scan_start && state_r == S_RUN) begin
        scan_run_r  <= 1'b1;
        scan_half_r <= scan_req_half_r;
      end else if (scan_done) begin
        scan_run_r <= 1'b0;
        if (scan_run_r) scans_done_r <= scan_half_r + 1'b1;
      end
    end
  end

  // errors and kill
  assign kill_hit = i_kill_valid && (state_r != S_IDLE) && (hdr_r.slot == i_kill_slot);
  assign timeout = (state_r != S_IDLE) && (watchdog_r >= i_dec_cfg.watchdog);
  assign flush = kill_hit || parity_error || timeout || stop_pass || all_done ||
      (state_r == S_TAIL_READ && (sys_bad || par_bad));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_err_valid <= 1'b0;
    end else begin
      o_err_valid <= !kill_hit && (timeout || parity_error ||
                                   (state_r == S_TAIL_READ && (sys_bad || par_bad)));
    end
  end

  always_ff @(posedge i_clk) begin
    o_err_slot   <= hdr_r.slot;
    o_err_reason <= timeout ? KILL_TIMEOUT : KILL_PARITY;
  end

  // block state machine
  logic abort;
  logic out_last;

  assign abort = kill_hit || timeout || parity_error ||
      (state_r == S_TAIL_READ && (sys_bad || par_bad));
  assign out_last = o_bits_valid && i_bits_ready && out_word.last;
  assign blk_release = ((state_r == S_IDLE) && blk_valid && blk_killed) ||
      ((state_r != S_IDLE) && (abort || out_last));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= S_IDLE;
      tail_cnt_r <= '0;
      watchdog_r <= '0;
      result_valid_r <= 1'b0;
    end else begin
      if (state_r == S_IDLE) watchdog_r <= '0;
      else watchdog_r <= watchdog_r + 1'b1;
      if (abort) begin
        state_r <= S_IDLE;
        result_valid_r <= 1'b0;
      end else begin
        case (state_r)
          S_IDLE: if (blk_valid && !blk_killed) state_r <= S_QPP;
          S_QPP: state_r <= S_SEED;
          S_SEED: state_r <= S_TAIL_READ;
          S_TAIL_READ: begin
            state_r <= S_TAIL;
            tail_cnt_r <= '0;
          end
          S_TAIL: begin
            tail_cnt_r <= tail_cnt_r + 1'b1;
            if (first_half_start) state_r <= S_RUN;
          end
          S_RUN: if (stop_pass || all_done) state_r <= S_OUT_WAIT;
          S_OUT_WAIT: if (scan_start) state_r <= S_OUT;
          S_OUT: begin
            if (scan_done) result_valid_r <= 1'b1;
            if (out_last) begin
              state_r <= S_IDLE;
              result_valid_r <= 1'b0;
            end
          end
          default: state_r <= S_IDLE;
        endcase
      end
    end
  end

  // block setup, qpp seeds and tail metrics
  always_ff @(posedge i_clk) begin
    case (state_r)
      S_IDLE: begin
        hdr_r <= blk_hdr;
        nonzero_r <= blk_nonzero;
        last_half_r <= HALF_W'({(i_dec_cfg.iter_cap == '0) ? CAP_W'(1) : i_dec_cfg.iter_cap, 1'b0}) -
            1'b1;
      end
      S_QPP:   qpp_r <= i_qpp;
      S_SEED: begin
        g0_r <= mod_add(qpp_r.f1, qpp_r.f2, hdr_r.k);
        g_step_r <= mod_add(qpp_r.f2, qpp_r.f2, hdr_r.k);
      end
      S_TAIL_READ: begin
        for (int j = 0; j < STEPS_PER_BEAT; j++) begin
          tail_r[j][0] <= sys_word[j*LLR_W+:LLR_W];
          tail_r[j][1] <= par_word[2*j*LLR_W+:LLR_W];
          tail_r[j][2] <= par_word[(2*j+1)*LLR_W+:LLR_W];
        end
        beta_tail_r <= {sm_start(), sm_start()};
      end
      S_TAIL: begin
        // steps K+2, K+1 and K; the second encoder's tail sits two steps later
        for (int e = 0; e < N_TYPES; e++) begin
          case (tail_cnt_r)
            2'd0:
            beta_tail_r[e] <= tail_backward(beta_tail_r[e], tail_r[2*e+1][1], tail_r[2*e+1][2]);
            2'd1: beta_tail_r[e] <= tail_backward(beta_tail_r[e], tail_r[2*e][2], tail_r[2*e+1][0]);
            default:
            beta_tail_r[e] <= tail_backward(beta_tail_r[e], tail_r[2*e][0], tail_r[2*e][1]);
          endcase
        end
      end
      default: ;
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (stop_pass) begin
      final_buf_r  <= scan_half_r[0];
      iterations_r <= CAP_W'(scan_half_r[HALF_W-1:1]) + 1'b1;
    end else if (all_done) begin
      final_buf_r  <= last_half_r[0];
      iterations_r <= CAP_W'(last_half_r[HALF_W-1:1]) + 1'b1;
    end
    if (state_r == S_OUT && scan_done) crc_ok_r <= scan_pass && nonzero_r;
  end

  // output
  assign o_bits_valid = (state_r == S_OUT) && out_valid && (!out_word.last || result_valid_r);
  assign o_bits = out_word;
  assign o_bits_hdr = hdr_r;
  assign o_result = '{crc_ok: crc_ok_r, all_zero: !nonzero_r, iterations: iterations_r};

  always_comb begin
    o_busy = input_busy;
    if (state_r != S_IDLE) o_busy[hdr_r.slot] = 1'b1;
  end

`ifndef SYNTHESIS
  // every trellis index is written exactly once per half-iteration
  logic [K_W-1:0] half_writes_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || flush) half_writes_r <= '0;
    else if (wr_valid) half_writes_r <= wr.half_last ? '0 : half_writes_r + 1'b1;
  end

  a_writes_per_half :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      wr_valid && wr.half_last |-> half_writes_r == hdr_r.k - 1'b1);
  a_bits_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_kill_valid)
      o_bits_valid && !i_bits_ready |=> o_bits_valid && $stable(
      o_bits
  ));
  a_window_credit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) win_out_r <= WIN_OUT_W'(N_SLOTS_WBUF));
  a_one_write_per_offset :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      wr_valid |-> !written_r[wr.half.parity][wr.addr]);
  a_read_after_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      issue && half_r != '0 |-> written_r[~half_r[0]][sys_index]);
  a_step_in_block :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) issue |-> t_r < hdr_r.k && pi_r < hdr_r.k);
  a_scan_before_reuse :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      half_start && !first_half_start && early_stop |-> !(scan_run_r && scan_half_r + 1'b1 == half_r));
`endif

endmodule

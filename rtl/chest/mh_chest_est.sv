module mh_chest_est
  import mh_pkg::*;
  import mh_chest_pkg::*;
  import mh_chest_table_pkg::*;
(
    input  logic                            i_clk,
    input  logic                            i_rst_n,
    input  logic                            i_start,
    input  logic        [        CAR_W-1:0] i_carrier,
    input  logic        [         SF_W-1:0] i_subframe,
    input  logic        [         RB_W-1:0] i_rb_start,
    input  logic        [         RB_W-1:0] i_num_rb,
    input  logic        [         ZC_W-1:0] i_root,
    input  logic        [        NCS_W-1:0] i_cyclic_shift,
    input  logic                            i_abort,
    output logic                            o_rd_valid,
    output logic        [        CAR_W-1:0] o_rd_carrier,
    output logic        [ STORE_ADDR_W-1:0] o_rd_addr,
    output logic        [SYMBOL_SLOT_W-1:0] o_rd_slot,
    output logic        [         SF_W-1:0] o_rd_subframe,
    input  logic                            i_rd_grant,
    input  logic                            i_rd_data_valid,
    input  logic        [       WORD_W-1:0] i_rd_data,
    input  logic                            i_rd_tag_ok,
    output logic                            o_cb_we,
    output logic                            o_cb_ref,
    output logic        [    CB_ADDR_W-1:0] o_cb_addr,
    output logic        [         CB_W-1:0] o_cb_data,
    output logic                            o_done,
    output logic        [       NVAR_W-1:0] o_noise_var,
    output logic        [       NVAR_W-1:0] o_noise_eq,
    output logic signed [             15:0] o_timing,
    output logic                            o_late,
    output logic                            o_active
);

  localparam int ZC_LATENCY = 6;
  localparam int LS_W = 18;
  localparam int TAPS = 5;
  localparam int CENTER = 2;
  localparam int SUM_W = LS_W + 3;
  localparam int SCALE_W = 16;
  localparam int ERR_W = 16;
  localparam int NV_ACC_W = 40;
  localparam int NV_LZ_W = 6;
  localparam int CORR_IN_W = 14;
  localparam int CORR_W = 42;
  localparam int CORDIC_W = 24;
  localparam int CORDIC_STEPS = 16;
  localparam int TURN_W = 16;
  localparam int SQ_W = 2 * ERR_W;
  localparam int NV_PROD_W = 2 * NV_MANT_W;

  typedef struct packed {
    logic valid;
    logic [SYM_W-1:0] ordinal;
    logic [SC_W-1:0] index;
    logic last_job;
    logic signed [LS_W-1:0] h_re;
    logic signed [LS_W-1:0] h_im;
  } tap_t;

  typedef struct packed {
    logic ordinal;
    logic [SC_W-1:0] index;
    logic last_job;
  } est_tag_t;

  typedef enum logic [3:0] {
    F_IDLE,
    F_RUN,
    F_NORM,
    F_ALIGN,
    F_SCALE,
    F_SHIFT,
    F_ROUND,
    F_CORDIC,
    F_DONE
  } fin_state_e;

  logic y_valid;
  chest_y_t y;
  logic reader_late;
  logic reader_active;
  logic flush;
  logic zc_valid;
  logic signed [SINE_W-1:0] zc_re;
  logic signed [SINE_W-1:0] zc_im;

  logic [ZC_LATENCY-1:0] yd_valid_r;
  chest_y_t yd_r[ZC_LATENCY];

  // least squares
  logic e1_valid_r;
  logic [SYM_W-1:0] e1_ordinal_r;
  logic [SC_W-1:0] e1_index_r;
  logic e1_first_r;
  logic e1_last_r;
  logic signed [RE_W+SINE_W-1:0] ls_rr_r;
  logic signed [RE_W+SINE_W-1:0] ls_ii_r;
  logic signed [RE_W+SINE_W-1:0] ls_ir_r;
  logic signed [RE_W+SINE_W-1:0] ls_ri_r;
  logic signed [RE_W+SINE_W:0] ls_sum_re;
  logic signed [RE_W+SINE_W:0] ls_sum_im;
  logic e2_valid_r;
  logic [SYM_W-1:0] e2_ordinal_r;
  logic [SC_W-1:0] e2_index_r;
  logic e2_first_r;
  logic e2_last_r;
  logic signed [LS_W-1:0] ls_re_r;
  logic signed [LS_W-1:0] ls_im_r;

  // smoothing window
  tap_t taps_r[TAPS];
  logic [1:0] drain_r;
  logic shift;
  logic shift_r;
  logic [TAPS-1:0] tap_mask;
  logic sa_valid_r;
  est_tag_t sa_tag_r;
  logic signed [LS_W:0] sa_low_re_r;
  logic signed [LS_W:0] sa_low_im_r;
  logic signed [LS_W:0] sa_high_re_r;
  logic signed [LS_W:0] sa_high_im_r;
  logic signed [LS_W-1:0] sa_center_re_r;
  logic signed [LS_W-1:0] sa_center_im_r;
  logic [2:0] sa_count_r;
  logic sb_valid_r;
  est_tag_t sb_tag_r;
  logic signed [SUM_W-1:0] sb_sum_re_r;
  logic signed [SUM_W-1:0] sb_sum_im_r;
  logic [SCALE_W-1:0] sb_scale_r;
  logic signed [LS_W-1:0] sb_ls_re_r;
  logic signed [LS_W-1:0] sb_ls_im_r;
  logic sc_valid_r;
  est_tag_t sc_tag_r;
  logic signed [SUM_W+SCALE_W:0] sc_prod_re_r;
  logic signed [SUM_W+SCALE_W:0] sc_prod_im_r;
  logic signed [LS_W-1:0] sc_ls_re_r;
  logic signed [LS_W-1:0] sc_ls_im_r;
  logic signed [SUM_W+SCALE_W:0] smooth_re;
  logic signed [SUM_W+SCALE_W:0] smooth_im;
  logic sd_valid_r;
  logic sd_last_r;
  logic signed [LS_W:0] sd_smooth_re_r;
  logic signed [LS_W:0] sd_smooth_im_r;
  logic signed [LS_W-1:0] sd_ls_re_r;
  logic signed [LS_W-1:0] sd_ls_im_r;
  logic se_valid_r;
  logic se_last_r;
  logic signed [ERR_W-1:0] se_err_re_r;
  logic signed [ERR_W-1:0] se_err_im_r;
  logic sf_valid_r;
  logic sf_last_r;
  logic [SQ_W-1:0] sf_sq_re_r;
  logic [SQ_W-1:0] sf_sq_im_r;
  logic sg_valid_r;
  logic sg_last_r;
  logic [SQ_W-4:0] sg_energy_r;
  logic [NV_ACC_W-1:0] nv_acc_r;

  // phase slope
  logic prev_valid_r;
  logic [SYM_W-1:0] prev_ordinal_r;
  logic signed [CORR_IN_W-1:0] prev_re_r;
  logic signed [CORR_IN_W-1:0] prev_im_r;
  logic signed [CORR_IN_W-1:0] cur_re;
  logic signed [CORR_IN_W-1:0] cur_im;
  logic t1_valid_r;
  logic signed [2*CORR_IN_W-1:0] t1_rr_r;
  logic signed [2*CORR_IN_W-1:0] t1_ii_r;
  logic signed [2*CORR_IN_W-1:0] t1_ir_r;
  logic signed [2*CORR_IN_W-1:0] t1_ri_r;
  logic t2_valid_r;
  logic signed [2*CORR_IN_W:0] t2_re_r;
  logic signed [2*CORR_IN_W:0] t2_im_r;
  logic signed [CORR_W-1:0] corr_re_r;
  logic signed [CORR_W-1:0] corr_im_r;

  // finishing
  fin_state_e fin_r;
  logic [NV_LZ_W-1:0] nv_lz_r;
  logic [NV_LZ_W-1:0] corr_lz_r;
  logic [NV_MANT_W-1:0] nv_top_r;
  logic [NV_PROD_W-1:0] nv_prod_r;
  logic [NV_PROD_W:0] nv_shifted_r;
  logic [NV_PROD_W:0] eq_shifted_r;
  logic [NV_LZ_W:0] nv_rshift_r;
  logic signed [CORDIC_W-1:0] x_r;
  logic signed [CORDIC_W-1:0] y_r;
  logic [TURN_W-1:0] z_r;
  logic [3:0] step_r;
  // only the leading bits of the normalized sum are used
  /* verilator lint_off UNUSEDSIGNAL */
  logic [NV_ACC_W-1:0] nv_normal;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [CORR_W-1:0] corr_mag;
  logic [NV_LZ_W-1:0] corr_shift;
  logic signed [TURN_W:0] timing_wide;

  function automatic logic [NV_LZ_W-1:0] lead_zeros(input logic [CORR_W-1:0] value);
    logic [NV_LZ_W-1:0] count;
    count = NV_LZ_W'(CORR_W);
    for (int i = 0; i < CORR_W; i++) begin
      if (value[i]) count = NV_LZ_W'(CORR_W - 1 - i);
    end
    return count;
  endfunction

  function automatic logic [TURN_W-1:0] arctan(input logic [3:0] step);
    logic [TURN_W-1:0] angle;
    case (step)
      4'd0: angle = 16'd8192;
      4'd1: angle = 16'd4836;
      4'd2: angle = 16'd2555;
      4'd3: angle = 16'd1297;
      4'd4: angle = 16'd651;
      4'd5: angle = 16'd326;
      4'd6: angle = 16'd163;
      4'd7: angle = 16'd81;
      4'd8: angle = 16'd41;
      4'd9: angle = 16'd20;
      4'd10: angle = 16'd10;
      4'd11: angle = 16'd5;
      4'd12: angle = 16'd3;
      4'd13: angle = 16'd1;
      4'd14: angle = 16'd1;
      default: angle = 16'd0;
    endcase
    return angle;
  endfunction

  function automatic logic signed [CORR_IN_W-1:0] to_corr(input logic signed [LS_W-1:0] value);
    logic signed [LS_W-5:0] scaled;
    scaled = (LS_W - 4)'(value >>> 4);
    return scaled;
  endfunction

  function automatic logic signed [ERR_W-1:0] clip_err(input logic signed [LS_W+1:0] value);
    logic signed [ERR_W-1:0] result;
    if (value > (LS_W + 2)'(2 ** (ERR_W - 1) - 1)) result = ERR_W'(2 ** (ERR_W - 1) - 1);
    else if (value < -(LS_W + 2)'(2 ** (ERR_W - 1) - 1)) result = -ERR_W'(2 ** (ERR_W - 1) - 1);
    else result = ERR_W'(value);
    return result;
  endfunction

  function automatic logic [H_W-1:0] clip_h(input logic signed [SUM_W+SCALE_W:0] value);
    logic [H_W-1:0] result;
    if (value > (SUM_W + SCALE_W + 1)'(2 ** (H_W - 1) - 1)) result = H_W'(2 ** (H_W - 1) - 1);
    else if (value < -(SUM_W + SCALE_W + 1)'(2 ** (H_W - 1))) result = H_W'(2 ** (H_W - 1));
    else result = H_W'(value);
    return result;
  endfunction

  function automatic logic [NVAR_W-1:0] clip_nv(input logic [NV_PROD_W:0] value);
    return (value >= (NV_PROD_W + 1)'(2 ** (NVAR_W + 1))) ? '1 : NVAR_W'(value >> 1);
  endfunction

  assign flush = i_abort || reader_late;

  mh_chest_reader #(
      .REFERENCE(1'b1)
  ) u_reader (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_start(i_start),
      .i_carrier(i_carrier),
      .i_subframe(i_subframe),
      .i_rb_start(i_rb_start),
      .i_num_rb(i_num_rb),
      .i_abort(i_abort),
      .o_rd_valid(o_rd_valid),
      .o_rd_carrier(o_rd_carrier),
      .o_rd_addr(o_rd_addr),
      .o_rd_slot(o_rd_slot),
      .o_rd_subframe(o_rd_subframe),
      .i_rd_grant(i_rd_grant),
      .i_rd_data_valid(i_rd_data_valid),
      .i_rd_data(i_rd_data),
      .i_rd_tag_ok(i_rd_tag_ok),
      .o_y_valid(y_valid),
      .i_y_ready(1'b1),
      .o_y(y),
      .o_late(reader_late),
      .o_active(reader_active)
  );

  mh_chest_zc u_zc (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_num_rb(i_num_rb),
      .i_root(i_root),
      .i_cyclic_shift(i_cyclic_shift),
      .i_valid(y_valid),
      .i_first(y.first),
      .o_valid(zc_valid),
      .o_re(zc_re),
      .o_im(zc_im)
  );

  // valid bits of the element pipeline
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || flush) begin
      yd_valid_r <= '0;
      e1_valid_r <= 1'b0;
      e2_valid_r <= 1'b0;
      shift_r <= 1'b0;
      drain_r <= '0;
      sa_valid_r <= 1'b0;
      sb_valid_r <= 1'b0;
      sc_valid_r <= 1'b0;
      sd_valid_r <= 1'b0;
      se_valid_r <= 1'b0;
      sf_valid_r <= 1'b0;
      sg_valid_r <= 1'b0;
      t1_valid_r <= 1'b0;
      t2_valid_r <= 1'b0;
      prev_valid_r <= 1'b0;
      for (int t = 0; t < TAPS; t++) taps_r[t].valid <= 1'b0;
    end else begin
      yd_valid_r <= {yd_valid_r[ZC_LATENCY-2:0], y_valid};
      e1_valid_r <= yd_valid_r[ZC_LATENCY-1];
      e2_valid_r <= e1_valid_r;
      shift_r <= shift;
      if (e2_valid_r && e2_last_r) drain_r <= 2'd2;
      else if (drain_r != '0) drain_r <= drain_r - 1'b1;
      if (shift) begin
        taps_r[0].valid <= e2_valid_r;
        for (int t = 1; t < TAPS; t++) taps_r[t].valid <= taps_r[t-1].valid;
      end
      sa_valid_r <= shift_r && taps_r[CENTER].valid;
      sb_valid_r <= sa_valid_r;
      sc_valid_r <= sb_valid_r;
      sd_valid_r <= sc_valid_r;
      se_valid_r <= sd_valid_r;
      sf_valid_r <= se_valid_r;
      sg_valid_r <= sf_valid_r;
      if (e2_valid_r) prev_valid_r <= 1'b1;
      t1_valid_r <= e2_valid_r && prev_valid_r && (prev_ordinal_r == e2_ordinal_r) && !e2_first_r;
      t2_valid_r <= t1_valid_r;
    end
  end

  // reference product with conj(r); the scale of h is 16 per store unit
  assign ls_sum_re = ls_rr_r + ls_ii_r;
  assign ls_sum_im = ls_ir_r - ls_ri_r;

  always_ff @(posedge i_clk) begin
    yd_r[0] <= y;
    for (int d = 1; d < ZC_LATENCY; d++) yd_r[d] <= yd_r[d-1];

    e1_ordinal_r <= yd_r[ZC_LATENCY-1].ordinal;
    e1_index_r <= yd_r[ZC_LATENCY-1].index;
    e1_first_r <= yd_r[ZC_LATENCY-1].first;
    e1_last_r <= yd_r[ZC_LATENCY-1].last_job;
    ls_rr_r <= yd_r[ZC_LATENCY-1].y_re * zc_re;
    ls_ii_r <= yd_r[ZC_LATENCY-1].y_im * zc_im;
    ls_ir_r <= yd_r[ZC_LATENCY-1].y_im * zc_re;
    ls_ri_r <= yd_r[ZC_LATENCY-1].y_re * zc_im;

    e2_ordinal_r <= e1_ordinal_r;
    e2_index_r <= e1_index_r;
    e2_first_r <= e1_first_r;
    e2_last_r <= e1_last_r;
    ls_re_r <= LS_W'(ls_sum_re >>> 11);
    ls_im_r <= LS_W'(ls_sum_im >>> 11);
  end

  // five-tap moving average within the allocation and symbol
  assign shift = e2_valid_r || (drain_r != '0);

  always_ff @(posedge i_clk) begin
    if (shift) begin
      taps_r[0].ordinal <= e2_ordinal_r;
      taps_r[0].index <= e2_index_r;
      taps_r[0].last_job <= e2_last_r && e2_valid_r;
      taps_r[0].h_re <= ls_re_r;
      taps_r[0].h_im <= ls_im_r;
      for (int t = 1; t < TAPS; t++) begin
        taps_r[t].ordinal <= taps_r[t-1].ordinal;
        taps_r[t].index <= taps_r[t-1].index;
        taps_r[t].last_job <= taps_r[t-1].last_job;
        taps_r[t].h_re <= taps_r[t-1].h_re;
        taps_r[t].h_im <= taps_r[t-1].h_im;
      end
    end
  end

  always_comb begin
    for (int t = 0; t < TAPS; t++) begin
      tap_mask[t] = taps_r[t].valid && (taps_r[t].ordinal == taps_r[CENTER].ordinal);
    end
  end

  always_ff @(posedge i_clk) begin
    sa_tag_r.ordinal <= taps_r[CENTER].ordinal[0];
    sa_tag_r.index <= taps_r[CENTER].index;
    sa_tag_r.last_job <= taps_r[CENTER].last_job;
    sa_low_re_r <= (tap_mask[0] ? (LS_W + 1)'(taps_r[0].h_re) : '0) +
        (tap_mask[1] ? (LS_W + 1)'(taps_r[1].h_re) : '0);
    sa_low_im_r <= (tap_mask[0] ? (LS_W + 1)'(taps_r[0].h_im) : '0) +
        (tap_mask[1] ? (LS_W + 1)'(taps_r[1].h_im) : '0);
    sa_high_re_r <= (tap_mask[3] ? (LS_W + 1)'(taps_r[3].h_re) : '0) +
        (tap_mask[4] ? (LS_W + 1)'(taps_r[4].h_re) : '0);
    sa_high_im_r <= (tap_mask[3] ? (LS_W + 1)'(taps_r[3].h_im) : '0) +
        (tap_mask[4] ? (LS_W + 1)'(taps_r[4].h_im) : '0);
    sa_center_re_r <= taps_r[CENTER].h_re;
    sa_center_im_r <= taps_r[CENTER].h_im;
    sa_count_r <= 3'(tap_mask[0]) + 3'(tap_mask[1]) + 3'(tap_mask[2]) + 3'(tap_mask[3]) +
        3'(tap_mask[4]);

    sb_tag_r <= sa_tag_r;
    sb_sum_re_r <= SUM_W'(sa_low_re_r) + SUM_W'(sa_high_re_r) + SUM_W'(sa_center_re_r);
    sb_sum_im_r <= SUM_W'(sa_low_im_r) + SUM_W'(sa_high_im_r) + SUM_W'(sa_center_im_r);
    case (sa_count_r)
      3'd3: sb_scale_r <= 16'd21845;
      3'd4: sb_scale_r <= 16'd16384;
      default: sb_scale_r <= 16'd13107;
    endcase
    sb_ls_re_r <= sa_center_re_r;
    sb_ls_im_r <= sa_center_im_r;

    sc_tag_r <= sb_tag_r;
    sc_prod_re_r <= sb_sum_re_r * $signed({1'b0, sb_scale_r});
    sc_prod_im_r <= sb_sum_im_r * $signed({1'b0, sb_scale_r});
    sc_ls_re_r <= sb_ls_re_r;
    sc_ls_im_r <= sb_ls_im_r;
  end

  // smoothed estimate to the channel buffer, residual to the noise sum
  assign smooth_re = (sc_prod_re_r + (SUM_W + SCALE_W + 1)'(2 ** (SCALE_W - 1))) >>> SCALE_W;
  assign smooth_im = (sc_prod_im_r + (SUM_W + SCALE_W + 1)'(2 ** (SCALE_W - 1))) >>> SCALE_W;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) o_cb_we <= 1'b0;
    else o_cb_we <= sc_valid_r && !flush;
    o_cb_ref <= sc_tag_r.ordinal;
    o_cb_addr <= sc_tag_r.index;
    o_cb_data <= {clip_h(smooth_re), clip_h(smooth_im)};

    sd_last_r <= sc_tag_r.last_job;
    sd_smooth_re_r <= (LS_W + 1)'(smooth_re);
    sd_smooth_im_r <= (LS_W + 1)'(smooth_im);
    sd_ls_re_r <= sc_ls_re_r;
    sd_ls_im_r <= sc_ls_im_r;

    se_last_r <= sd_last_r;
    se_err_re_r <= clip_err((LS_W + 2)'(sd_ls_re_r) - (LS_W + 2)'(sd_smooth_re_r));
    se_err_im_r <= clip_err((LS_W + 2)'(sd_ls_im_r) - (LS_W + 2)'(sd_smooth_im_r));

    sf_last_r <= se_last_r;
    sf_sq_re_r <= SQ_W'(se_err_re_r * se_err_re_r);
    sf_sq_im_r <= SQ_W'(se_err_im_r * se_err_im_r);

    sg_last_r <= sf_last_r;
    sg_energy_r <= (SQ_W - 3)'((SQ_W + 1)'(sf_sq_re_r) + (SQ_W + 1)'(sf_sq_im_r) >> 4);
  end

  // correlation of neighbouring estimates, in store units
  assign cur_re = to_corr(ls_re_r);
  assign cur_im = to_corr(ls_im_r);

  always_ff @(posedge i_clk) begin
    if (e2_valid_r) begin
      prev_ordinal_r <= e2_ordinal_r;
      prev_re_r <= cur_re;
      prev_im_r <= cur_im;
    end
    t1_rr_r <= cur_re * prev_re_r;
    t1_ii_r <= cur_im * prev_im_r;
    t1_ir_r <= cur_im * prev_re_r;
    t1_ri_r <= cur_re * prev_im_r;
    t2_re_r <= (2 * CORR_IN_W + 1)'(t1_rr_r) + (2 * CORR_IN_W + 1)'(t1_ii_r);
    t2_im_r <= (2 * CORR_IN_W + 1)'(t1_ir_r) - (2 * CORR_IN_W + 1)'(t1_ri_r);
  end

  // accumulators
  always_ff @(posedge i_clk) begin
    if (i_start) begin
      nv_acc_r  <= '0;
      corr_re_r <= '0;
      corr_im_r <= '0;
    end else begin
      if (sg_valid_r) nv_acc_r <= nv_acc_r + NV_ACC_W'(sg_energy_r);
      if (t2_valid_r) begin
        corr_re_r <= corr_re_r + CORR_W'(t2_re_r);
        corr_im_r <= corr_im_r + CORR_W'(t2_im_r);
      end
    end
  end

  // noise scale and phase-slope angle, once per job
  assign nv_normal = nv_acc_r << nv_lz_r;
  assign corr_mag = (corr_re_r[CORR_W-1] ? -corr_re_r : corr_re_r) |
      (corr_im_r[CORR_W-1] ? -corr_im_r : corr_im_r);
  assign corr_shift = (corr_lz_r < NV_LZ_W'(CORR_W - 20)) ? NV_LZ_W'(CORR_W - 20) - corr_lz_r : '0;
  assign timing_wide = -(TURN_W + 1)'($signed(z_r));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || flush) begin
      fin_r <= F_IDLE;
    end else begin
      case (fin_r)
        F_IDLE: if (i_start) fin_r <= F_RUN;
        F_RUN: if (sg_valid_r && sg_last_r) fin_r <= F_NORM;
        F_NORM: fin_r <= F_ALIGN;
        F_ALIGN: fin_r <= F_SCALE;
        F_SCALE: fin_r <= F_SHIFT;
        F_SHIFT: fin_r <= F_ROUND;
        F_ROUND: fin_r <= F_CORDIC;
        F_CORDIC: if (step_r == 4'(CORDIC_STEPS - 1)) fin_r <= F_DONE;
        default: fin_r <= F_IDLE;
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    case (fin_r)
      F_NORM: begin
        nv_lz_r   <= lead_zeros(CORR_W'(nv_acc_r)) - NV_LZ_W'(CORR_W - NV_ACC_W);
        corr_lz_r <= lead_zeros(corr_mag);
      end
      F_ALIGN: begin
        nv_top_r <= nv_normal[NV_ACC_W-1-:NV_MANT_W];
        nv_rshift_r <= (NV_LZ_W + 1)'(nv_shift(
            i_num_rb
        )) + (NV_LZ_W + 1)'(nv_lz_r) - (NV_LZ_W + 1)'(NV_ACC_W - NV_MANT_W);
        x_r <= CORDIC_W'(corr_re_r >>> corr_shift);
        y_r <= CORDIC_W'(corr_im_r >>> corr_shift);
      end
      F_SCALE: nv_prod_r <= NV_PROD_W'(nv_top_r) * NV_PROD_W'(nv_mant(i_num_rb));
      F_SHIFT: begin
        nv_shifted_r <= {nv_prod_r, 1'b0} >> nv_rshift_r;
        eq_shifted_r <= {nv_prod_r, 1'b0} >> (nv_rshift_r + (NV_LZ_W + 1)'(2));
        step_r <= '0;
        if (x_r < 0) begin
          x_r <= -x_r;
          y_r <= -y_r;
          z_r <= TURN_W'(2 ** (TURN_W - 1));
        end else begin
          z_r <= '0;
        end
      end
      F_ROUND: begin
        o_noise_var <= clip_nv(nv_shifted_r + 1'b1);
        o_noise_eq  <= clip_nv(eq_shifted_r + 1'b1);
      end
      F_CORDIC: begin
        step_r <= step_r + 1'b1;
        if (y_r >= 0) begin
          x_r <= x_r + (y_r >>> step_r);
          y_r <= y_r - (x_r >>> step_r);
          z_r <= z_r + arctan(step_r);
        end else begin
          x_r <= x_r - (y_r >>> step_r);
          y_r <= y_r + (x_r >>> step_r);
          z_r <= z_r - arctan(step_r);
        end
      end
      F_DONE:  o_timing <= 16'(timing_wide >>> 1);
      default: ;
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) o_done <= 1'b0;
    else o_done <= (fin_r == F_DONE) && !flush;
  end

  assign o_late   = reader_late && !i_abort;
  assign o_active = reader_active || (fin_r != F_IDLE);

`ifndef SYNTHESIS
  a_zc_aligned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) yd_valid_r[ZC_LATENCY-1] |-> zc_valid);
  a_no_start_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> fin_r == F_IDLE);
  a_window_drained :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      fin_r == F_NORM |-> !sa_valid_r && !sg_valid_r && !t2_valid_r);
`endif

endmodule

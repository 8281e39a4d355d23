module mh_eq
  import mh_pkg::*;
  import mh_eq_table_pkg::*;
(
    input  logic                        i_clk,
    input  logic                        i_rst_n,
    input  logic                        i_re_valid,
    output logic                        o_re_ready,
    input  chest_re_t                   i_re,
    output logic                        o_eq_valid,
    input  logic                        i_eq_ready,
    output eq_re_t                      o_eq,
    input  logic                        i_kill_valid,
    input  logic      [     SLOT_W-1:0] i_kill_slot,
    output logic      [N_JOB_SLOTS-1:0] o_busy
);

  localparam int STAGES = 17;
  localparam int OUT_DEPTH = 24;
  localparam int CNT_W = $clog2(OUT_DEPTH + 1);
  localparam int SQ_W = 2 * H_W;
  localparam int NVS_W = NVAR_W + 10;
  localparam int LZ_W = 5;
  localparam int EXP_W = 6;
  localparam int W_W = 18;
  localparam int PROD_W = W_W + RE_W;
  localparam int SUM_W = PROD_W + 1;
  localparam int WIDE_W = SUM_W + 1;
  localparam int ACC_W = 27;
  localparam int ACC_LO_W = 13;
  localparam int MEAN_W = ACC_W + RECIP_W;

  // stage valid and the element riding along
  logic [STAGES-1:0] valid_r;
  chest_re_t side_r[STAGES];

  logic [SQ_W-2:0] sq_re_r;
  logic [SQ_W-2:0] sq_im_r;
  logic [NVS_W-1:0] nv_scaled_r;
  logic [SQ_W-1:0] mag_s3_r;
  logic [NVS_W-1:0] nv_s3_r;
  logic [SQ_W-1:0] mag_s4_r;
  logic [SQ_W-1:0] den_s4_r;
  logic [SQ_W-1:0] mag_s5_r;
  logic [SQ_W-1:0] den_s5_r;
  logic [LZ_W-1:0] lz_s5_r;
  logic [RECIP_W-1:0] frac_s6_r;
  logic [RECIP_W-1:0] magn_s6_r;
  logic [EXP_W-1:0] exp_r[6:15];
  logic [RECIP_W-1:0] frac_s7_r;
  logic [RECIP_W-1:0] seed_s7_r;
  logic [RECIP_W-1:0] magn_r[7:11];
  logic [RECIP_W-1:0] seed_r[8:9];
  logic [SQ_W-1:0] prod_s8_r;
  logic [RECIP_W:0] corr_s9_r;
  // the low product bits are rounded or truncated away
  /* verilator lint_off UNUSEDSIGNAL */
  logic [SQ_W:0] recip_full;
  logic [SQ_W-1:0] mu_full;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [RECIP_W+1:0] recip_s10_r;
  logic [RECIP_W:0] recip_rounded;
  logic [RECIP_W-1:0] recip_s11_r;
  logic signed [H_W+RECIP_W:0] w_re_s12_r;
  logic signed [H_W+RECIP_W:0] w_im_s12_r;
  logic [MU_W:0] mu_s12_r;
  logic signed [W_W-1:0] w_re_s13_r;
  logic signed [W_W-1:0] w_im_s13_r;
  logic [MU_W-1:0] mu_s13_r;
  logic signed [PROD_W-1:0] prod_rr_r;
  logic signed [PROD_W-1:0] prod_ii_r;
  logic signed [PROD_W-1:0] prod_ri_r;
  logic signed [PROD_W-1:0] prod_ir_r;
  logic [ACC_W-1:0] acc_r;
  logic signed [SUM_W-1:0] x_re_s15_r;
  logic signed [SUM_W-1:0] x_im_s15_r;
  logic [RECIP_W-1:0] inv_mant_r;
  logic [INV_SHIFT_W-1:0] inv_shift_r[14:15];
  logic [ACC_W-ACC_LO_W+RECIP_W-1:0] mean_hi_r;
  logic [ACC_LO_W+RECIP_W-1:0] mean_lo_r;
  logic signed [WIDE_W-1:0] x_re_s16_r;
  logic signed [WIDE_W-1:0] x_im_s16_r;
  logic [MEAN_W-1:0] mean_s16_r;
  logic signed [EQ_W-1:0] x_re_s17_r;
  logic signed [EQ_W-1:0] x_im_s17_r;
  logic [MU_W-1:0] mean_s17_r;

  logic accept;
  logic [CNT_W-1:0] fifo_count;
  logic [CNT_W-1:0] in_flight;
  logic fifo_ready;
  eq_re_t out_nxt;
  logic [N_JOB_SLOTS-1:0] fifo_busy;
  logic [N_JOB_SLOTS-1:0] pipe_busy;

  function automatic logic [LZ_W-1:0] lead_zeros(input logic [SQ_W-1:0] value);
    logic [LZ_W-1:0] count;
    count = LZ_W'(SQ_W - 1);
    for (int i = 0; i < SQ_W; i++) begin
      if (value[i]) count = LZ_W'(SQ_W - 1 - i);
    end
    return count;
  endfunction

  // the weight keeps 18 bits whatever the size of h, because |h| < 2^((exp + 1)/2)
  function automatic logic [EXP_W-1:0] weight_shift(input logic [EXP_W-1:0] exponent);
    return ((exponent + EXP_W'(2)) >> 1) - EXP_W'(1);
  endfunction

  function automatic logic signed [EQ_W-1:0] saturate(input logic signed [WIDE_W-1:0] value);
    logic signed [EQ_W-1:0] result;
    if (value > WIDE_W'(2 ** (EQ_W - 1) - 1)) result = EQ_W'(2 ** (EQ_W - 1) - 1);
    else if (value < -WIDE_W'(2 ** (EQ_W - 1))) result = -EQ_W'(2 ** (EQ_W - 1));
    else result = EQ_W'(value);
    return result;
  endfunction

  // credit towards the output fifo
  always_comb begin
    in_flight = '0;
    for (int s = 0; s < STAGES; s++) in_flight = in_flight + CNT_W'(valid_r[s]);
  end
  assign o_re_ready = i_rst_n && (CNT_W'(fifo_count + in_flight) < CNT_W'(OUT_DEPTH - 1));
  assign accept = i_re_valid && o_re_ready && !(i_kill_valid && i_re.slot == i_kill_slot);

  // valid and side pipeline
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
    end else begin
      valid_r <= {valid_r[STAGES-2:0], accept};
      for (int s = 0; s < STAGES - 1; s++) begin
        if (i_kill_valid && side_r[s].slot == i_kill_slot) valid_r[s+1] <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    side_r[0] <= i_re;
    for (int s = 1; s < STAGES; s++) side_r[s] <= side_r[s-1];
  end

  // |h|^2 and sigma^2 on the scale of h
  always_ff @(posedge i_clk) begin
    sq_re_r <= (SQ_W - 1)'($signed(side_r[0].h_re) * $signed(side_r[0].h_re));
    sq_im_r <= (SQ_W - 1)'($signed(side_r[0].h_im) * $signed(side_r[0].h_im));
    nv_scaled_r <= {side_r[0].noise_var, 10'd0};

    mag_s3_r <= SQ_W'(sq_re_r) + SQ_W'(sq_im_r);
    nv_s3_r <= nv_scaled_r;

    mag_s4_r <= mag_s3_r;
    den_s4_r <= mag_s3_r + SQ_W'(nv_s3_r);
  end

  // normalize the denominator
  always_ff @(posedge i_clk) begin
    mag_s5_r  <= mag_s4_r;
    den_s5_r  <= (den_s4_r == '0) ? SQ_W'(1) : den_s4_r;
    lz_s5_r   <= lead_zeros(den_s4_r);

    frac_s6_r <= RECIP_W'((den_s5_r << lz_s5_r) >> (SQ_W - RECIP_W));
    magn_s6_r <= RECIP_W'((mag_s5_r << lz_s5_r) >> (SQ_W - RECIP_W));
    exp_r[6]  <= EXP_W'(SQ_W - 1) - EXP_W'(lz_s5_r);
    for (int s = 7; s < 16; s++) exp_r[s] <= exp_r[s-1];
  end

  // reciprocal, seed and one newton-raphson step
  always_ff @(posedge i_clk) begin
    frac_s7_r <= frac_s6_r;
    seed_s7_r <= recip_seed(frac_s6_r[RECIP_W-2-:RECIP_INDEX_W]);
    magn_r[7] <= magn_s6_r;
    for (int s = 8; s < 12; s++) magn_r[s] <= magn_r[s-1];

    prod_s8_r   <= SQ_W'(frac_s7_r) * SQ_W'(seed_s7_r);
    seed_r[8]   <= seed_s7_r;
    seed_r[9]   <= seed_r[8];

    corr_s9_r   <= (RECIP_W + 1)'((~{1'b0, prod_s8_r} + 1'b1) >> (RECIP_W - 1));

    recip_s10_r <= recip_full[SQ_W:RECIP_W-1];

    recip_s11_r <= recip_rounded[RECIP_W] ? '1 : recip_rounded[RECIP_W-1:0];
  end

  assign recip_full = (SQ_W + 1)'(seed_r[9]) * (SQ_W + 1)'(corr_s9_r);
  assign recip_rounded = (RECIP_W + 1)'((recip_s10_r + 1'b1) >> 1);
  assign mu_full = SQ_W'(magn_r[11]) * SQ_W'(recip_s11_r);

  // weight and bias term
  always_ff @(posedge i_clk) begin
    w_re_s12_r <= $signed(side_r[10].h_re) * $signed({1'b0, recip_s11_r});
    w_im_s12_r <= $signed(side_r[10].h_im) * $signed({1'b0, recip_s11_r});
    mu_s12_r   <= mu_full[MU_W+15:15];

    w_re_s13_r <= W_W'(w_re_s12_r >>> weight_shift(exp_r[12]));
    w_im_s13_r <= W_W'(w_im_s12_r >>> weight_shift(exp_r[12]));
    mu_s13_r   <= mu_s12_r[MU_W] ? '1 : mu_s12_r[MU_W-1:0];
  end

  // x = w*y
  always_ff @(posedge i_clk) begin
    prod_rr_r  <= w_re_s13_r * side_r[12].y_re;
    prod_ii_r  <= w_im_s13_r * side_r[12].y_im;
    prod_ri_r  <= w_re_s13_r * side_r[12].y_im;
    prod_ir_r  <= w_im_s13_r * side_r[12].y_re;

    x_re_s15_r <= SUM_W'(prod_rr_r) + SUM_W'(prod_ii_r);
    x_im_s15_r <= SUM_W'(prod_ri_r) - SUM_W'(prod_ir_r);

    // the right shift keeps one bit for rounding
    x_re_s16_r <= $signed({x_re_s15_r, 1'b0}) >>> (exp_r[15] - weight_shift(exp_r[15]));
    x_im_s16_r <= $signed({x_im_s15_r, 1'b0}) >>> (exp_r[15] - weight_shift(exp_r[15]));

    x_re_s17_r <= saturate((x_re_s16_r + WIDE_W'(1)) >>> 1);
    x_im_s17_r <= saturate((x_im_s16_r + WIDE_W'(1)) >>> 1);
  end

  // symbol mean of the bias term
  always_ff @(posedge i_clk) begin
    if (valid_r[12]) acc_r <= (side_r[12].first ? '0 : acc_r) + ACC_W'(mu_s13_r);
    inv_mant_r <= inv_mant(side_r[12].num_rb);
    inv_shift_r[14] <= inv_shift(side_r[12].num_rb);
    inv_shift_r[15] <= inv_shift_r[14];

    mean_hi_r <= (ACC_W - ACC_LO_W + RECIP_W)'(acc_r[ACC_W-1:ACC_LO_W]) *
        (ACC_W - ACC_LO_W + RECIP_W)'(inv_mant_r);
    mean_lo_r <= (ACC_LO_W + RECIP_W)'(acc_r[ACC_LO_W-1:0]) * (ACC_LO_W + RECIP_W)'(inv_mant_r);

    mean_s16_r <= ({mean_hi_r, ACC_LO_W'(0)} + MEAN_W'(mean_lo_r)) >> (inv_shift_r[15] - 1'b1);

    mean_s17_r <= (mean_s16_r[MEAN_W-1:1] >= (MEAN_W - 1)'(2 ** MU_W - 1)) ?
        '1 : MU_W'((mean_s16_r + 1'b1) >> 1);
  end

  // output
  always_comb begin
    out_nxt.slot = side_r[STAGES-1].slot;
    out_nxt.modulation = side_r[STAGES-1].modulation;
    out_nxt.c_init = side_r[STAGES-1].c_init;
    out_nxt.num_rb = side_r[STAGES-1].num_rb;
    out_nxt.symbol = side_r[STAGES-1].symbol;
    out_nxt.first = side_r[STAGES-1].first;
    out_nxt.last = side_r[STAGES-1].last;
    out_nxt.last_job = side_r[STAGES-1].last_job;
    out_nxt.re = x_re_s17_r;
    out_nxt.im = x_im_s17_r;
    out_nxt.mu = side_r[STAGES-1].last ? mean_s17_r : '0;
  end

  mh_slot_fifo #(
      .WIDTH($bits(eq_re_t)),
      .DEPTH(OUT_DEPTH)
  ) u_out_fifo (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(valid_r[STAGES-1]),
      .o_ready(fifo_ready),
      .i_data(out_nxt),
      .i_slot(out_nxt.slot),
      .o_valid(o_eq_valid),
      .i_ready(i_eq_ready),
      .o_data(o_eq),
      .o_count(fifo_count),
      .i_kill_valid(i_kill_valid),
      .i_kill_slot(i_kill_slot),
      .o_busy(fifo_busy)
  );

  // slots held
  always_comb begin
    pipe_busy = '0;
    for (int s = 0; s < STAGES; s++) begin
      if (valid_r[s]) pipe_busy[side_r[s].slot] = 1'b1;
    end
  end
  assign o_busy = pipe_busy | fifo_busy;

`ifndef SYNTHESIS
  a_credit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) valid_r[STAGES-1] |-> fifo_ready);
  a_in_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_re_valid && !o_re_ready |=> i_re_valid && $stable(
      i_re
  ));
  a_out_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_eq_valid && !i_eq_ready |=> (o_eq_valid && $stable(
      o_eq
  )) || i_kill_valid);
  a_den_normal :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) valid_r[6] |-> frac_s6_r[RECIP_W-1]);
`endif

endmodule

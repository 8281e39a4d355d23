module mh_tdec_lane
  import mh_pkg::*;
  import mh_tdec_pkg::*;
(
    input  logic                  i_clk,
    input  logic                  i_tr_valid,
    input  logic                  i_tr_first,
    input  sm_vec_t               i_tr_init,
    input  step_t                 i_tr_step,
    output sm_vec_t               o_tr_beta,
    input  logic                  i_fw_valid,
    input  logic                  i_fw_first,
    input  sm_vec_t               i_fw_init,
    input  step_t                 i_fw_step,
    output sm_vec_t               o_fw_alpha,
    input  logic                  i_bw_valid,
    input  logic                  i_bw_first,
    input  sm_vec_t               i_bw_init,
    input  sm_vec_t               i_bw_alpha,
    input  step_t                 i_bw_step,
    input  logic    [SCALE_W-1:0] i_scale,
    output sm_vec_t               o_bw_beta,
    output ext_t                  o_ext,
    output logic                  o_hard
);

  localparam int LLR_SUM_W = SM_W + 1;
  localparam int PROD_W = LLR_SUM_W + SCALE_W + 1;
  localparam int SCALED_W = PROD_W - SCALE_SHIFT;

  // training on the live read
  sm_vec_t tr_beta_r;

  always_ff @(posedge i_clk) begin
    if (i_tr_valid) begin
      tr_beta_r <= acs_backward(i_tr_first ? i_tr_init : tr_beta_r, i_tr_step.s, i_tr_step.p);
    end
  end

  assign o_tr_beta = tr_beta_r;

  // forward
  sm_vec_t alpha_r;

  assign o_fw_alpha = i_fw_first ? i_fw_init : alpha_r;

  always_ff @(posedge i_clk) begin
    if (i_fw_valid) alpha_r <= acs_forward(o_fw_alpha, i_fw_step.s, i_fw_step.p);
  end

  // backward
  sm_vec_t beta_r;
  sm_vec_t beta_in;

  assign beta_in = i_bw_first ? i_bw_init : beta_r;

  always_ff @(posedge i_clk) begin
    if (i_bw_valid) beta_r <= acs_backward(beta_in, i_bw_step.s, i_bw_step.p);
  end

  assign o_bw_beta = beta_r;

  // path metrics for both input values
  sm_t  [1:0][N_STATES-1:0] path_r;
  sum_t [3:1]               s_r;

  always_ff @(posedge i_clk) begin
    for (int m = 0; m < N_STATES; m++) begin
      for (int u = 0; u < 2; u++) begin
        path_r[u][m] <= i_bw_alpha[m] + beta_in[enc_next(3'(m), u[0])] +
            gamma(i_bw_step.s, i_bw_step.p, u[0], enc_parity(3'(m), u[0]));
      end
    end
    s_r[1] <= i_bw_step.s;
    s_r[2] <= s_r[1];
    s_r[3] <= s_r[2];
  end

  // max over states
  sm_t [1:0][1:0] quarter_r;
  sm_t [1:0]      best_r;

  always_ff @(posedge i_clk) begin
    for (int u = 0; u < 2; u++) begin
      for (int q = 0; q < 2; q++) begin
        quarter_r[u][q] <= sm_max(sm_max(path_r[u][4*q], path_r[u][4*q+1]),
                                  sm_max(path_r[u][4*q+2], path_r[u][4*q+3]));
      end
      best_r[u] <= sm_max(quarter_r[u][0], quarter_r[u][1]);
    end
  end

  // llr, extrinsic and decision
  sm_t                         llr;
  logic signed [LLR_SUM_W-1:0] diff_r;
  logic signed [   PROD_W-1:0] prod_r;
  logic signed [   PROD_W-1:0] rounded;
  logic signed [ SCALED_W-1:0] scaled;
  logic        [          2:0] hard_r;
  ext_t                        ext_r;

  localparam logic signed [SCALED_W-1:0] SCALED_MAX = SCALED_W'(EXT_MAX);

  assign llr = best_r[0] - best_r[1];

  always_ff @(posedge i_clk) begin
    diff_r <= LLR_SUM_W'(llr) - LLR_SUM_W'(s_r[3]);
    prod_r <= PROD_W'(diff_r) * $signed({1'b0, i_scale});
    hard_r <= {hard_r[1:0], llr[SM_W-1]};
  end

  // round to nearest, ties away from zero
  assign rounded = prod_r + PROD_W'(4) - PROD_W'(prod_r[PROD_W-1]);
  assign scaled  = SCALED_W'(rounded >>> SCALE_SHIFT);

  always_ff @(posedge i_clk) begin
    if (scaled > SCALED_MAX) ext_r <= EXT_W'(EXT_MAX);
    else if (scaled < -SCALED_MAX) ext_r <= -EXT_W'(EXT_MAX);
    else ext_r <= EXT_W'(scaled);
  end

  assign o_ext  = ext_r;
  assign o_hard = hard_r[2];

endmodule

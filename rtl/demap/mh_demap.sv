module mh_demap
  import mh_pkg::*;
  import mh_demap_pkg::*;
  import mh_demap_table_pkg::*;
#(
    parameter bit ENABLE_256QAM = 1'b1
) (
    input  logic                        i_clk,
    input  logic                        i_rst_n,
    input  logic                        i_td_valid,
    output logic                        o_td_ready,
    // the scrambling index needs the job's first element only, so last is not used
    /* verilator lint_off UNUSEDSIGNAL */
    input  idft_smp_t                   i_td,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                        o_llr_valid,
    input  logic                        i_llr_ready,
    output llr_grp_t                    o_llr,
    input  logic                        i_kill_valid,
    input  logic      [     SLOT_W-1:0] i_kill_slot,
    output logic      [N_JOB_SLOTS-1:0] o_busy
);

  localparam int LAT = 14;
  localparam int LANES = ENABLE_256QAM ? QM_MAX : QM_MAX - 2;
  localparam int THRESHOLDS = ENABLE_256QAM ? 7 : 3;
  localparam int QUEUE_DEPTH = 4;
  localparam int QUEUE_PTR_W = $clog2(QUEUE_DEPTH);
  localparam int AX_W = SLOPE_W + XHAT_W;
  localparam int PROD_W = METRIC_W + SINR_W + 1;

  typedef struct packed {
    logic valid;
    logic [SLOT_W-1:0] slot;
    mod_e modulation;
    logic last_job;
    logic job_start;
    logic mu_zero;
    logic [QM_MAX-1:0] flip;
  } ctl_t;

  logic adv;
  logic in_fire;
  ctl_t ctl_r[LAT];
  ctl_t ctl_in;

  function automatic logic kill_hit(input logic valid, input logic [SLOT_W-1:0] slot);
    return i_kill_valid && valid && (slot == i_kill_slot);
  endfunction

  assign o_td_ready = adv;
  assign in_fire = i_td_valid && adv;

  assign ctl_in.valid = in_fire && !(i_kill_valid && (i_kill_slot == i_td.slot));
  assign ctl_in.slot = i_td.slot;
  assign ctl_in.modulation = i_td.modulation;
  assign ctl_in.last_job = i_td.last_job;
  assign ctl_in.job_start = i_td.first && (i_td.symbol == '0);
  assign ctl_in.mu_zero = (i_td.mu == '0);
  assign ctl_in.flip = '0;

  // control pipeline, scrambling bits are filled in at stage 3
  ctl_t ctl_gold;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int i = 0; i < LAT; i++) ctl_r[i] <= '0;
    end else begin
      for (int i = 0; i < LAT; i++) begin
        if (adv) begin
          if (i == 0) ctl_r[i] <= ctl_in;
          else if (i == 2) ctl_r[i] <= ctl_gold;
          else ctl_r[i] <= ctl_r[i-1];
          if (i > 0 && kill_hit(ctl_r[i-1].valid, ctl_r[i-1].slot)) ctl_r[i].valid <= 1'b0;
        end else if (kill_hit(ctl_r[i].valid, ctl_r[i].slot)) begin
          ctl_r[i].valid <= 1'b0;
        end
      end
    end
  end

  // stage 1: input
  logic signed [EQ_W-1:0] re1_r;
  logic signed [EQ_W-1:0] im1_r;
  logic [MU_W-1:0] mu1_r;
  logic [30:0] c_init1_r;

  always_ff @(posedge i_clk) begin
    if (adv) begin
      re1_r <= i_td.re;
      im1_r <= i_td.im;
      mu1_r <= i_td.mu;
      c_init1_r <= i_td.c_init;
    end
  end

  // reciprocals of mu and 1 - mu, stages 2 to 5
  logic [MU_W-1:0] mu_safe;
  logic [MU_W-1:0] one_minus_mu;
  logic [15:0] mu_norm;
  logic [3:0] mu_shift;
  logic [15:0] mu_recip;
  logic [15:0] om_norm_unused;
  logic [3:0] om_shift;
  logic [15:0] om_recip;

  assign mu_safe = (mu1_r == '0) ? MU_W'(1) : mu1_r;
  assign one_minus_mu = (mu1_r == '0) ? '1 : -mu1_r;

  mh_demap_recip u_recip_mu (
      .i_clk  (i_clk),
      .i_en   (adv),
      .i_value(mu_safe),
      .o_norm (mu_norm),
      .o_shift(mu_shift),
      .o_recip(mu_recip)
  );

  mh_demap_recip u_recip_one_minus (
      .i_clk  (i_clk),
      .i_en   (adv),
      .i_value(one_minus_mu),
      .o_norm (om_norm_unused),
      .o_shift(om_shift),
      .o_recip(om_recip)
  );

  // stage 2: jump x2 by 1,600 steps
  logic [30:0] x2_jump2_r;
  logic [30:0] x2_jump;

  always_comb begin
    for (int i = 0; i < 31; i++) x2_jump[i] = ^(X2_JUMP[i] & c_init1_r);
  end

  always_ff @(posedge i_clk) begin
    if (adv) x2_jump2_r <= x2_jump;
  end

  // stage 3: Gold sequence, Qm bits per element
  logic [30:0] x1_r;
  logic [30:0] x2_r;
  logic [30:0] x1_now;
  logic [30:0] x2_now;
  logic [QM_MAX-1:0] x1_new;
  logic [QM_MAX-1:0] x2_new;
  logic [30+QM_MAX:0] x1_ext;
  logic [30+QM_MAX:0] x2_ext;
  logic [3:0] qm2;

  assign x1_now = ctl_r[1].job_start ? X1_START : x1_r;
  assign x2_now = ctl_r[1].job_start ? x2_jump2_r : x2_r;
  assign qm2 = qm_of(ctl_r[1].modulation);

  always_comb begin
    for (int j = 0; j < QM_MAX; j++) begin
      x1_new[j] = x1_now[j+3] ^ x1_now[j];
      x2_new[j] = x2_now[j+3] ^ x2_now[j+2] ^ x2_now[j+1] ^ x2_now[j];
    end
    x1_ext = {x1_new, x1_now};
    x2_ext = {x2_new, x2_now};
    ctl_gold = ctl_r[1];
    ctl_gold.flip = x1_now[QM_MAX-1:0] ^ x2_now[QM_MAX-1:0];
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      x1_r <= '0;
      x2_r <= '0;
    end else if (adv && ctl_r[1].valid) begin
      x1_r <= 31'(x1_ext >> qm2);
      x2_r <= 31'(x2_ext >> qm2);
    end
  end

  // stages 2 to 5: samples wait for the reciprocals
  logic signed [EQ_W-1:0] re_d_r[4];
  logic signed [EQ_W-1:0] im_d_r[4];

  always_ff @(posedge i_clk) begin
    if (adv) begin
      re_d_r[0] <= re1_r;
      im_d_r[0] <= im1_r;
      for (int i = 1; i < 4; i++) begin
        re_d_r[i] <= re_d_r[i-1];
        im_d_r[i] <= im_d_r[i-1];
      end
    end
  end

  // stage 6: y / mu as y * recip(mu), and the SINR mantissa
  logic signed [31:0] xr6_r;
  logic signed [31:0] xi6_r;
  logic [31:0] sinr6_r;
  logic [3:0] mu_shift6_r;
  logic [3:0] om_shift6_r;

  always_ff @(posedge i_clk) begin
    if (adv) begin
      xr6_r <= 32'(re_d_r[3]) * $signed({16'd0, mu_recip});
      xi6_r <= 32'(im_d_r[3]) * $signed({16'd0, mu_recip});
      sinr6_r <= mu_norm * om_recip;
      mu_shift6_r <= mu_shift;
      om_shift6_r <= om_shift;
    end
  end

  // stage 7: scale x by 2^shift, saturate, split sign and magnitude
  localparam logic signed [47:0] XHAT_HI = 48'((1 <<< (XHAT_W - 1)) - 1);
  localparam logic signed [47:0] XHAT_LO = -XHAT_HI;

  logic signed [47:0] xr_wide;
  logic signed [47:0] xi_wide;
  logic [XHAT_W-2:0] abs_xr7_r;
  logic [XHAT_W-2:0] abs_xi7_r;
  logic neg_xr7_r;
  logic neg_xi7_r;
  logic [SINR_W-1:0] sinr7_r;
  logic [5:0] shift7_r;

  function automatic logic [XHAT_W-2:0] magnitude(input logic signed [47:0] v);
    logic signed [47:0] c;
    c = (v > XHAT_HI) ? XHAT_HI : (v < XHAT_LO) ? XHAT_LO : v;
    if (c < 0) c = -c;
    return (XHAT_W - 1)'(c);
  endfunction

  assign xr_wide = (48'(xr6_r) <<< mu_shift6_r) >>> 14;
  assign xi_wide = (48'(xi6_r) <<< mu_shift6_r) >>> 14;

  always_ff @(posedge i_clk) begin
    if (adv) begin
      abs_xr7_r <= magnitude(xr_wide);
      abs_xi7_r <= magnitude(xi_wide);
      neg_xr7_r <= xr_wide < 0;
      neg_xi7_r <= xi_wide < 0;
      sinr7_r   <= SINR_W'(sinr6_r >> 15);
      shift7_r  <= 6'd29 + 6'(mu_shift6_r) - 6'(om_shift6_r);
    end
  end

  // without 256QAM its table rows are folded away, such jobs are rejected before they get here
  function automatic logic [1:0] table_mod(input mod_e modulation);
    if (!ENABLE_256QAM && modulation == MOD_256QAM) return MOD_64QAM;
    return modulation;
  endfunction

  // stage 8: region of each dimension
  logic [2:0] region8_r[2];
  logic [XHAT_W-2:0] abs8_r[2];
  logic [1:0] neg8_r;
  logic [SINR_W-1:0] sinr8_r;
  logic [5:0] shift8_r;
  logic [2:0] region[2];

  always_comb begin
    for (int d = 0; d < 2; d++) begin
      region[d] = '0;
      for (int t = 0; t < THRESHOLDS; t++) begin
        if ((d == 0 ? abs_xr7_r : abs_xi7_r) >= (XHAT_W - 1)'(threshold(
                table_mod(ctl_r[6].modulation), 3'(t)
            ))) begin
          region[d] = region[d] + 1'b1;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (adv) begin
      region8_r <= region;
      abs8_r[0] <= abs_xr7_r;
      abs8_r[1] <= abs_xi7_r;
      neg8_r <= {neg_xi7_r, neg_xr7_r};
      sinr8_r <= sinr7_r;
      shift8_r <= shift7_r;
    end
  end

  // stages 9 to 14 per llr lane: lane t is bit t / 2 of dimension t % 2
  logic signed [PROD_W-1:0] prod12_r[LANES];
  logic signed [PROD_W-1:0] scaled13_r[LANES];
  logic [LLR_W-1:0] lane_llr[LANES];
  logic [5:0] shift_d_r[5];
  logic [SINR_W-1:0] sinr_d_r[4];
  logic [1:0] neg_d_r[6];

  always_ff @(posedge i_clk) begin
    if (adv) begin
      shift_d_r[0] <= shift8_r;
      sinr_d_r[0]  <= sinr8_r;
      neg_d_r[0]   <= neg8_r;
      for (int i = 1; i < 5; i++) shift_d_r[i] <= shift_d_r[i-1];
      for (int i = 1; i < 4; i++) sinr_d_r[i] <= sinr_d_r[i-1];
      for (int i = 1; i < 6; i++) neg_d_r[i] <= neg_d_r[i-1];
    end
  end

  for (genvar t = 0; t < LANES; t++) begin : g_lane
    localparam int DIM = t % 2;
    localparam int BIT = t / 2;

    region_coef_t coef9_r;
    logic [XHAT_W-2:0] abs9_r;
    logic signed [AX_W-1:0] ax10_r;
    logic signed [OFFSET_W-1:0] offset10_r;
    logic signed [AX_W+1:0] metric_wide;
    logic signed [METRIC_W-1:0] metric11_r;
    logic signed [PROD_W-1:0] rounded;
    logic [LLR_W-1:0] value14;

    always_ff @(posedge i_clk) begin
      if (adv) begin
        coef9_r <= region_coef(table_mod(ctl_r[7].modulation), 2'(BIT), region8_r[DIM]);
        abs9_r <= abs8_r[DIM];
        ax10_r <= coef9_r.slope * $signed({1'b0, abs9_r});
        offset10_r <= coef9_r.offset;
      end
    end

    assign metric_wide = (AX_W + 2)'(ax10_r) + (AX_W + 2)'(offset10_r) + (AX_W + 2)'(256);

    always_ff @(posedge i_clk) begin
      if (adv) begin
        metric11_r <= sat_metric(metric_wide >>> 9);
        prod12_r[t] <= PROD_W'(metric11_r) * $signed({1'b0, sinr_d_r[2]});
        scaled13_r[t] <= prod12_r[t] >>> (shift_d_r[3] - 1'b1);
      end
    end

    // round, saturate, then apply the sign of x for the sign bit and the scrambling bit
    assign rounded = (scaled13_r[t] + PROD_W'(1)) >>> 1;

    always_comb begin
      logic signed [PROD_W-1:0] v;
      v = rounded;
      if (v > PROD_W'(LLR_MAX)) v = PROD_W'(LLR_MAX);
      if (v < -PROD_W'(LLR_MAX)) v = -PROD_W'(LLR_MAX);
      if ((BIT == 0) && neg_d_r[4][DIM]) v = -v;
      if (ctl_r[12].flip[t]) v = -v;
      if (ctl_r[12].mu_zero || (t >= int'(qm_of(ctl_r[12].modulation)))) v = '0;
      value14 = LLR_W'(v);
    end

    assign lane_llr[t] = value14;
  end

  function automatic logic signed [METRIC_W-1:0] sat_metric(input logic signed [AX_W+1:0] v);
    localparam logic signed [AX_W+1:0] HI = (AX_W + 2)'((1 <<< (METRIC_W - 1)) - 1);
    localparam logic signed [AX_W+1:0] LO = -(AX_W + 2)'(1 <<< (METRIC_W - 1));
    if (v > HI) return METRIC_W'(HI);
    if (v < LO) return METRIC_W'(LO);
    return METRIC_W'(v);
  endfunction

  llr_grp_t grp14_r;
  logic [QM_MAX*LLR_W-1:0] lanes_flat;

  always_comb begin
    lanes_flat = '0;
    for (int t = 0; t < LANES; t++) lanes_flat[t*LLR_W+:LLR_W] = lane_llr[t];
  end

  always_ff @(posedge i_clk) begin
    if (adv) begin
      grp14_r.slot <= ctl_r[12].slot;
      grp14_r.count <= qm_of(ctl_r[12].modulation);
      grp14_r.last_job <= ctl_r[12].last_job;
      grp14_r.llr <= lanes_flat;
    end
  end

  // output queue, entries of a killed slot are dropped at its head
  llr_grp_t queue_r[QUEUE_DEPTH];
  logic [QUEUE_DEPTH-1:0] queue_valid_r;
  logic [QUEUE_DEPTH-1:0] queue_killed_r;
  logic [QUEUE_PTR_W-1:0] queue_wr_r;
  logic [QUEUE_PTR_W-1:0] queue_rd_r;
  logic push;
  logic pop;
  logic head_killed;

  assign adv = !queue_valid_r[queue_wr_r];
  assign push = adv && ctl_r[LAT-1].valid;
  assign head_killed = queue_killed_r[queue_rd_r];
  assign pop = queue_valid_r[queue_rd_r] && (i_llr_ready || head_killed);
  assign o_llr_valid = queue_valid_r[queue_rd_r] && !head_killed;
  assign o_llr = queue_r[queue_rd_r];

  always_ff @(posedge i_clk) begin
    if (push) queue_r[queue_wr_r] <= grp14_r;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      queue_valid_r <= '0;
      queue_killed_r <= '0;
      queue_wr_r <= '0;
      queue_rd_r <= '0;
    end else begin
      for (int i = 0; i < QUEUE_DEPTH; i++) begin
        if (i_kill_valid && queue_valid_r[i] && (queue_r[i].slot == i_kill_slot)) begin
          queue_killed_r[i] <= 1'b1;
        end
      end
      if (pop) begin
        queue_valid_r[queue_rd_r] <= 1'b0;
        queue_rd_r <= queue_rd_r + 1'b1;
      end
      if (push) begin
        queue_valid_r[queue_wr_r] <= 1'b1;
        queue_killed_r[queue_wr_r] <= kill_hit(1'b1, grp14_r.slot);
        queue_wr_r <= queue_wr_r + 1'b1;
      end
    end
  end

  // busy
  always_comb begin
    o_busy = '0;
    for (int i = 0; i < LAT; i++) begin
      if (ctl_r[i].valid) o_busy[ctl_r[i].slot] = 1'b1;
    end
    for (int i = 0; i < QUEUE_DEPTH; i++) begin
      if (queue_valid_r[i] && !queue_killed_r[i]) o_busy[queue_r[i].slot] = 1'b1;
    end
  end

`ifndef SYNTHESIS
  a_in_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_td_valid && !o_td_ready && !i_kill_valid |=> i_td_valid);
  a_out_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_llr_valid && !i_llr_ready && !(i_kill_valid && i_kill_slot == o_llr.slot)
      |=> o_llr_valid && $stable(
      o_llr
  ));
  a_queue_push :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) push |-> !queue_valid_r[queue_wr_r]);
  a_no_256qam :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      in_fire && !ENABLE_256QAM |-> i_td.modulation != MOD_256QAM);
`endif

endmodule

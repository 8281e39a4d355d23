  // A legal table makes t -> pi(t) mod M a permutation of the segment, because pi(t + jM) and
  // pi(t) agree modulo M for every lane j. So pi(t) mod M is 0 only at t = 0, and no g(t) is 0
  // modulo M. Both are assumed on the recursion of the design, whose offsets are reduced.
  logic [13:0] pi_sum;
  logic [13:0] g_sum;

  assign pi_sum = {1'b0, gold.up_pi_r.off} + {1'b0, gold.up_g_r.off};
  assign g_sum = {1'b0, gold.up_g_r.off} + {1'b0, gold.step_r.off};

  always_comb if (gold.up_active_r) begin
    if (gold.up_t_r + 1'b1 < gold.m_r) assume (pi_sum != '0 && pi_sum != {1'b0, gold.m_r});
    assume (g_sum != '0 && g_sum != {1'b0, gold.m_r});
  end

  // seeds written since the last start, and recursions loaded from them
  logic [15:0] seeded_r;
  logic rd_loaded_r;
  logic bw_loaded_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_start) seeded_r <= '0;
    else if (gold.up_top) seeded_r[4'(gold.up_win)] <= 1'b1;
    if (!i_rst_n) begin
      rd_loaded_r <= 1'b0;
      bw_loaded_r <= 1'b0;
    end else begin
      if (i_rd_load) rd_loaded_r <= 1'b1;
      if (i_bw_load) bw_loaded_r <= 1'b1;
    end
  end

  // mh_tdec_seq loads a recursion only from a window seeded in the current segment of at most
  // N_WIN_MAX windows
  always_comb if (i_start) assume (i_m <= 13'(12 * mh_tdec_pkg::WIN));
  always_comb begin
    if (i_rd_load) assume (i_rd_win < 8'd12 && seeded_r[4'(i_rd_win)]);
    if (i_bw_load) assume (i_bw_win < 8'd12 && seeded_r[4'(i_bw_win)]);
  end

  // pi(M) past the segment's end is never stored, so the ascending registers are equal only
  // inside the segment, the seeds once written and the descending recursions once loaded
  always_comb if (reset_seen) begin
    if (gold.up_active_r) assert (gold.up_pi_r == gate.up_pi_r && gold.up_g_r == gate.up_g_r);
    if (gold.up_active_r && gold.up_t_r != '0) assert (gold.up_g_prev_r == gate.up_g_prev_r);
    for (int k = 0; k < 12; k++) if (seeded_r[k]) assert (gold.seed_r[k] == gate.seed_r[k]);
    if (rd_loaded_r) assert (gold.rd_pi_r == gate.rd_pi_r && gold.rd_g_r == gate.rd_g_r);
    if (bw_loaded_r) assert (gold.bw_pi_r == gate.bw_pi_r && gold.bw_g_r == gate.bw_g_r);
    if (rd_loaded_r) assert (gold_o_rd_addr == gate_o_rd_addr);
    if (bw_loaded_r) assert (gold_o_bw_addr == gate_o_bw_addr);
  end

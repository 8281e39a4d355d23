  // mh_tdec_setup starts a segment of at least M_MIN steps with offsets reduced modulo M
  mh_tdec_pkg::qpp_addr_t start_pi;
  mh_tdec_pkg::qpp_addr_t start_g;
  mh_tdec_pkg::qpp_addr_t start_step;

  assign start_pi = i_pi0;
  assign start_g = i_g0;
  assign start_step = i_step;

  always_comb if (i_start) begin
    assume (i_m >= 13'(mh_tdec_pkg::M_MIN));
    assume (start_pi.off == '0);
    assume (start_g.off < i_m && start_step.off < i_m);
  end

  // ascending recursion inside its segment with reduced offsets
  always_comb if (reset_seen && gold.up_active_r) begin
    `FACT(gold.m_r >= 13'(mh_tdec_pkg::M_MIN) && gold.up_t_r < gold.m_r);
    `FACT(gold.up_pi_r.off < gold.m_r && gold.up_g_r.off < gold.m_r && gold.step_r.off < gold.m_r);
  end

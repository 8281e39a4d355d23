  // a zero mu enters the reciprocals as 1 and 1 - mu as 0xffff, so the SINR is 2^14 and the
  // shift 44, and every product of a metric stays within 2^43 and shifts down to 0 or -1
  logic [13:0] mu_zero;
  logic [13:0] valid;

  always_comb begin
    for (int k = 0; k < 14; k++) begin
      valid[k] = gold.ctl_r[k].valid;
      mu_zero[k] = gold.ctl_r[k].valid && gold.ctl_r[k].mu_zero;
    end
  end

  always_comb if (reset_seen) begin
    if (mu_zero[0]) `FACT(gold.mu1_r == '0);
    if (mu_zero[1]) begin
      `FACT(gold.u_recip_mu.norm1_r == 16'h8000 && gold.u_recip_mu.shift1_r == 4'd15);
      `FACT(gold.u_recip_one_minus.norm1_r == 16'hffff && gold.u_recip_one_minus.shift1_r == 4'd0);
    end
    if (mu_zero[2]) begin
      `FACT(gold.u_recip_mu.norm2_r == 16'h8000 && gold.u_recip_mu.shift2_r == 4'd15);
      `FACT(gold.u_recip_one_minus.norm2_r == 16'hffff && gold.u_recip_one_minus.shift2_r == 4'd0 &&
          gold.u_recip_one_minus.seed2_r == 16'h4041);
    end
    if (mu_zero[3]) begin
      `FACT(gold.u_recip_mu.norm3_r == 16'h8000 && gold.u_recip_mu.shift3_r == 4'd15);
      `FACT(gold.u_recip_one_minus.norm3_r == 16'hffff && gold.u_recip_one_minus.shift3_r == 4'd0 &&
          gold.u_recip_one_minus.seed3_r == 16'h4041 &&
          gold.u_recip_one_minus.error3_r == 32'h4040bfbf);
    end
    if (mu_zero[4]) begin
      `FACT(gold.u_recip_mu.o_norm == 16'h8000 && gold.u_recip_mu.o_shift == 4'd15);
      `FACT(gold.u_recip_one_minus.o_recip == 16'h4000 && gold.u_recip_one_minus.o_shift == 4'd0);
    end
    if (mu_zero[5]) begin
      `FACT(gold.sinr6_r == 32'h2000_0000);
      `FACT(gold.mu_shift6_r == 4'd15 && gold.om_shift6_r == 4'd0);
    end
    if (mu_zero[6]) `FACT(gold.sinr7_r == 17'd16384 && gold.shift7_r == 6'd44);
    if (mu_zero[7]) `FACT(gold.sinr8_r == 17'd16384 && gold.shift8_r == 6'd44);
    for (int k = 8; k <= 12; k++) begin
      if (mu_zero[k]) `FACT(gold.shift_d_r[k-8] == 6'd44);
    end
    for (int k = 8; k <= 11; k++) begin
      if (mu_zero[k]) `FACT(gold.sinr_d_r[k-8] == 17'd16384);
    end
  end

  // a lane past Qm has no table entry, so its slope and offset are zero down the pipeline
  for (genvar t = 0; t < 8; t++) begin : g_lane_check
    function automatic logic past(input int stage);
      return gold.ctl_r[stage].valid && (t >= int'(mh_pkg::qm_of(gold.ctl_r[stage].modulation)));
    endfunction

    always_comb if (reset_seen) begin
      if (past(8)) `FACT(gold.g_lane[t].coef9_r == '0);
      if (past(9)) `FACT(gold.g_lane[t].ax10_r == '0 && gold.g_lane[t].offset10_r == '0);
      if (past(10)) `FACT(gold.g_lane[t].metric11_r == '0);
      if (past(11)) `FACT(gold.prod12_r[t] == '0);
      if (past(12)) `FACT(gold.scaled13_r[t] == '0);
      if (mu_zero[11]) `FACT($signed(gold.prod12_r[t]) >= -(48'sd1 <<< 43) &&
          $signed(gold.prod12_r[t]) < (48'sd1 <<< 43));
      if (mu_zero[12]) `FACT(gold.scaled13_r[t] == '0 || gold.scaled13_r[t] == '1);
    end
  end

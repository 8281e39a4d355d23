  // mh_ctl_admit asks only for a legal allocation of at most 100 resource blocks, and takes the
  // answer only with its valid
  always_comb if (i_seg_valid) assume (i_seg_num_rb >= 7'd1 && i_seg_num_rb <= 7'd100);
  always_comb if (reset_seen) assert (!gold_o_seg_rsp_valid || gold_o_seg == gate_o_seg);

  // what each step has computed, by state (S_DIV_C 1 to S_RESP 8), the restoring divider's
  // partial quotient and remainder included
  int state;
  int b;
  int b_prime;
  int c;
  int gp;
  int dividend;
  int divisor;

  always_comb begin
    state = int'(gold.state_r);
    b = int'(gold.b_r);
    b_prime = int'(gold.b_prime_r);
    c = int'(gold.c_r);
    gp = int'(gold.gp_r);
    dividend = (state == 1) ? b : (state == 2) ? b_prime : gp;
    divisor = (state == 1) ? 6120 : c;
  end

  always_comb if (reset_seen) begin
    assert (state <= 8);
    if (state >= 1 && state <= 3) assert (gold.div_step_r <= 5'd19);
    if (state >= 1) begin
      assert (b == int'(gold.tb_size_r) + 24);
      assert (gp % 144 == 0 && gp <= 144 * 100);
      assert (gold.qm_r inside {4'd2, 4'd4, 4'd6, 4'd8});
    end
    if (state >= 2) begin
      assert (c == ((b > 6144) ? (b + 6119) / 6120 : 1));
      assert (b_prime == ((b > 6144) ? b + 24 * c : b));
    end
    if (state >= 1 && state <= 3) begin
      assert (int'(gold.div_den_r) == divisor);
      assert (int'(gold.div_rem_r) < divisor);
      assert (longint'(gold.div_quo_r) * divisor + longint'(gold.div_rem_r) ==
          longint'(dividend >> (19 - int'(gold.div_step_r))));
      assert (gold.div_num_r == 19'(dividend << gold.div_step_r));
    end
    if (state >= 3) assert (int'(gold.k_min_r) == (b_prime + c - 1) / c);
    if (state >= 4) begin
      assert (int'(gold.e_quo_r) == gp / c);
      assert (int'(gold.gamma_r) == gp % c);
    end
    if (state >= 5 && c >= 2) assert (gold.k_plus_r >= 13'd3072);
  end

  // the faulty copy writes c- and the filler from final values in S_CHECK, and from a stale
  // product in S_MINUS, which matters only to a legality term that holds for C > 1
  always_comb if (reset_seen) begin
    if (state == 6 && c == 1) assert (gate.c_minus_r == '0);
    if (state == 7) begin
      assert (gold.c_minus_r == ((c == 1) ? '0 : 6'(gold.excess >> gold.dk_shift_r)));
      assert (gold.filler_r == ((c == 1) ? 13'(gold.excess) :
          13'(gold.excess - ((gold.excess >> gold.dk_shift_r) << gold.dk_shift_r))));
      if (c == 1) assert (gate.c_minus_r == '0);
    end
    if (state == 8) begin
      assert (gold.c_minus_r == gate.c_minus_r);
      assert (gold.filler_r == gate.filler_r);
    end
  end

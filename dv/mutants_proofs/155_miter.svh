  // the pipeline carries stale data while invalid, so written data alone is compared
  always_comb if (reset_seen) begin
    assert (!gold_o_wr_valid || gold_o_wr == gate_o_wr);
    assert (!gold.pipe_valid_r[6] || gold.out_data_r == gate.out_data_r);
  end

  // twiddle generator stages of a valid element, from its table index to its output
  always_comb if (reset_seen) begin
    assert (!gold.pipe_valid_r[1] || gold.g_twiddle.u_twiddle.index1_r <= 9'd256);
    assert (!gold.pipe_valid_r[2] || (gold.g_twiddle.u_twiddle.sin2_r <= 16'd32768 &&
        gold.g_twiddle.u_twiddle.cos2_r <= 16'd32768 && $signed(gold.g_twiddle.u_twiddle.delta2_r) <= 18'sd65536 &&
        $signed(gold.g_twiddle.u_twiddle.delta2_r) >= -18'sd65536));
    assert (!gold.pipe_valid_r[3] || (gold.g_twiddle.u_twiddle.sin3_r <= 18'sd32768 &&
        gold.g_twiddle.u_twiddle.sin3_r >= 18'sd0 && gold.g_twiddle.u_twiddle.cos3_r <= 18'sd32768 &&
        gold.g_twiddle.u_twiddle.cos3_r >= 18'sd0 && gold.g_twiddle.u_twiddle.sin_delta3_r <= 18'sd1024 &&
        gold.g_twiddle.u_twiddle.sin_delta3_r >= -18'sd1024 && gold.g_twiddle.u_twiddle.cos_delta3_r <= 18'sd1024 &&
        gold.g_twiddle.u_twiddle.cos_delta3_r >= -18'sd1024));
    assert (!gold.pipe_valid_r[4] || gold.tw_im != 16'sh8000);
  end

  // the product of a valid element fits one bit less than its register
  always_comb if (reset_seen) begin
    assert (!gold.pipe_valid_r[5] || (gold.prod_ri_r < (37'sd1 <<< 35) &&
        gold.prod_ri_r >= -(37'sd1 <<< 35)));
  end
